GL_BUILD := $(HG_ROOT)/build/gl
GL_WORK := $(HG_ROOT)/build/syn/gl
GL_SIZES ?= MAC_PORTS=2 CELLS=512 STREAMS=16 BUCKETS=8 DISPATCH_ENTRIES=16
GL_NETLIST := $(GL_WORK)/results/asap7/hg_top/base/1_2_yosys.v
GL_CELLS := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_MODELS := $(wildcard $(HG_ROOT)/syn/models/*.v)
GL_TB := $(HG_ROOT)/dv/gl/hg_gl_tb.sv
GL_RESET_TIMEOUT ?= 1800
GL_FORWARDING_TIMEOUT ?= 3600
GL_PROGRESS ?= 50

.PHONY: gl gl-reset gl-forwarding gl-rtl gl-synth gl-timing

gl: gl-reset gl-forwarding

# the testbench against the RTL at the same sizes, to separate testbench
# faults from netlist faults
gl-rtl:
	@mkdir -p $(GL_BUILD)
	verilator --binary --timing -O2 -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
	  -j $(TEST_JOBS) --top-module hg_gl_tb $(addprefix -G,$(GL_SIZES)) -Mdir $(GL_BUILD)/rtl \
	  -f $(TOP_F) $(GL_TB) > $(GL_BUILD)/rtl_build.log 2>&1 \
	  || (tail -20 $(GL_BUILD)/rtl_build.log; exit 1)
	$(GL_BUILD)/rtl/Vhg_gl_tb +reset_only > $(GL_BUILD)/rtl_reset.log 2>&1; \
	  grep "^TEST" $(GL_BUILD)/rtl_reset.log
	$(GL_BUILD)/rtl/Vhg_gl_tb > $(GL_BUILD)/rtl.log 2>&1; grep "^TEST" $(GL_BUILD)/rtl.log
	@grep -q "^TEST gl_reset PASS" $(GL_BUILD)/rtl_reset.log
	@grep -q "^TEST gl_forwarding PASS" $(GL_BUILD)/rtl.log

gl-synth:
	$(HG_ORFS) WORK_HOME=$(GL_WORK) UNIT= HG_PARAMS="$(subst =, ,$(GL_SIZES))" synth

# the reduced netlist timed like make synth, for the paths between units
gl-timing: gl-synth
	$(HG_ORFS) WORK_HOME=$(GL_WORK) UNIT= HG_PARAMS="$(subst =, ,$(GL_SIZES))" $(HG_TIMING) \
	  RUN_LOG_NAME_STEM=1_3_timing

# Synthesis takes hours, so a missing netlist fails here instead of
# starting one.
$(GL_NETLIST):
	@echo "ERROR no netlist $@, run make gl-synth first"; exit 1

$(GL_BUILD)/netlist.vvp: $(GL_NETLIST) $(GL_TB) $(GL_MODELS)
	@mkdir -p $(GL_BUILD)
	@stale=$$(find $(HG_ROOT)/rtl -newer $(GL_NETLIST) -name '*.sv' | head -3); \
	  [ -z "$$stale" ] || echo "WARNING netlist older than" $$stale
	iverilog -g2012 -DHG_GL_NETLIST -o $@ -s hg_gl_tb $(addprefix -Phg_gl_tb.,$(GL_SIZES)) \
	  $(GL_TB) $(GL_NETLIST) $(GL_MODELS) $(wildcard $(GL_CELLS)/*RVT*.v) $(GL_CELLS)/empty.v \
	  > $(GL_BUILD)/netlist_build.log 2>&1 || (tail -20 $(GL_BUILD)/netlist_build.log; exit 1)

# The netlist starts from X in every flop and macro line. A time-out is
# written to the log and fails like any other miss.
gl_run = log=$(GL_BUILD)/$(1).log; start=$$(date +%s); \
  timeout $(2) vvp -n $(GL_BUILD)/netlist.vvp +progress=$(GL_PROGRESS) $(3) > $$log 2>&1; \
  [ $$? -ne 124 ] || echo "TIMEOUT after $(2) s" >> $$log; \
  echo "wall time $$(($$(date +%s) - start)) s" >> $$log; \
  grep -E "^(ERROR|RESULTS|TEST|TIMEOUT|wall)" $$log | tail -6; grep -q "^TEST $(1) PASS" $$log

gl-reset: $(GL_BUILD)/netlist.vvp
	@$(call gl_run,gl_reset,$(GL_RESET_TIMEOUT),+reset_only)

gl-forwarding: $(GL_BUILD)/netlist.vvp
	@$(call gl_run,gl_forwarding,$(GL_FORWARDING_TIMEOUT),)
