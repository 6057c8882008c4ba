+incdir+${HG_ROOT}/rtl/include
${HG_ROOT}/rtl/pkg/hg_pkg.sv
${HG_ROOT}/rtl/common/hg_secded_pkg.sv
${HG_ROOT}/rtl/common/hg_ram_1r1w.sv
${HG_ROOT}/rtl/common/hg_secded_enc.sv
${HG_ROOT}/rtl/common/hg_secded_dec.sv
${HG_ROOT}/rtl/common/hg_sync_cell.sv
${HG_ROOT}/rtl/common/hg_reset_sync.sv
${HG_ROOT}/rtl/common/hg_cycle_counter.sv
${HG_ROOT}/rtl/mac/hg_mac.sv
${HG_ROOT}/rtl/time/hg_time_base.sv
${HG_ROOT}/rtl/port/hg_ingress_port.sv
${HG_ROOT}/rtl/port/hg_egress_port.sv
${HG_ROOT}/rtl/port/hg_host_port.sv
${HG_ROOT}/rtl/classifier/hg_classifier.sv
${HG_ROOT}/rtl/policer/hg_policer.sv
${HG_ROOT}/rtl/buffer/hg_buffer_manager.sv
${HG_ROOT}/rtl/queue/hg_queue_manager.sv
${HG_ROOT}/rtl/dispatch/hg_dispatch.sv
${HG_ROOT}/rtl/mgmt/hg_mgmt.sv
${HG_ROOT}/rtl/top/hg_top.sv
