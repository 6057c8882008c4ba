HG_ROOT ?= $(abspath $(CURDIR)/../../..)
export HG_ROOT

BUILD := $(HG_ROOT)/build/unit_policer
SEED ?= 1
# extra plusargs of every run
RUN_FLAGS ?=
JOBS ?= $(shell nproc)

# the policer and the files it builds on, in design file list order
DESIGN_FILES := $(subst $${HG_ROOT},$(HG_ROOT),$(shell cat $(HG_ROOT)/rtl/hg_top.f))
POLICER := $(filter $(HG_ROOT)/rtl/policer/%,$(DESIGN_FILES))
RTL := $(filter %/rtl/pkg/hg_pkg.sv %/rtl/common/hg_ram_1r1w.sv $(POLICER),$(DESIGN_FILES))
RC_RTL := $(filter %/rtl/pkg/hg_pkg.sv %/rtl/common/hg_ram_1r1w.sv %/hg_rc_policer.sv,$(DESIGN_FILES))
TB_INCLUDES := $(wildcard $(CURDIR)/*.svh)

# random initial state for every flop and RAM word
FLAGS := --main --exe --timing --assert -O2 --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style -j $(JOBS) \
	+incdir+$(HG_ROOT)/rtl/include +incdir+$(CURDIR)

# sixteen streams, so the sweep meets the streams in use often, the
# production size, and the RC policer alone under random traffic on four and
# on two streams
CONFIGS := small production rc_stress rc_pair
small_PARAMS := --top-module hg_policer_tb -GSTREAMS=16
production_PARAMS := --top-module hg_policer_tb -GSTREAMS=4096
rc_stress_PARAMS := --top-module hg_rc_policer_tb -GSTREAMS=4
rc_pair_PARAMS := --top-module hg_rc_policer_tb -GSTREAMS=2
small_SOURCES := $(RTL) $(CURDIR)/hg_policer_tb.sv $(TB_INCLUDES)
production_SOURCES := $(small_SOURCES)
rc_stress_SOURCES := $(RC_RTL) $(CURDIR)/hg_rc_policer_tb.sv
rc_pair_SOURCES := $(rc_stress_SOURCES)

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
		grep -E '^(PASS|FAIL|\[|%Error|[0-9]+ passed)' $*.log | grep -v '^\[[0-9]*\] [a-z_0-9]*$$' \
		| head -60 | sed 's/^/$*: /'

# Verilator reads the sources by paths relative to the tree, so every copy of
# the tree writes the same C++, and the C++ is compiled by a child make that
# takes its jobs from the jobserver of a parallel make or runs JOBS of them
relative = $(subst $(HG_ROOT)/,,$(1))
MAKE_JOBS = $(if $(findstring --jobserver-auth,$(MAKEFLAGS)),,-j $(JOBS))

.SECONDEXPANSION:
$(BUILD)/%/Vtb: $$($$*_SOURCES)
	@mkdir -p $(BUILD)/$*
	cd $(HG_ROOT) && verilator $(call relative,$(FLAGS)) $($*_PARAMS) -Mdir $(BUILD)/$* --prefix Vtb -o Vtb \
		$(call relative,$(filter %.sv,$($*_SOURCES))) > $(BUILD)/$*/build.log 2>&1 || (tail -30 $(BUILD)/$*/build.log; exit 1)
	$(MAKE) --no-print-directory $(MAKE_JOBS) -C $(BUILD)/$* -f Vtb.mk >> $(BUILD)/$*/build.log 2>&1 \
		|| (tail -30 $(BUILD)/$*/build.log; exit 1)

clean:
	rm -rf $(BUILD)
