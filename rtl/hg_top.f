+incdir+${HG_ROOT}/rtl/include
${HG_ROOT}/rtl/pkg/hg_pkg.sv
${HG_ROOT}/rtl/sync/hg_sync_pkg.sv
${HG_ROOT}/rtl/common/hg_secded_pkg.sv
${HG_ROOT}/rtl/common/hg_replica_reg.sv
${HG_ROOT}/rtl/common/hg_ram_1r1w.sv
${HG_ROOT}/rtl/common/hg_ram_2clk.sv
${HG_ROOT}/rtl/common/hg_secded_enc.sv
${HG_ROOT}/rtl/common/hg_secded_dec.sv
${HG_ROOT}/rtl/common/hg_sync_cell.sv
${HG_ROOT}/rtl/common/hg_reset_sync.sv
${HG_ROOT}/rtl/common/hg_cycle_counter.sv
${HG_ROOT}/rtl/common/hg_crc32_64.sv
${HG_ROOT}/rtl/common/hg_async_link.sv
${HG_ROOT}/rtl/common/hg_async_fifo.sv
${HG_ROOT}/rtl/common/hg_pulse_sync.sv
${HG_ROOT}/rtl/mac/hg_mac_rx.sv
${HG_ROOT}/rtl/mac/hg_mac_tx.sv
${HG_ROOT}/rtl/mac/hg_mac.sv
${HG_ROOT}/rtl/time/hg_launch_to_tx.sv
${HG_ROOT}/rtl/time/hg_stamp_to_time.sv
${HG_ROOT}/rtl/time/hg_arrival_divider.sv
${HG_ROOT}/rtl/time/hg_arrival_cycle.sv
${HG_ROOT}/rtl/time/hg_cycle_divider.sv
${HG_ROOT}/rtl/time/hg_time_bridge.sv
${HG_ROOT}/rtl/time/hg_time_base.sv
${HG_ROOT}/rtl/sync/hg_sync_ingress.sv
${HG_ROOT}/rtl/sync/hg_sync_arbiter.sv
${HG_ROOT}/rtl/sync/hg_sync_cycles.sv
${HG_ROOT}/rtl/sync/hg_sync_collect.sv
${HG_ROOT}/rtl/sync/hg_sync_average.sv
${HG_ROOT}/rtl/sync/hg_sync_servo.sv
${HG_ROOT}/rtl/sync/hg_sync.sv
${HG_ROOT}/rtl/port/hg_ingress_pkg.sv
${HG_ROOT}/rtl/port/hg_ingress_fifo.sv
${HG_ROOT}/rtl/port/hg_ingress_input.sv
${HG_ROOT}/rtl/port/hg_ingress_lookup.sv
${HG_ROOT}/rtl/port/hg_ingress_port.sv
${HG_ROOT}/rtl/port/hg_egress_pkg.sv
${HG_ROOT}/rtl/port/hg_egress_fifo.sv
${HG_ROOT}/rtl/port/hg_egress_outstanding.sv
${HG_ROOT}/rtl/port/hg_egress_wire.sv
${HG_ROOT}/rtl/port/hg_egress_walk.sv
${HG_ROOT}/rtl/port/hg_egress_read.sv
${HG_ROOT}/rtl/port/hg_egress_editor.sv
${HG_ROOT}/rtl/port/hg_egress_output.sv
${HG_ROOT}/rtl/port/hg_egress_backlog.sv
${HG_ROOT}/rtl/port/hg_egress_port.sv
${HG_ROOT}/rtl/port/hg_host_port.sv
${HG_ROOT}/rtl/classifier/hg_cuckoo_pkg.sv
${HG_ROOT}/rtl/classifier/hg_header_parser.sv
${HG_ROOT}/rtl/classifier/hg_stream_table.sv
${HG_ROOT}/rtl/classifier/hg_cuckoo_lookup.sv
${HG_ROOT}/rtl/classifier/hg_cuckoo_insert.sv
${HG_ROOT}/rtl/classifier/hg_classifier.sv
${HG_ROOT}/rtl/policer/hg_rc_policer.sv
${HG_ROOT}/rtl/policer/hg_rate_limiter.sv
${HG_ROOT}/rtl/policer/hg_policer.sv
${HG_ROOT}/rtl/buffer/hg_buffer_arbiter.sv
${HG_ROOT}/rtl/buffer/hg_buffer_admission.sv
${HG_ROOT}/rtl/buffer/hg_free_lists.sv
${HG_ROOT}/rtl/buffer/hg_cell_links.sv
${HG_ROOT}/rtl/buffer/hg_buffer_write.sv
${HG_ROOT}/rtl/buffer/hg_buffer_read.sv
${HG_ROOT}/rtl/buffer/hg_buffer_release.sv
${HG_ROOT}/rtl/buffer/hg_buffer_manager.sv
${HG_ROOT}/rtl/queue/hg_queue_port.sv
${HG_ROOT}/rtl/queue/hg_slot_pipeline.sv
${HG_ROOT}/rtl/queue/hg_queue_manager.sv
${HG_ROOT}/rtl/dispatch/hg_dispatch_table.sv
${HG_ROOT}/rtl/dispatch/hg_launch_time.sv
${HG_ROOT}/rtl/dispatch/hg_table_walker.sv
${HG_ROOT}/rtl/dispatch/hg_slot_service.sv
${HG_ROOT}/rtl/dispatch/hg_guard_limit.sv
${HG_ROOT}/rtl/dispatch/hg_wire_projection.sv
${HG_ROOT}/rtl/dispatch/hg_lower_select.sv
${HG_ROOT}/rtl/dispatch/hg_dispatch.sv
${HG_ROOT}/rtl/dispatch/hg_scrubber.sv
${HG_ROOT}/rtl/mgmt/hg_event_fifo.sv
${HG_ROOT}/rtl/mgmt/hg_counter_arbiter.sv
${HG_ROOT}/rtl/mgmt/hg_counter_ram.sv
${HG_ROOT}/rtl/mgmt/hg_counters.sv
${HG_ROOT}/rtl/mgmt/hg_ecc_log.sv
${HG_ROOT}/rtl/mgmt/hg_table_cmd.sv
${HG_ROOT}/rtl/mgmt/hg_axil_slave.sv
${HG_ROOT}/rtl/mgmt/hg_regs_config.sv
${HG_ROOT}/rtl/mgmt/hg_regs_time.sv
${HG_ROOT}/rtl/mgmt/hg_regs_access.sv
${HG_ROOT}/rtl/mgmt/hg_reg_bridge.sv
${HG_ROOT}/rtl/mgmt/hg_regfile.sv
${HG_ROOT}/rtl/reconfig/hg_reconfig_pkg.sv
${HG_ROOT}/rtl/mgmt/hg_regs_schedule.sv
${HG_ROOT}/rtl/reconfig/hg_commit_ctrl.sv
${HG_ROOT}/rtl/reconfig/hg_epoch_fanout.sv
${HG_ROOT}/rtl/reconfig/hg_entry_check.sv
${HG_ROOT}/rtl/reconfig/hg_stream_sweep.sv
${HG_ROOT}/rtl/reconfig/hg_validator.sv
${HG_ROOT}/rtl/reconfig/hg_reconfig.sv
${HG_ROOT}/rtl/mgmt/hg_regs_sync.sv
${HG_ROOT}/rtl/mgmt/hg_mgmt.sv
${HG_ROOT}/rtl/top/hg_egress_lane.sv
${HG_ROOT}/rtl/top/hg_top.sv
