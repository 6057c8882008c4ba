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

# One target per proof task, each in its own folder, so that make -j runs
# them side by side. sby exits non-zero on a failed assertion, an unreached
# cover, an undecided induction or a time-out.
FORMAL_TASKS := buffer-bmc buffer-cover cuckoo-bmc cuckoo-cover reconfig-prove reconfig-cover \
	guard-prove guard-cover overlap-bmc overlap-narrow overlap-invariants overlap-cover slots-bmc slots-cover \
	outcome-bmc outcome-invariants outcome-cover
FORMAL_SBY_buffer := formal/buffer/hg_buffer.sby
FORMAL_SBY_cuckoo := formal/classifier/hg_cuckoo.sby
FORMAL_SBY_reconfig := formal/reconfig/hg_reconfig.sby
FORMAL_SBY_guard := formal/dispatch/hg_guard.sby
FORMAL_SBY_overlap := formal/dispatch/hg_overlap.sby
FORMAL_SBY_slots := formal/dispatch/hg_slots.sby
FORMAL_SBY_outcome := formal/dispatch/hg_slot_outcome.sby

.PHONY: $(addprefix formal-,$(FORMAL_TASKS))

formal: $(addprefix formal-,$(FORMAL_TASKS))

$(addprefix formal-,$(FORMAL_TASKS)): formal-%:
	mkdir -p $(BUILD)/formal
	$(SBY) -f $(FORMAL_SBY_$(word 1,$(subst -, ,$*))) -d $(BUILD)/formal/$* $(word 2,$(subst -, ,$*))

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
