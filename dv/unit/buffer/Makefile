SHELL := /bin/bash

HG_ROOT ?= $(abspath $(CURDIR)/../../..)
export HG_ROOT

BUILD := $(HG_ROOT)/build/unit_buffer
BIN := $(BUILD)/obj/Vhg_buffer_tb
SEED ?= 1
# extra plusargs of every run
RUN_FLAGS ?=
JOBS ?= $(shell nproc)

RTL := $(HG_ROOT)/rtl/pkg/hg_pkg.sv \
	$(HG_ROOT)/rtl/common/hg_secded_pkg.sv \
	$(HG_ROOT)/rtl/common/hg_ram_1r1w.sv \
	$(HG_ROOT)/rtl/common/hg_secded_enc.sv \
	$(HG_ROOT)/rtl/common/hg_secded_dec.sv \
	$(wildcard $(HG_ROOT)/rtl/buffer/*.sv)
TB := $(CURDIR)/hg_buffer_tb.sv
TB_INCLUDES := $(wildcard $(CURDIR)/*.svh)

# random initial state for every flop and RAM word
FLAGS := --main --exe --timing --assert -O2 --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style --top-module hg_buffer_tb -j $(JOBS) \
	+incdir+$(HG_ROOT)/rtl/include +incdir+$(CURDIR)

.PHONY: all run build clean

all: run

build: $(BIN)

# Verilator reads the sources by paths relative to the tree, so every copy of
# the tree writes the same C++, and the C++ is compiled by a child make that
# takes its jobs from the jobserver of a parallel make or runs JOBS of them
relative = $(subst $(HG_ROOT)/,,$(1))
MAKE_JOBS = $(if $(findstring --jobserver-auth,$(MAKEFLAGS)),,-j $(JOBS))

$(BIN): $(RTL) $(TB) $(TB_INCLUDES)
	@mkdir -p $(BUILD)
	cd $(HG_ROOT) && verilator $(call relative,$(FLAGS)) -Mdir $(BUILD)/obj $(call relative,$(RTL) $(TB)) \
		> $(BUILD)/build.log 2>&1 || (cat $(BUILD)/build.log; exit 1)
	$(MAKE) --no-print-directory $(MAKE_JOBS) -C $(BUILD)/obj -f Vhg_buffer_tb.mk >> $(BUILD)/build.log 2>&1 \
		|| (cat $(BUILD)/build.log; exit 1)

# the summary line is repeated last so that it closes the output
run: $(BIN)
	cd $(BUILD) && $(BIN) +verilator+seed+$(SEED) $(RUN_FLAGS) +verilator+rand+reset+2 +seed=$(SEED) \
		> $(BUILD)/run.log 2>&1; status=$$?; \
		grep -v " passed, [0-9]* failed" $(BUILD)/run.log; \
		summary=$$(grep " passed, [0-9]* failed" $(BUILD)/run.log | tail -1); \
		echo "$${summary:-0 passed, 1 failed}"; \
		test $$status -eq 0 && echo "$$summary" | grep -q " 0 failed"

clean:
	rm -rf $(BUILD)
