module hg_wire_projection
  import hg_pkg::*;
(
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // only continuous time and the step pulse are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input hg_timebus_t timebus_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic    commit_i,
    input logic    commit_launch_i,
    input hg_len_t commit_length_i,

    input logic           resolve_i,
    input logic           resolve_empty_i,
    input logic    [31:0] resolve_time_i,
    input hg_len_t        resolve_length_i,

    input logic        guard_open_i,
    input logic        guard_known_i,
    input logic [31:0] guard_time_i,

    output logic               commit_ready_o,
    output logic               resolve_ready_o,
    output logic signed [15:0] limit_o,
    output logic               floor_o,
    output hg_ns_t             launch_cont_ns_o
);

  `include "hg_assert.svh"

  // A frame is committed with a start, launch time and guard limit that
  // come from one time sample seven cycles old, while the integer ns advance
  // by at most two per cycle. The lead therefore carries 24 ns extra.
  localparam logic [31:0] STALE_NS = 32'd24;
  localparam logic [31:0] FETCH_NS = HG_FETCH_LATENCY_NS;
  localparam logic [31:0] LEAD_NS = FETCH_NS + STALE_NS;

  // wire time of the TX FIFO (64 words) and transmitter, with the preamble,
  // FCS and largest gap of every frame that fits in it
  localparam logic [31:0] BACKLOG_NS = 32'd800;

  // a launch may leave this early, so a frame held for an empty entry waits
  // this much past the entry time
  localparam logic [31:0] LAUNCH_ERROR_NS = HG_LAUNCH_ERROR_NS;

  // the 4 x (length + 12 + 15) + 4 of hg_wire_ns for length plus the gap
  localparam logic [15:0] QUARTER_BIAS = 16'((HG_PREAMBLE_BYTES + HG_FCS_BYTES + HG_MAX_GAP_BYTES) * 4 + 4);

  localparam int unsigned HISTORY = HG_EGRESS_FRAMES - 1;

  // commit spacing: a commit reaches next_free_q after four cycles, start3
  // after two more and the aligned start, launch and limit after four more
  localparam int unsigned SETTLE = 9;
  localparam int unsigned SETTLE_PIPELINE = 6;

  // Wire projection on the low 32 bits of continuous time, which never
  // steps. next_free_q is the projected end of the last committed frame plus
  // the largest gap. A frame starts at the later of next_free_q and now plus
  // the fetch latency, and is capped as described below.
  //
  // Every gap is counted at 15 bytes against a 12-byte average, so during a
  // long burst the projection gains 3 bytes per frame on the wire. The cap
  // stops that: when a frame is accepted the egress port holds at most
  // HG_EGRESS_FRAMES - 1 older frames, and everything older sits in the TX
  // FIFO or the transmitter. Once the last launch-tagged frame has started,
  // nothing holds the wire, so it is free by then (or now, if later) plus the
  // lead, the wire time of the last HG_EGRESS_FRAMES - 1 commits and the
  // backlog.
  logic    [       31:0]       next_free_q;
  logic                        idle_q;
  logic                        idle_d;
  logic                        launch_wait_q;
  logic    [       31:0]       launch_at_q;

  logic    [       31:0]       now1_q;
  hg_ns_t                      cont1_q;
  logic    [       31:0]       lead1_q;
  logic                        launch_ahead1_q;
  logic    [       31:0]       launch_lead_q;

  logic                        ahead2;
  logic    [       31:0]       start2_q;
  logic    [       31:0]       cap2_q;
  logic    [       31:0]       now2_q;
  hg_ns_t                      cont2_q;

  logic                        capped3;
  logic    [       31:0]       start3_q;
  logic    [       31:0]       now3_q;
  hg_ns_t                      cont3_q;

  logic    [       31:0]       offset4_q;
  logic    [       31:0]       start4_q;
  hg_ns_t                      cont4_q;

  logic    [       31:0]       cont5_low_q;
  logic                        cont5_carry_q;
  logic    [       31:0]       cont5_high_q;
  logic    [       31:0]       start5_q;

  logic    [       31:0]       start6_q;
  hg_ns_t                      cont6_q;

  logic    [       31:0]       start7_q;
  hg_ns_t                      cont7_q;

  logic    [       31:0]       window_q;

  // frame being committed: wire time plus gap, two stages for the multiply
  logic                        commit;
  logic    [       31:0]       commit_start;
  logic                        commit1_q;
  hg_len_t                     commit1_length_q;
  logic    [       31:0]       commit1_start_q;
  logic                        commit2_q;
  logic                        commit2_wire_q;
  logic    [       15:0]       commit2_quarter_q;
  logic    [       31:0]       commit2_start_q;
  logic                        commit3_q;
  logic    [       15:0]       commit3_wire_q;
  logic    [       31:0]       commit3_start_q;
  // the low 18 bits are the fraction of the reciprocal multiply
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [       33:0]       commit2_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [HISTORY-1:0][15:0] history_q;
  logic    [        3:0]       settle_q;

  // A resolved entry enters the projection like a committed frame at its
  // entry time, with no wire time when it sent nothing. The next projected
  // start is then no earlier than the entry time plus the launch error, but an
  // untagged frame could still leave before it, so the first lower-class
  // frame after an empty entry carries its start as a launch time.
  logic                        floor_q;
  logic    [       31:0]       floor_time;
  logic    [       31:0]       launch_base;
  logic    [       31:0]       floor_time_q;
  logic                        commit1_wire_q;
  logic                        commit1_entry_q;
  logic                        commit1_behind;

  assign commit = commit_i || resolve_i;
  assign launch_base = resolve_i ? resolve_time_i : start7_q;
  assign floor_time = resolve_time_i + LAUNCH_ERROR_NS;
  assign commit_start = (resolve_i && resolve_empty_i) ? floor_time : launch_base;

  // A frame committed before the schedule started is not guarded and can
  // still be on the wire at an entry time, so an entry starts no earlier
  // than the projected end before it.
  assign commit1_behind = commit1_entry_q && !idle_q && $signed(next_free_q - commit1_start_q) > 0;

  assign commit2_product = 34'(commit2_quarter_q) * 34'd52429;
  assign ahead2 = !idle_q && $signed(next_free_q - lead1_q) > 0;
  assign capped3 = $signed(start2_q - cap2_q) > 0;

  always_comb begin
    idle_d = idle_q;
    if (!ahead2) idle_d = 1'b1;
    if (commit3_q) idle_d = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q          <= 4'(SETTLE);
      next_free_q       <= '0;
      idle_q            <= 1'b1;
      launch_wait_q     <= 1'b0;
      launch_at_q       <= '0;
      now1_q            <= '0;
      cont1_q           <= '0;
      lead1_q           <= LEAD_NS;
      launch_ahead1_q   <= 1'b0;
      launch_lead_q     <= LEAD_NS;
      start2_q          <= LEAD_NS;
      cap2_q            <= LEAD_NS;
      now2_q            <= '0;
      cont2_q           <= '0;
      start3_q          <= LEAD_NS;
      now3_q            <= '0;
      cont3_q           <= '0;
      offset4_q         <= '0;
      start4_q          <= '0;
      cont4_q           <= '0;
      cont5_low_q       <= '0;
      cont5_carry_q     <= 1'b0;
      cont5_high_q      <= '0;
      start5_q          <= '0;
      start6_q          <= '0;
      cont6_q           <= '0;
      start7_q          <= '0;
      cont7_q           <= '0;
      window_q          <= '0;
      commit1_q         <= 1'b0;
      commit1_length_q  <= '0;
      commit1_start_q   <= '0;
      commit2_q         <= 1'b0;
      commit2_wire_q    <= 1'b0;
      commit1_wire_q    <= 1'b0;
      commit1_entry_q   <= 1'b0;
      floor_q           <= 1'b0;
      floor_time_q      <= '0;
      commit2_quarter_q <= '0;
      commit2_start_q   <= '0;
      commit3_q         <= 1'b0;
      commit3_wire_q    <= '0;
      commit3_start_q   <= '0;
      history_q         <= '0;
    end else begin
      if (commit) begin
        settle_q <= 4'(SETTLE);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end

      // time samples
      now1_q <= timebus_i.continuous_ns[31:0];
      cont1_q <= timebus_i.continuous_ns;
      lead1_q <= timebus_i.continuous_ns[31:0] + LEAD_NS;
      launch_ahead1_q <= launch_wait_q && $signed(launch_at_q - timebus_i.continuous_ns[31:0]) > 0;

      // later of next free and now plus lead, and the cap
      start2_q <= ahead2 ? next_free_q : lead1_q;
      cap2_q <= (launch_ahead1_q ? launch_lead_q : lead1_q) + window_q;
      now2_q <= now1_q;
      cont2_q <= cont1_q;
      idle_q <= idle_d;

      start3_q <= capped3 ? cap2_q : start2_q;
      now3_q <= now2_q;
      cont3_q <= cont2_q;

      // launch time in continuous ns, the 64-bit add in two halves
      offset4_q <= start3_q - now3_q;
      start4_q <= start3_q;
      cont4_q <= cont3_q;

      {cont5_carry_q, cont5_low_q} <= {1'b0, cont4_q[31:0]} + {1'b0, offset4_q};
      cont5_high_q <= cont4_q[63:32];
      start5_q <= start4_q;

      cont6_q <= {cont5_high_q + 32'(cont5_carry_q), cont5_low_q};
      start6_q <= start5_q;

      // aligned with the guard limit of the same start
      cont7_q <= cont6_q;
      start7_q <= start6_q;

      // committed frame
      commit1_q <= commit;
      if (commit) begin
        commit1_wire_q   <= !(resolve_i && resolve_empty_i);
        commit1_entry_q  <= resolve_i;
        commit1_length_q <= resolve_i ? resolve_length_i : commit_length_i;
        commit1_start_q  <= commit_start;
      end

      commit2_q         <= commit1_q;
      commit2_wire_q    <= commit1_wire_q;
      commit2_quarter_q <= {commit1_length_q, 2'b00} + QUARTER_BIAS;
      commit2_start_q   <= commit1_behind ? next_free_q : commit1_start_q;

      commit3_q         <= commit2_q;
      commit3_wire_q    <= commit2_wire_q ? commit2_product[33:18] : '0;
      commit3_start_q   <= commit2_start_q;
      if (commit2_q && commit2_wire_q) begin
        history_q[0] <= commit2_product[33:18];
        for (int unsigned i = 1; i < HISTORY; i++) history_q[i] <= history_q[i-1];
      end

      if (commit3_q) next_free_q <= commit3_start_q + 32'(commit3_wire_q);

      window_q <= 32'(history_q[0]) + 32'(history_q[1]) + 32'(history_q[2]) + BACKLOG_NS;

      if (resolve_i && resolve_empty_i) begin
        floor_q      <= 1'b1;
        floor_time_q <= floor_time;
      end else if (commit_i || (floor_q && $signed(now1_q - floor_time_q) > 0)) begin
        floor_q <= 1'b0;
      end

      if ((commit_i && commit_launch_i) || (resolve_i && !resolve_empty_i)) begin
        launch_wait_q <= 1'b1;
        launch_at_q   <= launch_base;
        launch_lead_q <= launch_base + LEAD_NS;
      end else if (launch_wait_q && $signed(now1_q - launch_at_q) > 0) begin
        launch_wait_q <= 1'b0;
      end
    end
  end

  // guard limit of start3, out with start7
  logic        guard_ready;
  logic [31:0] guard_start;

  hg_guard_limit u_limit (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start3_q),
      .guard_open_i   (guard_open_i),
      .guard_known_i  (guard_known_i),
      .guard_time_i   (guard_time_i),
      .ready_o        (guard_ready),
      .start_o        (guard_start),
      .limit_o        (limit_o),
      .commit_i       (commit_i),
      .commit_length_i(commit_length_i)
  );

  // the walker raises its hold a cycle after a step, so a commit in the
  // step's own cycle waits too
  assign commit_ready_o = settle_q == '0 && guard_ready && !timebus_i.stepped;
  assign resolve_ready_o = settle_q <= 4'(SETTLE_PIPELINE);
  assign floor_o = floor_q;
  assign launch_cont_ns_o = cont7_q;

  // pipeline bookkeeping
  `HG_INVARIANT(a_launch_lead, clk_i, rst_ni, launch_lead_q == launch_at_q + LEAD_NS)
  `HG_INVARIANT(a_start_ahead, clk_i, rst_ni, $signed(start3_q - now3_q - LEAD_NS) >= 0)
  `HG_INVARIANT(
      a_settle_follows, clk_i, rst_ni,
      (!commit1_q || settle_q == 4'(SETTLE)) && (!commit2_q || settle_q == 4'(SETTLE - 1)) && (!commit3_q || settle_q == 4'(SETTLE - 2)))

  // projection settled before the next commit, and never earlier than the lead
  `HG_INVARIANT(a_settled, clk_i, rst_ni, !commit || !(commit1_q || commit2_q || commit3_q))
  `HG_INVARIANT(a_one_commit, clk_i, rst_ni, !(commit_i && resolve_i))
  `HG_INVARIANT(a_start_after_lead, clk_i, rst_ni, !commit_i || $signed
                (start7_q - timebus_i.continuous_ns[31:0] - FETCH_NS) >= 32'sd0)
  `HG_INVARIANT(a_launch_aligned, clk_i, rst_ni, !commit_i || launch_cont_ns_o[31:0] == start7_q)
  `HG_INVARIANT(a_start_aligned, clk_i, rst_ni, guard_start == start7_q)

endmodule
