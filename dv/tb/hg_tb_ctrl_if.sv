interface hg_tb_ctrl_if (
    input logic clk_core,
    input logic clk_tx
);
  timeunit 1ps; timeprecision 1fs;

  realtime core_period;
  logic    rst_core_n;
  logic    rst_tx_n;
  longint  core_cycles;
  longint  tx_cycles;
  logic    irq;
  // buffer read requests withheld per port
  logic [8:0] read_hold;

  // backdoor loads of counter rows and continuous time
  int           load_count = 0;
  int           load_target;
  int           load_row;
  logic [191:0] load_value;
endinterface
