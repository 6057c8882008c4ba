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

# make ci runs its targets side by side in CI_JOBS job slots, which the test
# runs, proof tasks and mutants share through the make jobserver
CI_JOBS ?= $(shell nproc)
CI_LOG := $(BUILD)/ci

# proof tasks of make ci, each a make target that runs one task
FORMAL_TARGETS ?= $(addprefix formal-,$(FORMAL_TASKS))

# make -j starts the jobs in this order: the coverage run, the mutants and the
# macro tests first, as each begins with a testbench build that its runs wait
# for
CI_ORDER = $(addprefix ci-,verify mutants test-macros $(FORMAL_TARGETS) lint elab)

ci:
	@rm -rf $(CI_LOG) && mkdir -p $(CI_LOG) && date +%s > $(CI_LOG)/start
	@$(MAKE) --no-print-directory -k -j $(CI_JOBS) $(CI_ORDER); \
	status=$$?; \
	echo; printf '%-32s %-6s %8s %8s\n' target result wall cpu; \
	for target in lint elab test test-macros coverage $(FORMAL_TARGETS) mutants; do \
		set -- FAIL 0 0; [ -f $(CI_LOG)/$$target.status ] && set -- $$(cat $(CI_LOG)/$$target.status) 0 0; \
		printf '%-32s %-6s %5d:%02d %5d:%02d\n' $$target $$1 $$(($$2 / 60)) $$(($$2 % 60)) $$(($$3 / 60)) $$(($$3 % 60)); \
	done; \
	total=$$(($$(date +%s) - $$(cat $(CI_LOG)/start))); \
	cpu=$$(cat $(CI_LOG)/*.times 2>/dev/null | awk '{ sum += $$2 } END { print sum + 0 }'); \
	printf '%-32s %-6s %5d:%02d %5d:%02d\n' "make ci" $$([ $$status -eq 0 ] && echo PASS || echo FAIL) \
		$$((total / 60)) $$((total % 60)) $$((cpu / 60)) $$((cpu % 60)); \
	exit $$status

# one target of make ci, its output kept in build/ci and shown when it ends;
# its wall and CPU seconds go to <target>.times and, after the result, to
# <target>.status
ci-%:
	@mkdir -p $(CI_LOG)
	@python3 scripts/timed.py $(CI_LOG)/$*.times $(MAKE) --no-print-directory $* > $(CI_LOG)/$*.log 2>&1; status=$$?; \
	echo "$$([ $$status -eq 0 ] && echo PASS || echo FAIL) $$(cat $(CI_LOG)/$*.times 2>/dev/null || echo 0 0)" \
		> $(CI_LOG)/$*.status; \
	echo "==== $* $$(cut -d' ' -f1 $(CI_LOG)/$*.status), last lines of $(CI_LOG)/$*.log"; \
	tail -n 30 $(CI_LOG)/$*.log; \
	exit $$status

# the test verdicts and the coverage figures of one instrumented run
ci-verify:
	@mkdir -p $(CI_LOG)
	@python3 scripts/timed.py $(CI_LOG)/verify.times $(MAKE) --no-print-directory coverage \
		COVERAGE_VERDICTS=$(CI_LOG)/verdicts > $(CI_LOG)/verify.log 2>&1; \
	times=$$(cat $(CI_LOG)/verify.times 2>/dev/null || echo 0 0); \
	for target in test coverage; do \
		result=$$(grep -s "^$$target " $(CI_LOG)/verdicts | cut -d' ' -f2); \
		echo "$${result:-FAIL} $$times" > $(CI_LOG)/$$target.status; \
	done; \
	echo "==== test and coverage, last lines of $(CI_LOG)/verify.log"; \
	tail -n 60 $(CI_LOG)/verify.log; \
	grep -q "^test PASS" $(CI_LOG)/verdicts && grep -q "^coverage PASS" $(CI_LOG)/verdicts

# register file models of the silicon build, which defines HG_RAM_MACROS
RAM_MODELS := $(wildcard syn/models/*.v syn/models/cells/*.v)

# lint: Verilator -Wall and slang's default warnings on the flop build and the
# silicon build, warnings as errors; waivers sit in the RTL next to the line
# with a reason. Both tools read the register file models of the silicon
# build, because they check the port widths against a module definition.
lint:
	$(VERILATOR) --lint-only -Wall -f $(TOP_F) --top-module hg_top
	$(VERILATOR) --lint-only -Wall -f $(TOP_F) --top-module hg_top +define+HG_RAM_MACROS $(RAM_MODELS)
	$(SLANG) -f $(TOP_F) --top hg_top -Werror -q
	$(SLANG) -f $(TOP_F) --top hg_top -Werror -q -DHG_RAM_MACROS $(RAM_MODELS)

# elab: Yosys reads the whole design and rejects latches, loops and bad nets,
# once per build (see scripts/elab.tcl)
elab:
	mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -c scripts/elab.tcl
	HG_ELAB_MACROS=1 $(YOSYS) -q -l $(BUILD)/elab/yosys_macros.log -c scripts/elab.tcl

test: test-unit test-top test-macros

test-unit:
	$(MAKE) -C dv/unit/buffer
	$(MAKE) -C dv/unit/classifier
	$(MAKE) -C dv/unit/policer
	$(MAKE) -C dv/unit/reconfig
	$(MAKE) -C dv/unit/dispatch
	$(MAKE) -C dv/unit/mac
	$(MAKE) -C dv/unit/counters

# One target per proof task, each in its own folder, so that make -j runs
# them side by side. sby exits non-zero on a failed assertion, an unreached
# cover, an undecided induction or a time-out.
# longest first, so make -j starts them first
FORMAL_TASKS := overlap-narrow buffer-bmc overlap-bmc overlap-invariants buffer-cover overlap-cover \
	slots-bmc cuckoo-cover cuckoo-prove overlap-prove outcome-prove guard-prove guard-cover \
	reconfig-prove reconfig-cover slots-cover outcome-cover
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

MUTANT_TABLE ?= dv/mutants/mutants.tsv

mutants:
	python3 scripts/mutants.py run --table $(MUTANT_TABLE) --jobs $(CI_JOBS)

# mutant hooks, run inside a copy of the tree: TEST is a top-level test name,
# unit-<name> for every configuration of the unit testbench under
# dv/unit/<name>, or unit-<name>/<config> for some of them, joined by +
UNIT_TEST = $(subst /, ,$(TEST:unit-%=%))
UNIT_MAKE = $(MAKE) -C dv/unit/$(word 1,$(UNIT_TEST)) \
	$(if $(word 2,$(UNIT_TEST)),CONFIGS="$(subst +, ,$(word 2,$(UNIT_TEST)))")

mutant-build:
	$(if $(filter unit-%,$(TEST)),$(UNIT_MAKE) build,$(MAKE) test-build test-cases)

mutant-run:
	$(if $(filter unit-%,$(TEST)),$(UNIT_MAKE),$(MAKE) test-$(TEST))

clean:
	rm -rf $(BUILD)

include dv/tests.mk
include syn/synth.mk
include dv/gl/gl.mk
