module hg_launch_to_tx
  import hg_pkg::*;
(
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic    valid_i,
    // the count wraps at 16 bits, so only the low 21 bits of the time matter
    /* verilator lint_off UNUSEDSIGNAL */
    input hg_ns_t  launch_ns_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input hg_obs_t tx_obs_i,

    output logic      valid_o,
    output hg_stamp_t launch_o
);

  `include "hg_assert.svh"

  // The product is kept in units of 0.2 ns (1/32 tx cycle), where 6.4 ns is
  // exact. Only the low bits of the difference reach the 16-bit count, so the
  // arithmetic is 21 bits wide.
  localparam int unsigned FIX_W = HG_COUNT_W + 5;

  // The observation lags the count edge by 2.5 core cycles on average (4.348
  // ns, see hg_stamp_to_time), which is 22 units. Another 8 units (1.6 ns)
  // make the floor round to the nearest lane.
  localparam logic [FIX_W-1:0] OFFSET = FIX_W'(30);

  logic      [FIX_W-1:0] delta_d;
  logic      [FIX_W-1:0] delta_q;
  // bits below the lane only carry into it
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [FIX_W-1:0] scaled_d;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [FIX_W-1:4] scaled_q;
  hg_count_t             base_q;
  hg_count_t             scaled_base_q;
  logic      [      2:0] valid_q;
  hg_stamp_t             launch_d;
  hg_stamp_t             launch_q;

  // time to go
  assign delta_d = launch_ns_i[FIX_W-1:0] - tx_obs_i.ns[FIX_W-1:0];

  // delta x 5 plus offset
  assign scaled_d = (delta_q << 2) + delta_q + OFFSET;

  // cycles and lane
  assign launch_d.count = scaled_base_q + scaled_q[FIX_W-1:5];
  assign launch_d.lane = scaled_q[4];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[1:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      delta_q <= delta_d;
      base_q  <= tx_obs_i.count;
    end
    if (valid_q[0]) begin
      scaled_q      <= scaled_d[FIX_W-1:4];
      scaled_base_q <= base_q;
    end
    if (valid_q[1]) begin
      launch_q <= launch_d;
    end
  end

  assign valid_o  = valid_q[2];
  assign launch_o = launch_q;

  `HG_ASSERT(a_obs_valid, clk_i, rst_ni, valid_i |-> tx_obs_i.valid)

endmodule
