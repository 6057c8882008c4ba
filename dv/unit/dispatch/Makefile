HG_ROOT ?= $(abspath $(CURDIR)/../../..)
export HG_ROOT

BUILD := $(HG_ROOT)/build/unit_dispatch
SEED ?= 1
# extra plusargs of every run
RUN_FLAGS ?=
JOBS ?= $(shell nproc)

# the dispatcher, the slot pipeline, the transmit time bridge and launch
# conversion of an egress port, and the files they build on, in design file
# list order
DESIGN_FILES := $(subst $${HG_ROOT},$(HG_ROOT),$(shell cat $(HG_ROOT)/rtl/hg_top.f))
RTL := $(filter %/rtl/pkg/hg_pkg.sv %/rtl/common/hg_ram_1r1w.sv %/rtl/queue/hg_slot_pipeline.sv \
	%/rtl/common/hg_sync_cell.sv %/rtl/time/hg_time_bridge.sv %/rtl/time/hg_launch_to_tx.sv \
	$(HG_ROOT)/rtl/dispatch/%,$(DESIGN_FILES))
TB := $(CURDIR)/hg_dispatch_tb.sv
TB_INCLUDES := $(wildcard $(CURDIR)/*.svh)

# random initial state for every flop and RAM word
FLAGS := --main --exe --timing --assert -O2 --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style --top-module hg_dispatch_tb -j $(JOBS) \
	+incdir+$(HG_ROOT)/rtl/include +incdir+$(CURDIR)

# sixteen entries for the directed cases, and the production table size
CONFIGS := small production
small_PARAMS := -GENTRIES=16
production_PARAMS := -GENTRIES=1024

.PHONY: all build clean $(CONFIGS)

all: $(CONFIGS)
	@passed=0; failed=0; \
	for config in $(CONFIGS); do \
		line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(BUILD)/$$config.log | tail -1); \
		if [ -z "$$line" ]; then \
			echo "$$config: stopped early, see $(BUILD)/$$config.log"; \
			passed=$$((passed + $$(grep -c '^PASS ' $(BUILD)/$$config.log))); \
			failed=$$((failed + $$(grep -c '^FAIL ' $(BUILD)/$$config.log) + 1)); \
			continue; \
		fi; \
		passed=$$((passed + $$(echo $$line | cut -d' ' -f1))); \
		failed=$$((failed + $$(echo $$line | cut -d' ' -f3))); \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

build: $(foreach config,$(CONFIGS),$(BUILD)/$(config)/Vhg_dispatch_tb)

$(CONFIGS): %: $(BUILD)/%/Vhg_dispatch_tb
	@cd $(BUILD) && $(BUILD)/$*/Vhg_dispatch_tb +verilator+seed+$(SEED) $(RUN_FLAGS) +verilator+rand+reset+2 \
		+seed=$(SEED) > $*.log 2>&1; \
		grep -E '^(PASS|FAIL|\[|%Error|[0-9]+ passed)' $*.log | head -60 | sed 's/^/$*: /'

# Verilator reads the sources by paths relative to the tree, so every copy of
# the tree writes the same C++, and the C++ is compiled by a child make that
# takes its jobs from the jobserver of a parallel make or runs JOBS of them
relative = $(subst $(HG_ROOT)/,,$(1))
MAKE_JOBS = $(if $(findstring --jobserver-auth,$(MAKEFLAGS)),,-j $(JOBS))

$(BUILD)/%/Vhg_dispatch_tb: $(RTL) $(TB) $(TB_INCLUDES)
	@mkdir -p $(BUILD)/$*
	cd $(HG_ROOT) && verilator $(call relative,$(FLAGS)) $($*_PARAMS) -Mdir $(BUILD)/$* $(call relative,$(RTL) $(TB)) \
		> $(BUILD)/$*/build.log 2>&1 || (tail -30 $(BUILD)/$*/build.log; exit 1)
	$(MAKE) --no-print-directory $(MAKE_JOBS) -C $(BUILD)/$* -f Vhg_dispatch_tb.mk >> $(BUILD)/$*/build.log 2>&1 \
		|| (tail -30 $(BUILD)/$*/build.log; exit 1)

clean:
	rm -rf $(BUILD)
