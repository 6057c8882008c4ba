HG_ROOT ?= $(abspath $(CURDIR)/../../..)
export HG_ROOT

BUILD := $(HG_ROOT)/build/unit_counters
SEED ?= 1
# extra plusargs of every run
RUN_FLAGS ?=
JOBS ?= $(shell nproc)

# the counters with one MAC in front, in design file list order
DESIGN_FILES := $(subst $${HG_ROOT},$(HG_ROOT),$(shell cat $(HG_ROOT)/rtl/hg_top.f))
RTL := $(filter %/rtl/pkg/hg_pkg.sv %/hg_ram_1r1w.sv %/hg_ram_2clk.sv %/hg_sync_cell.sv \
	%/hg_reset_sync.sv %/hg_cycle_counter.sv %/hg_crc32_64.sv %/hg_async_link.sv \
	%/hg_async_fifo.sv %/hg_pulse_sync.sv %/hg_mac_rx.sv %/hg_mac_tx.sv %/hg_mac.sv \
	%/hg_event_fifo.sv %/hg_counter_arbiter.sv %/hg_counter_ram.sv %/hg_counters.sv,$(DESIGN_FILES))
TB := $(CURDIR)/hg_counters_tb.sv

# random initial state for every flop
FLAGS := --main --exe --timing --assert -O2 --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style --top-module hg_counters_tb --prefix Vtb -j $(JOBS) \
	+incdir+$(HG_ROOT)/rtl/include

# the production stream sweep, and one close to the longest initialization
CONFIGS := production long
production_PARAMS := -GSTREAMS=4096
long_PARAMS := -GSTREAMS=8192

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

build: $(foreach config,$(CONFIGS),$(BUILD)/$(config)/Vtb)

$(CONFIGS): %: $(BUILD)/%/Vtb
	@cd $(BUILD) && $(BUILD)/$*/Vtb +verilator+seed+$(SEED) $(RUN_FLAGS) +verilator+rand+reset+2 \
		+seed=$(SEED) > $*.log 2>&1; \
		grep -E '^(PASS|FAIL|\[|%Error|[0-9]+ (passed|drops))' $*.log | head -60 | sed 's/^/$*: /'

# Verilator reads the sources by paths relative to the tree, so every copy of
# the tree writes the same C++
relative = $(subst $(HG_ROOT)/,,$(1))
MAKE_JOBS = $(if $(findstring --jobserver-auth,$(MAKEFLAGS)),,-j $(JOBS))

$(BUILD)/%/Vtb: $(RTL) $(TB)
	@mkdir -p $(BUILD)/$*
	cd $(HG_ROOT) && verilator $(call relative,$(FLAGS)) $($*_PARAMS) -Mdir $(BUILD)/$* \
		$(call relative,$(RTL) $(TB)) \
		> $(BUILD)/$*/build.log 2>&1 || (tail -30 $(BUILD)/$*/build.log; exit 1)
	$(MAKE) --no-print-directory $(MAKE_JOBS) -C $(BUILD)/$* -f Vtb.mk >> $(BUILD)/$*/build.log 2>&1 \
		|| (tail -30 $(BUILD)/$*/build.log; exit 1)

clean:
	rm -rf $(BUILD)
