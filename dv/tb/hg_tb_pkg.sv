package hg_tb_pkg;
  timeunit 1ps; timeprecision 1fs;

  `include "hg_tb_util.svh"
  `include "hg_tb_regs.svh"
  `include "hg_tb_xgmii.svh"
  `include "hg_tb_axi.svh"
  typedef class hg_tt_model;
  typedef class hg_cycle_clock;
  `include "hg_tb_model.svh"
  `include "hg_tb_env.svh"
  `include "hg_tb_tt.svh"
  typedef class hg_mgmt_cases;
  typedef class hg_sync_tests;
  typedef class hg_sync_mark_tests;
  typedef class hg_tt_tests;
  typedef class hg_reconfig_tests;
  typedef class hg_sync_reconfig_tests;
  typedef class hg_sched_tests;
  typedef class hg_timing_tests;
  typedef class hg_underrun_tests;
  typedef class hg_egress_tests;
  typedef class hg_edge_tests;
  typedef class hg_servo_tests;
  typedef class hg_steps_tests;
  typedef class hg_audit_tests;
  typedef class hg_count_tests;
  typedef class hg_limit_tests;
  typedef class hg_policing_tests;
  typedef class hg_rule_tests;
  typedef class hg_queue_tests;
  typedef class hg_status_tests;
  typedef class hg_link_tests;
  typedef class hg_short_cycle_tests;
  typedef class hg_arrival_tests;
  typedef class hg_burst_tests;
  typedef class hg_set_burst_tests;
  typedef class hg_walker_tests;
  typedef class hg_set_chain_tests;
  typedef class hg_recv_chain_tests;
  typedef class hg_sync_rate_tests;
  typedef class hg_lower_chain_tests;
  typedef class hg_sync_launch_tests;
  typedef class hg_runt_chain_tests;
  `include "hg_tb_tests.svh"
  `include "hg_tb_underrun.svh"
  `include "hg_tb_mgmt_cases.svh"
  `include "hg_tb_sync.svh"
  `include "hg_tb_sync_closes.svh"
  `include "hg_tb_sync_mark_tests.svh"
  `include "hg_tb_tt_tests.svh"
  `include "hg_tb_reconfig.svh"
  `include "hg_tb_reconfig_tests.svh"
  `include "hg_tb_sync_reconfig_tests.svh"
  `include "hg_tb_sched_tests.svh"
  `include "hg_tb_timing_tests.svh"
  `include "hg_tb_egress_tests.svh"
  `include "hg_tb_edge_tests.svh"
  `include "hg_tb_servo_tests.svh"
  `include "hg_tb_steps_tests.svh"
  `include "hg_tb_audit_tests.svh"
  `include "hg_tb_count_tests.svh"
  `include "hg_tb_limit_tests.svh"
  `include "hg_tb_policing_tests.svh"
  `include "hg_tb_rule_tests.svh"
  `include "hg_tb_queue_tests.svh"
  `include "hg_tb_status_tests.svh"
  `include "hg_tb_link_tests.svh"
  `include "hg_tb_short_cycle_tests.svh"
  `include "hg_tb_arrival_tests.svh"
  `include "hg_tb_burst_tests.svh"
  `include "hg_tb_set_burst_tests.svh"
  `include "hg_tb_walker_tests.svh"
  `include "hg_tb_set_chain_tests.svh"
  `include "hg_tb_recv_chain_tests.svh"
  `include "hg_tb_sync_rate_tests.svh"
  `include "hg_tb_lower_chain_tests.svh"
  `include "hg_tb_sync_launch_tests.svh"
  `include "hg_tb_runt_chain_tests.svh"
endpackage
