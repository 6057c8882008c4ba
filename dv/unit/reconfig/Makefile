HG_ROOT ?= $(abspath $(CURDIR)/../../..)
export HG_ROOT

BUILD := $(HG_ROOT)/build/unit_reconfig
SEED ?= 1
# extra plusargs of every run
RUN_FLAGS ?=
JOBS ?= $(shell nproc)

# the controller, the files it builds on and the dispatch table it drives
DESIGN_FILES := $(subst $${HG_ROOT},$(HG_ROOT),$(shell cat $(HG_ROOT)/rtl/hg_top.f))
RECONFIG := $(filter $(HG_ROOT)/rtl/reconfig/% %/hg_regs_schedule.sv,$(DESIGN_FILES))
RTL := $(filter %/rtl/pkg/hg_pkg.sv %/rtl/common/hg_ram_1r1w.sv %/hg_event_fifo.sv \
	%/hg_dispatch_table.sv $(RECONFIG),$(DESIGN_FILES))

# the two sources of bank writes in the management block
BANK_RTL := $(filter %/rtl/pkg/hg_pkg.sv %/hg_table_cmd.sv %/hg_regs_config.sv,$(DESIGN_FILES))

FLAGS := --main --exe --timing --assert -O2 --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style -j $(JOBS) +incdir+$(HG_ROOT)/rtl/include

# small tables, the production size with its full stream sweep, and the bank
# write reporting of the management block
CONFIGS := small production bank_write
small_PARAMS := --top-module hg_reconfig_tb -GSTREAMS=64 -GDISPATCH_ENTRIES=16
production_PARAMS := --top-module hg_reconfig_tb -GSTREAMS=4096 -GDISPATCH_ENTRIES=1024
bank_write_PARAMS := --top-module hg_bank_write_tb
small_SOURCES := $(RTL) $(CURDIR)/hg_reconfig_tb.sv
production_SOURCES := $(small_SOURCES)
bank_write_SOURCES := $(BANK_RTL) $(CURDIR)/hg_bank_write_tb.sv

.PHONY: all build clean $(CONFIGS)

all: $(CONFIGS)
	@passed=0; failed=0; \
	for config in $(CONFIGS); do \
		line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(BUILD)/$$config.log | tail -1); \
		if [ -z "$$line" ]; then \
			echo "$$config: stopped early, see $(BUILD)/$$config.log"; \
			failed=$$((failed + 1)); \
			continue; \
		fi; \
		passed=$$((passed + $$(echo $$line | cut -d' ' -f1))); \
		failed=$$((failed + $$(echo $$line | cut -d' ' -f3))); \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

build: $(foreach config,$(CONFIGS),$(BUILD)/$(config)/Vtb)

$(CONFIGS): %: $(BUILD)/%/Vtb
	@cd $(BUILD) && $(BUILD)/$*/Vtb +verilator+seed+$(SEED) $(RUN_FLAGS) +verilator+rand+reset+2 \
		> $*.log 2>&1; \
		grep -E '^(FAIL|%Error|[0-9]+ passed)' $*.log | head -40 | sed 's/^/$*: /'

# Verilator reads the sources by paths relative to the tree, so every copy of
# the tree writes the same C++, and the C++ is compiled by a child make that
# takes its jobs from the jobserver of a parallel make or runs JOBS of them
relative = $(subst $(HG_ROOT)/,,$(1))
MAKE_JOBS = $(if $(findstring --jobserver-auth,$(MAKEFLAGS)),,-j $(JOBS))

.SECONDEXPANSION:
$(BUILD)/%/Vtb: $$($$*_SOURCES)
	@mkdir -p $(BUILD)/$*
	cd $(HG_ROOT) && verilator $(call relative,$(FLAGS)) $($*_PARAMS) -GSEED=$(SEED) -Mdir $(BUILD)/$* --prefix Vtb -o Vtb \
		$(call relative,$($*_SOURCES)) > $(BUILD)/$*/build.log 2>&1 || (tail -30 $(BUILD)/$*/build.log; exit 1)
	$(MAKE) --no-print-directory $(MAKE_JOBS) -C $(BUILD)/$* -f Vtb.mk >> $(BUILD)/$*/build.log 2>&1 \
		|| (tail -30 $(BUILD)/$*/build.log; exit 1)

clean:
	rm -rf $(BUILD)
