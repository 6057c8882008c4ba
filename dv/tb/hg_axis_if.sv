interface hg_axis_if (
    input logic clk
);
  timeunit 1ps; timeprecision 1fs;

  logic        tvalid;
  logic        tready;
  logic [63:0] tdata;
  logic [ 7:0] tkeep;
  logic        tlast;
  logic [16:0] tuser;
endinterface
