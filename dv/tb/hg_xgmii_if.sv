interface hg_xgmii_if (
    input logic clk
);
  timeunit 1ps; timeprecision 1fs;

  logic    [63:0] d;
  logic    [ 7:0] c;
  logic           rst_n;
  realtime        period;
endinterface
