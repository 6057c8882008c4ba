package hg_tb_pkg;
  timeunit 1ps; timeprecision 1fs;

  `include "hg_tb_util.svh"
  `include "hg_tb_regs.svh"
  `include "hg_tb_xgmii.svh"
  `include "hg_tb_axi.svh"
  `include "hg_tb_model.svh"
  `include "hg_tb_env.svh"
  `include "hg_tb_tests.svh"
endpackage
