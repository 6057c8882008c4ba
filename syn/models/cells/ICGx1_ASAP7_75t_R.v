// Integrated clock gate of the ASAP7 library, a latch open while CLK is low
// and an AND gate, for simulations of the silicon build without the
// library's own models. The gate-level simulation reads the library's model
// instead.
module ICGx1_ASAP7_75t_R (
    input  CLK,
    input  ENA,
    input  SE,
    output GCLK
);

  reg enable_latched;

  // the latch is the cell's function
  /* verilator lint_off LATCH */
  always @(CLK or ENA or SE) begin
    if (!CLK) begin
      enable_latched = ENA | SE;
    end
  end
  /* verilator lint_on LATCH */

  assign GCLK = CLK & enable_latched;

endmodule
