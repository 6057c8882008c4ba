HG_ROOT := $(CURDIR)
export HG_ROOT
export TMPDIR := /tmp

BUILD := $(HG_ROOT)/build
TOP_F := rtl/hg_top.f

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
SBY ?= sby

.PHONY: all ci lint elab test test-unit formal mutants mutant-build mutant-run clean

all: lint elab test

ci: lint elab test mutants

# lint: Verilator -Wall and slang's default warnings on the shipped build,
# warnings as errors; waivers sit in the RTL next to the line with a reason
lint:
	$(VERILATOR) --lint-only -Wall -f $(TOP_F) --top-module hg_top
	$(SLANG) -f $(TOP_F) --top hg_top -Werror -q

# elab: Yosys reads the whole design and rejects latches, loops and bad nets
elab:
	mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -c scripts/elab.tcl

test: test-unit test-top

test-unit:
	$(MAKE) -C dv/unit/buffer
	$(MAKE) -C dv/unit/classifier
	$(MAKE) -C dv/unit/policer
	$(MAKE) -C dv/unit/reconfig
	$(MAKE) -C dv/unit/dispatch

formal:
	mkdir -p $(BUILD)/formal
	$(SBY) -f formal/buffer/hg_buffer.sby -d $(BUILD)/formal/buffer
	$(SBY) -f formal/classifier/hg_cuckoo.sby -d $(BUILD)/formal/classifier
	$(SBY) -f formal/reconfig/hg_reconfig.sby -d $(BUILD)/formal/reconfig_prove prove
	$(SBY) -f formal/reconfig/hg_reconfig.sby -d $(BUILD)/formal/reconfig_cover cover
	$(SBY) -f formal/dispatch/hg_guard.sby -d $(BUILD)/formal/dispatch_guard_prove prove
	$(SBY) -f formal/dispatch/hg_guard.sby -d $(BUILD)/formal/dispatch_guard_cover cover
	$(SBY) -f formal/dispatch/hg_slots.sby -d $(BUILD)/formal/dispatch_slots_bounded bounded
	$(SBY) -f formal/dispatch/hg_slots.sby -d $(BUILD)/formal/dispatch_slots_cover cover
	$(SBY) -f formal/dispatch/hg_overlap.sby -d $(BUILD)/formal/dispatch_overlap_bounded bounded
	$(SBY) -f formal/dispatch/hg_overlap.sby -d $(BUILD)/formal/dispatch_overlap_cover cover
	$(SBY) -f formal/dispatch/hg_slot_outcome.sby -d $(BUILD)/formal/dispatch_outcome_bounded bounded
	$(SBY) -f formal/dispatch/hg_slot_outcome.sby -d $(BUILD)/formal/dispatch_outcome_invariants invariants
	$(SBY) -f formal/dispatch/hg_slot_outcome.sby -d $(BUILD)/formal/dispatch_outcome_cover cover
	$(SBY) -f formal/dispatch/hg_overlap.sby -d $(BUILD)/formal/dispatch_overlap_invariants invariants

mutants:
	python3 scripts/mutants.py run --table dv/mutants/mutants.tsv

# mutant hooks, run inside a copy of the tree: TEST is a top-level test name
# or unit-<name> for a unit testbench under dv/unit/<name>
mutant-build:
	$(if $(filter unit-%,$(TEST)),$(MAKE) -C dv/unit/$(TEST:unit-%=%) build,$(MAKE) test-build)

mutant-run:
	$(if $(filter unit-%,$(TEST)),$(MAKE) -C dv/unit/$(TEST:unit-%=%),$(MAKE) test-$(TEST))

clean:
	rm -rf $(BUILD)

include dv/tests.mk
include syn/synth.mk
include dv/gl/gl.mk
