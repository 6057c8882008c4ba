SHELL := /bin/bash

HG_ROOT ?= $(abspath $(CURDIR)/../../..)
export HG_ROOT

BUILD := $(HG_ROOT)/build/unit_buffer
BIN := $(BUILD)/obj/Vhg_buffer_tb
SEED ?= 1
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
FLAGS := --binary --timing --assert -O2 --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style --top-module hg_buffer_tb -j $(JOBS) \
	+incdir+$(HG_ROOT)/rtl/include +incdir+$(CURDIR)

.PHONY: all run build clean

all: run

build: $(BIN)

$(BIN): $(RTL) $(TB) $(TB_INCLUDES)
	@mkdir -p $(BUILD)
	verilator $(FLAGS) -Mdir $(BUILD)/obj $(RTL) $(TB) > $(BUILD)/build.log 2>&1 \
		|| (cat $(BUILD)/build.log; exit 1)

# the summary line is repeated last so that it closes the output
run: $(BIN)
	cd $(BUILD) && $(BIN) +verilator+seed+$(SEED) +verilator+rand+reset+2 +seed=$(SEED) \
		> $(BUILD)/run.log 2>&1; status=$$?; \
		grep -v " passed, [0-9]* failed" $(BUILD)/run.log; \
		summary=$$(grep " passed, [0-9]* failed" $(BUILD)/run.log | tail -1); \
		echo "$${summary:-0 passed, 1 failed}"; \
		test $$status -eq 0 && echo "$$summary" | grep -q " 0 failed"

clean:
	rm -rf $(BUILD)
