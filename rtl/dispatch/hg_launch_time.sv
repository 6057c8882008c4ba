module hg_launch_time
  import hg_pkg::*;
#(
    parameter int unsigned TAG_W = 1
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input hg_timebus_t                     time_i,
    input hg_cycle_num_t                   limit_cycle_i,
    input logic          [HG_CYCLE_NS_W:0] limit_ns_i,

    input logic                      valid_i,
    input logic          [TAG_W-1:0] tag_i,
    input hg_cycle_num_t             cycle_i,
    input hg_cycle_ns_t              offset_i,
    input logic                      next_cycle_i,

    output logic                      valid_o,
    output logic          [TAG_W-1:0] tag_o,
    output hg_cycle_num_t             target_o,
    output logic                      due_o,
    output logic                      early_o,
    output logic          [     31:0] time_o,
    output hg_ns_t                    sync_o,
    output hg_ns_t                    cont_o
);

  `include "hg_assert.svh"

  localparam int unsigned REL_W = 34;

  typedef logic signed [REL_W-1:0] rel_t;

  localparam rel_t LEAD = rel_t'(HG_DISPATCH_LEAD_NS);
  localparam hg_cycle_ns_t MIN_CYCLE = hg_cycle_ns_t'(512);

  // The guard needs no entry time more than 2^29 ns ahead. A later one is
  // cut to the first multiple of 2^29 ns of continuous time beyond that,
  // which moves only every 2^29 ns, so the held guard time stays put.
  localparam int unsigned HORIZON_W = 29;
  localparam rel_t HORIZON_TOP = rel_t'(1) <<< (HORIZON_W + 1);

  // evaluation pipeline: the entry time relative to now, from one time sample
  logic                            eval1_valid_q;
  logic          [      TAG_W-1:0] eval1_q;
  hg_cycle_num_t                   eval1_limit_cycles_q;
  logic                            eval1_limit_ns_q;
  hg_timebus_t                     eval1_time_q;
  hg_cycle_num_t                   eval1_ahead_q;
  logic signed   [HG_CYCLE_NS_W:0] eval1_within_q;
  hg_cycle_num_t                   eval1_target_q;
  logic                            eval2_valid_q;
  logic          [      TAG_W-1:0] eval2_q;
  hg_timebus_t                     eval2_time_q;
  hg_cycle_num_t                   eval2_target_q;
  rel_t                            eval2_cycles_q;
  logic signed   [HG_CYCLE_NS_W:0] eval2_within_q;
  logic                            eval2_far_q;
  logic                            eval2_early_q;
  logic                            eval3_valid_q;
  logic          [      TAG_W-1:0] eval3_q;
  // the last stages read only synchronized and continuous time
  /* verilator lint_off UNUSEDSIGNAL */
  hg_timebus_t                     eval3_time_q;
  /* verilator lint_on UNUSEDSIGNAL */
  hg_cycle_num_t                   eval3_target_q;
  rel_t                            eval3_rel_q;
  rel_t                            eval3_horizon_q;
  logic                            eval3_far_q;
  logic                            eval3_early_q;
  logic                            eval4_valid_q;
  logic          [      TAG_W-1:0] eval4_q;
  hg_cycle_num_t                   eval4_target_q;
  logic                            eval4_due_q;
  logic                            eval4_early_q;
  logic          [           31:0] eval4_guard_q;
  logic          [           31:0] eval4_sync_low_q;
  logic                            eval4_sync_carry_q;
  logic          [           31:0] eval4_sync_high_q;
  logic          [           31:0] eval4_cont_low_q;
  logic                            eval4_cont_carry_q;
  logic          [           31:0] eval4_cont_high_q;
  logic          [           31:0] eval4_rel_high_q;
  logic                            result_valid_q;
  logic          [      TAG_W-1:0] result_q;
  hg_cycle_num_t                   result_target_q;
  logic                            result_due_q;
  logic                            result_early_q;
  logic          [           31:0] result_time_q;
  hg_ns_t                          result_sync_q;
  hg_ns_t                          result_cont_q;

  rel_t                            cycle1;
  rel_t                            cycles2;
  logic                            far1;
  rel_t                            rel3;
  logic                            beyond3;
  // at most 2^30, so the high bits are zero or a sign
  /* verilator lint_off UNUSEDSIGNAL */
  rel_t                            guard_rel;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cycle1 = rel_t'(eval1_time_q.cycle_len_ns);
  assign far1   = !eval1_ahead_q[31] && eval1_ahead_q > 32'd2;

  always_comb begin
    unique case (eval1_ahead_q)
      32'd0:   cycles2 = '0;
      32'd1:   cycles2 = cycle1;
      default: cycles2 = eval1_ahead_q[31] ? -cycle1 : cycle1 <<< 1;
    endcase
  end

  // An entry more than one cycle behind is taken as one cycle behind. Its
  // launch time is then still in the past, so the frame leaves at once as
  // late, and no launch time wraps below zero.
  //
  // An entry more than two cycles ahead, which the seek after a start can
  // leave with a short cycle, is taken as two cycles ahead and is never due.
  // Its guard time then lies before its entry time and moves only at a cycle
  // start. A guard time clamped far ahead would let lower-class frames
  // committed against it still be on the wire when the entry comes within
  // two cycles.
  assign rel3 = eval2_cycles_q + rel_t'(eval2_within_q);
  assign beyond3 = eval3_rel_q > eval3_horizon_q;
  assign guard_rel = beyond3 ? eval3_horizon_q : eval3_rel_q;

  // the low ns of continuous time, kept for the guard time of the last stage
  logic [31:0] eval4_cont_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eval1_valid_q  <= 1'b0;
      eval2_valid_q  <= 1'b0;
      eval3_valid_q  <= 1'b0;
      eval4_valid_q  <= 1'b0;
      result_valid_q <= 1'b0;
    end else begin
      eval1_valid_q  <= valid_i;
      eval2_valid_q  <= eval1_valid_q;
      eval3_valid_q  <= eval2_valid_q;
      eval4_valid_q  <= eval3_valid_q;
      result_valid_q <= eval4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    // cycles ahead of now, ns within the cycle, target cycle
    eval1_q <= tag_i;
    eval1_time_q <= time_i;
    eval1_ahead_q <= cycle_i - time_i.cycle_num;
    eval1_within_q <= $signed({1'b0, offset_i}) - $signed({1'b0, time_i.cycle_ns});
    eval1_target_q <= cycle_i - hg_cycle_num_t'(next_cycle_i);
    eval1_limit_cycles_q <= cycle_i - limit_cycle_i;
    eval1_limit_ns_q <= {1'b0, offset_i} < limit_ns_i;

    // whole cycles in ns, for one cycle behind to two ahead
    eval2_q <= eval1_q;
    eval2_time_q <= eval1_time_q;
    eval2_target_q <= eval1_target_q;
    eval2_cycles_q <= cycles2;
    eval2_within_q <= eval1_within_q;
    eval2_far_q <= far1;
    eval2_early_q <= eval1_limit_cycles_q[31] || (eval1_limit_cycles_q == '0 && eval1_limit_ns_q);

    eval3_q <= eval2_q;
    eval3_time_q <= eval2_time_q;
    eval3_target_q <= eval2_target_q;
    eval3_rel_q <= rel3;
    eval3_horizon_q <= HORIZON_TOP - rel_t'(eval2_time_q.continuous_ns[HORIZON_W-1:0]);
    eval3_far_q <= eval2_far_q;
    eval3_early_q <= eval2_early_q;

    // due check and the low halves of both launch times
    eval4_q <= eval3_q;
    eval4_target_q <= eval3_target_q;
    eval4_due_q <= eval3_rel_q <= LEAD && !eval3_far_q;
    eval4_early_q <= eval3_early_q;
    eval4_guard_q <= guard_rel[31:0];
    eval4_cont_q <= eval3_time_q.continuous_ns[31:0];
    {eval4_sync_carry_q, eval4_sync_low_q} <= {1'b0, eval3_time_q.now.ns[31:0]}
                                              + {1'b0, eval3_rel_q[31:0]};
    {eval4_cont_carry_q, eval4_cont_low_q} <= {1'b0, eval3_time_q.continuous_ns[31:0]}
                                              + {1'b0, eval3_rel_q[31:0]};
    eval4_sync_high_q <= eval3_time_q.now.ns[63:32];
    eval4_cont_high_q <= eval3_time_q.continuous_ns[63:32];
    eval4_rel_high_q <= 32'($signed(eval3_rel_q[REL_W-1:32]));

    result_q <= eval4_q;
    result_target_q <= eval4_target_q;
    result_due_q <= eval4_due_q;
    result_early_q <= eval4_early_q;
    result_time_q <= eval4_cont_q + eval4_guard_q;
    result_sync_q <= {
      eval4_sync_high_q + eval4_rel_high_q + 32'(eval4_sync_carry_q), eval4_sync_low_q
    };
    result_cont_q <= {
      eval4_cont_high_q + eval4_rel_high_q + 32'(eval4_cont_carry_q), eval4_cont_low_q
    };
  end

  assign valid_o  = result_valid_q;
  assign tag_o    = result_q;
  assign target_o = result_target_q;
  assign due_o    = result_due_q;
  assign early_o  = result_early_q;
  assign time_o   = result_time_q;
  assign sync_o   = result_sync_q;
  assign cont_o   = result_cont_q;

  `HG_INVARIANT(a_due_not_clamped, clk_i, rst_ni,
                !(eval3_valid_q && eval3_rel_q <= LEAD) || guard_rel == eval3_rel_q)
  // with the shortest cycle allowed a far entry is more than the lead ahead
  `HG_INVARIANT(
      a_far_ahead, clk_i, rst_ni,
      !(eval3_valid_q && eval3_far_q && eval3_time_q.cycle_len_ns >= MIN_CYCLE) || eval3_rel_q > LEAD)

endmodule
