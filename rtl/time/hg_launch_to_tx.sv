module hg_launch_to_tx
  import hg_pkg::*;
(
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic           valid_i,
    // the count wraps at 16 bits, so only the low 21 bits of the time matter
    /* verilator lint_off UNUSEDSIGNAL */
    input hg_ns_t         launch_ns_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    [31:0] launch_cont_i,
    input hg_obs_t        tx_obs_i,
    // the transmitter is in reset, so the last launch no longer spaces the next
    input logic           restart_i,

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

  // launches closer than this in continuous time keep their spacing
  localparam int unsigned SPAN_W = 12;
  localparam int unsigned POS_W = HG_COUNT_W + 1;
  localparam int unsigned STEP_W = SPAN_W - 1;

  logic      [ FIX_W-1:0] delta_d;
  logic      [ FIX_W-1:0] delta_q;
  // bits below the lane only carry into it
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [ FIX_W-1:0] scaled_d;
  logic      [SPAN_W+2:0] step_d;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [ FIX_W-1:4] scaled_q;
  hg_count_t              base_q;
  hg_count_t              scaled_base_q;
  logic      [       3:0] valid_q;
  logic      [ POS_W-1:0] nearest_d;
  logic      [ POS_W-1:0] nearest_q;
  logic      [ POS_W-1:0] next_q;
  logic      [ POS_W-1:0] earliest_q;
  logic                   late;
  hg_stamp_t              launch_d;
  hg_stamp_t              launch_q;

  // last launch, and the span to it in continuous time
  logic                   last_valid_q;
  logic      [      31:0] last_cont_q;
  logic      [      31:0] span_q;
  logic                   near_q;
  logic                   near1_q;
  logic                   near2_q;
  logic      [STEP_W-1:0] step_q;

  // time to go
  assign delta_d = launch_ns_i[FIX_W-1:0] - tx_obs_i.ns[FIX_W-1:0];

  // delta x 5 plus offset
  assign scaled_d = (delta_q << 2) + delta_q + OFFSET;

  // cycles and lane, as one position in lanes
  assign nearest_d = {scaled_base_q + scaled_q[FIX_W-1:5], scaled_q[4]};

  // whole lanes (3.2 ns) in the span, span x 5 / 16
  assign step_d = ({3'b000, span_q[SPAN_W-1:0]} << 2) + {3'b000, span_q[SPAN_W-1:0]};

  // Two observations can disagree by one lane, so the nearest lane of a
  // launch may lie fewer lanes after the last one than their continuous times
  // are apart, and the transmitter could not start it there. It then takes
  // the lane after the nearest one.
  assign late = near2_q && $signed(earliest_q - nearest_q) > 0;
  assign launch_d = late ? next_q : nearest_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      last_valid_q <= 1'b0;
      last_cont_q  <= '0;
    end else begin
      valid_q <= {valid_q[2:0], valid_i};
      if (restart_i) begin
        last_valid_q <= 1'b0;
      end else if (valid_i) begin
        last_valid_q <= 1'b1;
        last_cont_q  <= launch_cont_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      delta_q <= delta_d;
      base_q  <= tx_obs_i.count;
      span_q  <= launch_cont_i - last_cont_q;
      near_q  <= last_valid_q && !restart_i;
    end
    if (valid_q[0]) begin
      scaled_q      <= scaled_d[FIX_W-1:4];
      scaled_base_q <= base_q;
      near1_q       <= near_q && span_q[31:SPAN_W] == '0 && span_q != '0;
      step_q        <= step_d[SPAN_W+2:4];
    end
    if (valid_q[1]) begin
      nearest_q  <= nearest_d;
      next_q     <= nearest_d + 1'b1;
      earliest_q <= {launch_q.count, launch_q.lane} + POS_W'(step_q);
      near2_q    <= near1_q;
    end
    if (valid_q[2]) begin
      launch_q <= launch_d;
    end
  end

  assign valid_o  = valid_q[3];
  assign launch_o = launch_q;

  `HG_ASSERT(a_obs_valid, clk_i, rst_ni, valid_i |-> tx_obs_i.valid)
  // launches come at least two cycles apart, so each finds the lane of the one before
  `HG_ASSERT(a_spaced, clk_i, rst_ni, valid_i |=> !valid_i)
  `HG_INVARIANT(a_one_lane_late, clk_i, rst_ni,
                !valid_q[3] || {launch_q.count, launch_q.lane} - nearest_q <= POS_W'(1))

endmodule
