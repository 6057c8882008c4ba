module hg_epoch_fanout
  import hg_pkg::*;
  import hg_reconfig_pkg::*;
#(
    parameter int unsigned COPIES = HG_PORTS
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  hg_epoch_t              epoch_i,
    output hg_epoch_t [COPIES-1:0] epoch_o
);

  `include "hg_assert.svh"

  // one register chain per consumer keeps the fanout local, and equal depth
  // makes every consumer see a change in the same cycle
  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    hg_epoch_t [HG_EPOCH_STAGES-1:0] stage_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_q <= '0;
      end else begin
        stage_q[0] <= epoch_i;
        for (int stage = 1; stage < HG_EPOCH_STAGES; stage++) begin
          stage_q[stage] <= stage_q[stage-1];
        end
      end
    end

    assign epoch_o[copy] = stage_q[HG_EPOCH_STAGES-1];

    `HG_INVARIANT(a_epoch_copy_equal, clk_i, rst_ni, epoch_o[copy] == epoch_o[0])
  end

  // an activation comes from a pending commit and keeps the bank of the
  // cycles on both sides of its boundary
  `HG_ASSERT_IMPLIES(a_epoch_flip_pending, clk_i, rst_ni, $past(epoch_o[0].running)
                     && epoch_o[0].running && $past(epoch_o[0].active) != epoch_o[0].active,
                     $past(epoch_o[0].pending))
  `HG_ASSERT_IMPLIES(a_epoch_flip_keeps_banks, clk_i, rst_ni, $past(epoch_o[0].running)
                     && epoch_o[0].running && $past(epoch_o[0].active) != epoch_o[0].active,
                     hg_cycle_bank($past(epoch_o[0]), epoch_o[0].since_cycle) == hg_cycle_bank(
                     epoch_o[0], epoch_o[0].since_cycle) && hg_cycle_bank(
                     $past(epoch_o[0]), epoch_o[0].since_cycle - 1'b1) == hg_cycle_bank(
                     epoch_o[0], epoch_o[0].since_cycle - 1'b1))

endmodule
