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

  // the destination must sample each toggle level, so pulses come at most
  // once per destination period
  logic toggle_q;
  logic toggle_seen;
  logic toggle_seen_q;

  always_ff @(posedge clk_src_i or negedge rst_src_ni) begin
    if (!rst_src_ni) begin
      toggle_q <= 1'b0;
    end else if (pulse_i) begin
      toggle_q <= !toggle_q;
    end
  end

  hg_sync_cell #(
      .WIDTH (1),
      .STAGES(STAGES)
  ) u_toggle_sync (
      .clk_i (clk_dst_i),
      .rst_ni(rst_dst_ni),
      .data_i(toggle_q),
      .data_o(toggle_seen)
  );

  always_ff @(posedge clk_dst_i or negedge rst_dst_ni) begin
    if (!rst_dst_ni) begin
      toggle_seen_q <= 1'b0;
    end else begin
      toggle_seen_q <= toggle_seen;
    end
  end

  // A reset of either side alone can leave the two toggles unequal and give
  // one extra pulse, so the user gates pulse_o with its own link state.
  assign pulse_o = toggle_seen ^ toggle_seen_q;

endmodule
