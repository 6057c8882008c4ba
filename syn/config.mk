export PLATFORM = asap7

HG_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
HG_SYN := $(HG_ROOT)/syn

# top module: the whole design unless UNIT names a unit
UNIT ?=
export DESIGN_NAME = $(if $(UNIT),$(UNIT),hg_top)
export DESIGN_NICKNAME = $(DESIGN_NAME)

# sources
HG_FILES := $(subst $${HG_ROOT},$(HG_ROOT),$(filter-out +incdir+%,$(file < $(HG_ROOT)/rtl/hg_top.f)))
export VERILOG_INCLUDE_DIRS = $(HG_ROOT)/rtl/include
ifeq ($(UNIT),)
export VERILOG_FILES = $(HG_FILES)
else
# a unit reads the packages and its own file, and slang finds the
# modules below it by name, so a unit builds while other files change
export VERILOG_FILES = $(filter %_pkg.sv,$(HG_FILES)) $(wildcard $(HG_ROOT)/rtl/*/$(UNIT).sv)
export SYNTH_SLANG_ARGS = --libext .sv $(addprefix -y ,$(wildcard $(HG_ROOT)/rtl/*/))
endif
export VERILOG_DEFINES = -D HG_RAM_MACROS

# top parameters as name and value pairs, for reduced sizes
HG_PARAMS ?= $(if $(HG_LAYOUT),$(LAYOUT_PARAMS_$(UNIT)))
export VERILOG_TOP_PARAMS = $(HG_PARAMS)

# Layout sizes of the units past 40,000 cells. The buffer and queues keep
# the 512 cells of the gate-level netlist. Streams stop at 64, because at 32
# the queue manager's slot tables fall back from register files to flops and
# the unit grows. hg_egress_lane is laid out at production size.
LAYOUT_PARAMS_hg_buffer_manager = CELLS 512
LAYOUT_PARAMS_hg_mgmt = STREAMS 64
LAYOUT_PARAMS_hg_queue_manager = CELLS 512 STREAMS 64 QUEUE_PORTS 2 SLOT_PORTS 2
export SDC_FILE = $(HG_SYN)/constraint.sdc
export ABC_CLOCK_PERIOD_IN_PS = 1739

# synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# register file macros behind hg_ram_1r1w
export ADDITIONAL_LEFS = $(addprefix $(PLATFORM_DIR)/lef/,fakeregfile_128x64.lef fakeregfile_64x64.lef fakeregfile_32x46.lef)
export ADDITIONAL_LIBS = $(addprefix $(PLATFORM_DIR)/lib/NLDM/,fakeregfile_128x64.lib fakeregfile_64x64.lib fakeregfile_32x46.lib)
export GDS_ALLOW_EMPTY = fake.*

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# layout
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55
export MACRO_PLACE_HALO = 2 2
export TNS_END_PERCENT = 100

# The register files have all their pins on one edge at every other M4
# track. hg_mac faces its FIFO macros pin edge to pin edge, so each keeps 8 um
# free for the router to fan them out, and the core grows to make room.
# hg_ingress_port holds 16 of the same fakeregfile_32x46 and gets the same.
# hg_policer, with 32 register files, still overflowed in global routing
# after 40 extra iterations at the general settings, so it gets the same too.
ifneq ($(filter $(UNIT),hg_mac hg_ingress_port hg_policer),)
export CORE_UTILIZATION = 20
export PLACE_DENSITY = 0.45
export MACRO_PLACE_HALO = 8 4
endif

# hg_egress_lane ended detailed routing at the general settings with one
# end-of-line spacing violation on M4 between two read data pins of its entry
# table, so its macros get the same pin edge room. At the lower utilization
# of the units above its detailed routing outgrew the machine's 23 GB.
ifeq ($(UNIT),hg_egress_lane)
export MACRO_PLACE_HALO = 8 4
endif

# hg_mac drives its XGMII and gray count outputs straight from flops, which
# meet the output hold requirement by only a few ps after repair, and routing
# takes that back, so its hold repair keeps a margin.
ifeq ($(UNIT),hg_mac)
export HOLD_SLACK_MARGIN = 20
endif

# The gated read clocks of the staging RAM of hg_ingress_port arrive about
# 250 ps before the flop clocks, so the short paths from its macros into
# flops fail hold at the slow corner after routing unless hold repair keeps
# a margin.
ifeq ($(UNIT),hg_ingress_port)
export HOLD_SLACK_MARGIN = 40
endif

# hg_mgmt has 5,745 pins, which need about 550 um of edge at the pin placer's
# two-track spacing. At 40 % its reduced core only just gives that.
ifeq ($(UNIT),hg_mgmt)
export CORE_UTILIZATION = 30
endif

# hg_classifier is 232 register files and few cells. Global placement leaves
# some cells inside the macro field, further from a free row than the default
# limit of detailed placement (500 sites, 100 rows), which then fails.
ifeq ($(UNIT),hg_classifier)
export DETAIL_PLACEMENT_ARGS = -max_displacement {2000 400}
endif

# Global routing of hg_queue_manager ends with one overflowed edge beside its
# register files after the extra iterations, so it hands that edge to the
# detailed router, whose result the layout check still requires to be clean.
ifeq ($(UNIT),hg_queue_manager)
export GLOBAL_ROUTE_ARGS = -congestion_iterations 30 -congestion_report_iter_step 5 -verbose \
  -allow_congestion
endif

# end on a violation count rather than iterate on stubborn tiles
export DETAILED_ROUTE_END_ITERATION = 30
