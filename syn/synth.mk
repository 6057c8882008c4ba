FLOW_HOME ?= /opt/orfs/flow
NUM_CORES ?= 4
SYN_BUILD := $(HG_ROOT)/build/syn

# units small enough to go through layout one at a time
PNR_UNITS ?= hg_time_base hg_dispatch hg_egress_port hg_ingress_port hg_policer

HG_ORFS = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(HG_ROOT)/syn/config.mk NUM_CORES=$(NUM_CORES)
HG_TIMING = run RUN_SCRIPT=$(HG_ROOT)/syn/timing.tcl

.PHONY: synth synth-unit pnr

synth:
	$(HG_ORFS) WORK_HOME=$(SYN_BUILD)/hg_top UNIT= synth
	$(HG_ORFS) WORK_HOME=$(SYN_BUILD)/hg_top UNIT= $(HG_TIMING) RUN_LOG_NAME_STEM=1_3_timing

synth-unit:
	@test -n "$(UNIT)" || { echo "usage: make synth-unit UNIT=<module>"; exit 1; }
	$(HG_ORFS) WORK_HOME=$(SYN_BUILD)/$(UNIT) UNIT=$(UNIT) synth
	$(HG_ORFS) WORK_HOME=$(SYN_BUILD)/$(UNIT) UNIT=$(UNIT) $(HG_TIMING) RUN_LOG_NAME_STEM=1_3_timing

pnr:
	set -e; for unit in $(PNR_UNITS); do \
	  $(HG_ORFS) WORK_HOME=$(SYN_BUILD)/pnr/$$unit UNIT=$$unit finish; \
	  ! grep -q violation $(SYN_BUILD)/pnr/$$unit/reports/asap7/$$unit/base/5_route_drc.rpt; \
	  $(HG_ORFS) WORK_HOME=$(SYN_BUILD)/pnr/$$unit UNIT=$$unit $(HG_TIMING) RUN_LOG_NAME_STEM=6_3_timing HG_FINAL=1; \
	done
