module hg_time_bridge
  import hg_pkg::*;
(
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input hg_count_t count_gray_i,
    input logic      active_i,
    input hg_ns_t    now_ns_i,
    input logic      jump_i,

    output hg_obs_t obs_o
);

  `include "hg_assert.svh"

  localparam int unsigned SYNC_STAGES = 2;

  hg_count_t gray_sync;
  hg_count_t binary_d;
  hg_count_t binary_q;
  logic      changed;
  logic      in_step;
  hg_obs_t   obs_d;
  hg_obs_t   obs_q;

  hg_sync_cell #(
      .WIDTH (HG_COUNT_W),
      .STAGES(SYNC_STAGES)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(count_gray_i),
      .data_o(gray_sync)
  );

  // gray to binary
  always_comb begin
    binary_d[HG_COUNT_W-1] = gray_sync[HG_COUNT_W-1];
    for (int bit_index = HG_COUNT_W - 2; bit_index >= 0; bit_index--) begin
      binary_d[bit_index] = binary_d[bit_index+1] ^ gray_sync[bit_index];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      binary_q <= '0;
    end else begin
      binary_q <= binary_d;
    end
  end

  // The core clock is more than three times the domain clock, so every edge
  // of the count is seen as a step of one. Any other change comes from a
  // domain reset, and the observation stays invalid until the next clean step.
  assign changed = binary_q != obs_q.count;
  assign in_step = binary_q == obs_q.count + 1'b1;

  always_comb begin
    obs_d = obs_q;
    if (changed) begin
      obs_d.count = binary_q;
      obs_d.ns    = now_ns_i;
      obs_d.valid = in_step;
    end
    if (!active_i || jump_i) begin
      obs_d.valid = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      obs_q <= '0;
    end else begin
      obs_q <= obs_d;
    end
  end

  assign obs_o = obs_q;

  `HG_ASSERT(a_valid_needs_active, clk_i, rst_ni, obs_q.valid |-> $past(active_i))

endmodule
