module hg_tb_epoch_check
  import hg_pkg::*;
  import hg_reconfig_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input hg_epoch_t [HG_PORTS-1:0] epoch_i
);

  `include "hg_assert.svh"

  logic      ports_agree;
  logic      flipped;
  hg_epoch_t previous_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_q <= '0;
    end else begin
      previous_q <= epoch_i[0];
    end
  end

  always_comb begin
    ports_agree = 1'b1;
    for (int p = 1; p < HG_PORTS; p++) ports_agree &= epoch_i[p] == epoch_i[0];
  end

  assign flipped = previous_q.running && epoch_i[0].running
                && previous_q.active != epoch_i[0].active;

  // every port sees the same epoch in every core cycle, and an activation
  // comes from a pending commit and keeps the banks next to its boundary
  `HG_ASSERT(p_ports_agree, clk_i, rst_ni, ports_agree)
  `HG_ASSERT(p_flip_from_pending, clk_i, rst_ni, flipped |-> previous_q.pending)
  `HG_ASSERT(p_flip_keeps_banks, clk_i, rst_ni,
             flipped |-> hg_cycle_bank(previous_q, epoch_i[0].since_cycle)
             == hg_cycle_bank(epoch_i[0], epoch_i[0].since_cycle)
             && hg_cycle_bank(previous_q, epoch_i[0].since_cycle - 1'b1)
             == hg_cycle_bank(epoch_i[0], epoch_i[0].since_cycle - 1'b1))

endmodule
