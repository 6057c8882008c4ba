GL_BUILD := $(HG_ROOT)/build/gl
GL_WORK := $(HG_ROOT)/build/syn/gl
GL_SIZES ?= MAC_PORTS=2 CELLS=512 STREAMS=16 BUCKETS=8 DISPATCH_ENTRIES=16
GL_NETLIST := $(GL_WORK)/results/asap7/hg_top/base/1_2_yosys.v
GL_CELLS := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_TIMEOUT ?= 7200

.PHONY: gl gl-rtl gl-synth gl-timing

# the testbench against the RTL at the same sizes, to separate testbench
# faults from netlist faults
gl-rtl:
	@mkdir -p $(GL_BUILD)
	verilator --binary --timing -O2 -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
	  -j $(TEST_JOBS) --top-module hg_gl_tb $(addprefix -G,$(GL_SIZES)) -Mdir $(GL_BUILD)/rtl \
	  -f $(TOP_F) $(HG_ROOT)/dv/gl/hg_gl_tb.sv > $(GL_BUILD)/rtl_build.log 2>&1 \
	  || (tail -20 $(GL_BUILD)/rtl_build.log; exit 1)
	$(GL_BUILD)/rtl/Vhg_gl_tb > $(GL_BUILD)/rtl.log 2>&1; tail -3 $(GL_BUILD)/rtl.log
	@grep -q "^TEST gl_forwarding PASS" $(GL_BUILD)/rtl.log

gl-synth:
	$(HG_ORFS) WORK_HOME=$(GL_WORK) UNIT= HG_PARAMS="$(subst =, ,$(GL_SIZES))" synth

# the reduced netlist timed like make synth, for the paths between units
gl-timing: gl-synth
	$(HG_ORFS) WORK_HOME=$(GL_WORK) UNIT= HG_PARAMS="$(subst =, ,$(GL_SIZES))" $(HG_TIMING) \
	  RUN_LOG_NAME_STEM=1_3_timing

# the netlist starts from X in every flop and macro line
gl: gl-synth
	@mkdir -p $(GL_BUILD)
	iverilog -g2012 -DHG_GL_NETLIST -o $(GL_BUILD)/netlist.vvp -s hg_gl_tb \
	  $(addprefix -Phg_gl_tb.,$(GL_SIZES)) $(HG_ROOT)/dv/gl/hg_gl_tb.sv $(GL_NETLIST) \
	  $(wildcard $(HG_ROOT)/syn/models/*.v) $(wildcard $(GL_CELLS)/*RVT*.v) $(GL_CELLS)/empty.v \
	  > $(GL_BUILD)/netlist_build.log 2>&1 || (tail -20 $(GL_BUILD)/netlist_build.log; exit 1)
	timeout $(GL_TIMEOUT) vvp -n $(GL_BUILD)/netlist.vvp > $(GL_BUILD)/netlist.log 2>&1; \
	  tail -3 $(GL_BUILD)/netlist.log
	@grep -q "^TEST gl_forwarding PASS" $(GL_BUILD)/netlist.log
