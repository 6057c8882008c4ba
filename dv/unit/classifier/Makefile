HG_ROOT ?= $(abspath $(CURDIR)/../../..)
BUILD := $(HG_ROOT)/build/unit_classifier
SEED ?= 1
# extra plusargs of every run
RUN_FLAGS ?=

RTL := $(HG_ROOT)/rtl/pkg/hg_pkg.sv \
	$(HG_ROOT)/rtl/common/hg_ram_1r1w.sv \
	$(HG_ROOT)/rtl/classifier/hg_cuckoo_pkg.sv \
	$(HG_ROOT)/rtl/classifier/hg_header_parser.sv \
	$(HG_ROOT)/rtl/classifier/hg_stream_table.sv \
	$(HG_ROOT)/rtl/classifier/hg_cuckoo_lookup.sv \
	$(HG_ROOT)/rtl/classifier/hg_cuckoo_insert.sv \
	$(HG_ROOT)/rtl/classifier/hg_classifier.sv
TB := $(CURDIR)/tb_classifier.sv

JOBS ?= $(shell nproc)

VERILATOR_FLAGS := --main --exe --timing --assert -O2 -j $(JOBS) --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
	-I$(HG_ROOT)/rtl/include

HARNESS := $(HG_ROOT)/rtl/pkg/hg_pkg.sv \
	$(HG_ROOT)/rtl/classifier/hg_cuckoo_pkg.sv \
	$(HG_ROOT)/rtl/classifier/hg_cuckoo_insert.sv \
	$(HG_ROOT)/formal/classifier/hg_cuckoo_harness.sv \
	$(CURDIR)/tb_cuckoo_harness.sv

# a reduced table that fills quickly, the production size, and the proof harness
CONFIGS := small production harness
small_PARAMS := -GBUCKETS=8 -GSTREAMS=16
production_PARAMS := -GBUCKETS=512 -GSTREAMS=4096

.PHONY: all build lint clean $(CONFIGS)

all: $(CONFIGS)
	@passed=0; failed=0; \
	for config in $(CONFIGS); do \
		line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(BUILD)/$$config.log | tail -1); \
		if [ -z "$$line" ]; then echo "$$config: no result, see $(BUILD)/$$config.log"; failed=$$((failed + 1)); continue; fi; \
		passed=$$((passed + $$(echo $$line | cut -d' ' -f1))); \
		failed=$$((failed + $$(echo $$line | cut -d' ' -f3))); \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

build: $(foreach config,$(CONFIGS),$(BUILD)/$(config)/Vtb)

$(CONFIGS): %: $(BUILD)/%/Vtb
	@cd $(BUILD) && $(BUILD)/$*/Vtb +verilator+seed+$(SEED) $(RUN_FLAGS) > $*.log 2>&1; \
		grep -E '^(FAIL|fill:|lookups|%Error|[0-9]+ passed)' $*.log | head -40 | sed 's/^/$*: /'

# Verilator reads the sources by paths relative to the tree, so every copy of
# the tree writes the same C++, and the C++ is compiled by a child make that
# takes its jobs from the jobserver of a parallel make or runs JOBS of them
relative = $(subst $(HG_ROOT)/,,$(1))
MAKE_JOBS = $(if $(findstring --jobserver-auth,$(MAKEFLAGS)),,-j $(JOBS))

$(BUILD)/%/Vtb: $(RTL) $(TB)
	@mkdir -p $(BUILD)/$*
	cd $(HG_ROOT) && verilator $(call relative,$(VERILATOR_FLAGS)) --top-module tb_classifier $($*_PARAMS) -GSEED=$(SEED) \
		-Mdir $(BUILD)/$* --prefix Vtb -o Vtb $(call relative,$(RTL) $(TB)) > $(BUILD)/$*/build.log 2>&1 \
		|| (tail -30 $(BUILD)/$*/build.log; exit 1)
	$(MAKE) --no-print-directory $(MAKE_JOBS) -C $(BUILD)/$* -f Vtb.mk >> $(BUILD)/$*/build.log 2>&1 \
		|| (tail -30 $(BUILD)/$*/build.log; exit 1)

$(BUILD)/harness/Vtb: $(HARNESS)
	@mkdir -p $(BUILD)/harness
	cd $(HG_ROOT) && verilator $(call relative,$(VERILATOR_FLAGS)) --top-module tb_cuckoo_harness -GSEED=$(SEED) \
		-Mdir $(BUILD)/harness --prefix Vtb -o Vtb $(call relative,$(HARNESS)) > $(BUILD)/harness/build.log 2>&1 \
		|| (tail -30 $(BUILD)/harness/build.log; exit 1)
	$(MAKE) --no-print-directory $(MAKE_JOBS) -C $(BUILD)/harness -f Vtb.mk >> $(BUILD)/harness/build.log 2>&1 \
		|| (tail -30 $(BUILD)/harness/build.log; exit 1)

lint:
	verilator --lint-only -Wall -I$(HG_ROOT)/rtl/include --top-module hg_classifier $(RTL) \
		-Wno-UNUSEDPARAM
	slang -I$(HG_ROOT)/rtl/include --top hg_classifier -Weverything -q $(RTL)

clean:
	rm -rf $(BUILD)
