module hg_pulse_sync #(
    parameter int unsigned STAGES = 3
) (
    input logic clk_src_i,
    input logic rst_src_ni,
    input logic pulse_i,

    input  logic clk_dst_i,
    input  logic rst_dst_ni,
    output logic pulse_o
);

  `include "hg_assert.svh"

  // The toggle is cleared only while both sides are in reset, so a reset of
  // either side alone never moves it. When the destination releases first,
  // the release is asynchronous to the source clock, which is safe because
  // pulse_i is low while the source is in reset and the toggle holds.
  logic toggle_rst_n;
  logic toggle_q;

  assign toggle_rst_n = rst_src_ni || rst_dst_ni;

  always_ff @(posedge clk_src_i or negedge toggle_rst_n) begin
    if (!toggle_rst_n) begin
      toggle_q <= 1'b0;
    end else if (pulse_i) begin
      toggle_q <= !toggle_q;
    end
  end

  // The upper bit marks a real sample of the toggle. After a destination
  // reset the first real sample is taken as the reference and gives no
  // pulse, so pulses sent while the destination was in reset are dropped.
  logic [1:0] seen;
  logic [1:0] seen_q;

  hg_sync_cell #(
      .WIDTH (2),
      .STAGES(STAGES)
  ) u_toggle_sync (
      .clk_i (clk_dst_i),
      .rst_ni(rst_dst_ni),
      .data_i({1'b1, toggle_q}),
      .data_o(seen)
  );

  always_ff @(posedge clk_dst_i or negedge rst_dst_ni) begin
    if (!rst_dst_ni) begin
      seen_q <= '0;
    end else begin
      seen_q <= seen;
    end
  end

  // Each toggle level must last two destination periods to be sampled, so
  // pulse_i may be high on consecutive cycles only while the source clock is
  // below half the destination clock.
  assign pulse_o = seen_q[1] && (seen[0] != seen_q[0]);

  `HG_ASSERT(a_reference_kept, clk_dst_i, rst_dst_ni, seen_q[1] |-> seen[1])

endmodule
