module hg_dispatch
  import hg_pkg::*;
#(
    // the port number and the TT table are used once TT dispatch is added
    /* verilator lint_off UNUSEDPARAM */
    parameter hg_port_t    PORT             = '0,
    parameter bit          HAS_TT           = 1'b1,
    parameter int unsigned DISPATCH_ENTRIES = HG_DISPATCH_ENTRIES
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // only synchronized and continuous time are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input hg_timebus_t             timebus_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [1:0][15:0] drr_quantum_i,

    input  hg_qhead_t [HG_QUEUES-1:0] qhead_i,
    output logic                      deq_valid_o,
    output hg_queue_t                 deq_queue_o,

    output logic      fetch_valid_o,
    input  logic      fetch_ready_i,
    output hg_fetch_t fetch_o,

    output logic         slot_req_valid_o,
    output hg_slot_req_t slot_req_o,
    // TT slots are not read until the dispatch tables exist
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         slot_rsp_valid_i,
    input  hg_slot_rsp_t slot_rsp_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  `include "hg_assert.svh"

  localparam int unsigned DEFICIT_W = 17;
  localparam logic [DEFICIT_W-1:0] DEFAULT_QUANTUM = 17'd1518;
  localparam logic [DEFICIT_W-1:0] DEFICIT_LIMIT = 17'd74751;

  // The projection reads time up to six cycles old and the integer ns
  // advance by at most two per cycle, so the lead carries 12 ns extra.
  localparam logic [31:0] STALE_NS = 32'd12;
  localparam logic [31:0] FETCH_NS = HG_FETCH_LATENCY_NS;
  localparam logic [31:0] LEAD_NS = FETCH_NS + STALE_NS;

  // wire time of the TX FIFO (64 words) and transmitter, with the preamble,
  // FCS and largest gap of every frame that fits in it
  localparam logic [31:0] BACKLOG_NS = 32'd800;

  // the 4 x (length + 12 + 15) + 4 of hg_wire_ns for length plus the gap
  localparam logic [15:0] QUARTER_BIAS = 16'((HG_PREAMBLE_BYTES + HG_FCS_BYTES + HG_MAX_GAP_BYTES) * 4 + 4);

  localparam int unsigned HISTORY = HG_EGRESS_FRAMES - 1;

  // link RAM read and SECDED decode in the queue manager
  localparam int unsigned HEAD_FETCH_CYCLES = 2;

  // commit spacing: non-sync frames need start3, sync frames start6 and launch6
  localparam int unsigned SETTLE = 8;
  localparam int unsigned SETTLE_PLAIN = 3;

  localparam hg_queue_t STRICT_ORDER[6] = '{
      hg_queue_t'(HG_TC_RC0),
      hg_queue_t'(HG_TC_RC1),
      hg_queue_t'(HG_TC_BE5),
      hg_queue_t'(HG_TC_BE4),
      hg_queue_t'(HG_TC_BE3),
      hg_queue_t'(HG_TC_BE2)
  };

  // strict priority
  logic      strict_valid;
  hg_queue_t strict_queue;

  always_comb begin
    strict_valid = 1'b0;
    strict_queue = '0;
    for (int i = 5; i >= 0; i--) begin
      if (qhead_i[STRICT_ORDER[i]].valid) begin
        strict_valid = 1'b1;
        strict_queue = STRICT_ORDER[i];
      end
    end
  end

  // deficit round robin on BE1 and BE0
  logic                           turn_q;
  logic                           turn_d;
  logic                           fresh_q;
  logic                           fresh_d;
  logic      [1:0][DEFICIT_W-1:0] deficit_q;
  logic      [1:0][DEFICIT_W-1:0] deficit_d;
  logic      [1:0][DEFICIT_W-1:0] quantum;
  // only the valid bit and length of the DRR head are read
  /* verilator lint_off UNUSEDSIGNAL */
  hg_qhead_t                      turn_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           drr_ready;
  logic      [1:0][          1:0] refill_q;
  logic      [1:0]                refilling;

  for (genvar q = 0; q < 2; q++) begin : g_quantum
    assign quantum[q] = drr_quantum_i[q] == '0 ? DEFAULT_QUANTUM : DEFICIT_W'(drr_quantum_i[q]);
  end

  assign turn_head = qhead_i[hg_queue_t'(turn_q)];
  assign drr_ready = !strict_valid && turn_head.valid && !fresh_q
                  && deficit_q[turn_q] >= DEFICIT_W'(turn_head.length);

  // selection and commit
  logic             settle_ok;
  logic      [ 3:0] settle_q;
  logic             pick_valid;
  hg_queue_t        pick_queue;
  // pick.valid is already in pick_valid
  /* verilator lint_off UNUSEDSIGNAL */
  hg_qhead_t        pick;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             commit;
  logic      [31:0] start3_q;
  logic      [31:0] start6_q;
  hg_ns_t           launch6_q;

  assign pick_valid           = strict_valid || drr_ready;
  assign pick_queue           = strict_valid ? strict_queue : hg_queue_t'(turn_q);
  assign pick                 = qhead_i[pick_queue];
  assign settle_ok            = pick.is_sync ? settle_q == '0 : settle_q <= 4'(SETTLE_PLAIN);

  // The offer may change while fetch_ready_i is low, as a higher class
  // arrives. The egress port samples it only in the accepting cycle.
  assign fetch_valid_o        = pick_valid && settle_ok;
  assign commit               = fetch_valid_o && fetch_ready_i;
  assign fetch_o.handle       = pick.handle;
  assign fetch_o.length       = pick.length;
  assign fetch_o.tclass       = hg_class_e'({1'b0, pick_queue});
  assign fetch_o.discard      = 1'b0;
  assign fetch_o.launch_valid = pick.is_sync;
  assign fetch_o.launch_ns    = launch6_q;

  assign deq_valid_o          = commit;
  assign deq_queue_o          = pick_queue;

  assign slot_req_valid_o     = 1'b0;
  assign slot_req_o           = '0;

  // After a pop the queue manager hides the head for HEAD_FETCH_CYCLES while
  // it reads and decodes the next link word. The turn and the deficit are
  // held through that window, because only a head that is still invalid
  // afterwards means an empty queue.
  for (genvar q = 0; q < 2; q++) begin : g_refill
    assign refilling[q] = refill_q[q] != '0;
  end

  always_comb begin
    turn_d    = turn_q;
    fresh_d   = fresh_q;
    deficit_d = deficit_q;

    if (!strict_valid && !refilling[turn_q]) begin
      if (!turn_head.valid) begin
        turn_d  = !turn_q;
        fresh_d = 1'b1;
      end else if (fresh_q) begin
        deficit_d[turn_q] = deficit_q[turn_q] + quantum[turn_q];
        fresh_d           = 1'b0;
      end else if (commit) begin
        deficit_d[turn_q] = deficit_q[turn_q] - DEFICIT_W'(turn_head.length);
      end else if (!drr_ready) begin
        turn_d  = !turn_q;
        fresh_d = 1'b1;
      end
    end

    // a queue that empties loses its deficit
    for (int q = 0; q < 2; q++) begin
      if (!qhead_i[q].valid && !refilling[q]) deficit_d[q] = '0;
    end
  end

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
  hg_ns_t                      sync1_q;
  logic    [       31:0]       lead1_q;
  logic                        launch_ahead1_q;
  logic    [       31:0]       launch_lead_q;

  logic                        ahead2;
  logic    [       31:0]       start2_q;
  logic    [       31:0]       cap2_q;
  logic    [       31:0]       now2_q;
  hg_ns_t                      sync2_q;

  logic                        capped3;
  logic    [       31:0]       now3_q;
  hg_ns_t                      sync3_q;

  logic    [       31:0]       offset4_q;
  logic    [       31:0]       start4_q;
  hg_ns_t                      sync4_q;

  logic    [       31:0]       launch5_low_q;
  logic                        launch5_carry_q;
  logic    [       31:0]       launch5_high_q;
  logic    [       31:0]       start5_q;

  logic    [       31:0]       window_q;

  // frame being committed: wire time plus gap, two stages for the multiply
  logic                        commit1_q;
  hg_len_t                     commit1_length_q;
  logic    [       31:0]       commit1_start_q;
  logic                        commit2_q;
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

  assign commit2_product = 34'(commit2_quarter_q) * 34'd52429;
  assign ahead2          = !idle_q && $signed(next_free_q - lead1_q) > 0;
  assign capped3         = $signed(start2_q - cap2_q) > 0;

  always_comb begin
    idle_d = idle_q;
    if (!ahead2) idle_d = 1'b1;
    if (commit3_q) idle_d = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q            <= 1'b1;
      fresh_q           <= 1'b1;
      deficit_q         <= '0;
      refill_q          <= '0;
      settle_q          <= 4'(SETTLE);
      next_free_q       <= '0;
      idle_q            <= 1'b1;
      launch_wait_q     <= 1'b0;
      launch_at_q       <= '0;
      now1_q            <= '0;
      sync1_q           <= '0;
      lead1_q           <= '0;
      launch_ahead1_q   <= 1'b0;
      launch_lead_q     <= '0;
      start2_q          <= '0;
      cap2_q            <= '0;
      now2_q            <= '0;
      sync2_q           <= '0;
      start3_q          <= '0;
      now3_q            <= '0;
      sync3_q           <= '0;
      offset4_q         <= '0;
      start4_q          <= '0;
      sync4_q           <= '0;
      launch5_low_q     <= '0;
      launch5_carry_q   <= 1'b0;
      launch5_high_q    <= '0;
      start5_q          <= '0;
      start6_q          <= '0;
      launch6_q         <= '0;
      window_q          <= '0;
      commit1_q         <= 1'b0;
      commit1_length_q  <= '0;
      commit1_start_q   <= '0;
      commit2_q         <= 1'b0;
      commit2_quarter_q <= '0;
      commit2_start_q   <= '0;
      commit3_q         <= 1'b0;
      commit3_wire_q    <= '0;
      commit3_start_q   <= '0;
      history_q         <= '0;
    end else begin
      turn_q    <= turn_d;
      fresh_q   <= fresh_d;
      deficit_q <= deficit_d;

      for (int q = 0; q < 2; q++) begin
        if (deq_valid_o && deq_queue_o == hg_queue_t'(q)) begin
          refill_q[q] <= 2'(HEAD_FETCH_CYCLES);
        end else if (refill_q[q] != '0) begin
          refill_q[q] <= refill_q[q] - 1'b1;
        end
      end

      if (commit) begin
        settle_q <= 4'(SETTLE);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end

      // time samples
      now1_q <= timebus_i.continuous_ns[31:0];
      sync1_q <= timebus_i.now.ns;
      lead1_q <= timebus_i.continuous_ns[31:0] + LEAD_NS;
      launch_ahead1_q <= launch_wait_q && $signed(launch_at_q - timebus_i.continuous_ns[31:0]) > 0;

      // later of next free and now plus lead, and the cap
      start2_q <= ahead2 ? next_free_q : lead1_q;
      cap2_q <= (launch_ahead1_q ? launch_lead_q : lead1_q) + window_q;
      now2_q <= now1_q;
      sync2_q <= sync1_q;
      idle_q <= idle_d;

      start3_q <= capped3 ? cap2_q : start2_q;
      now3_q <= now2_q;
      sync3_q <= sync2_q;

      // launch time in synchronized ns, the 64-bit add in two halves
      offset4_q <= start3_q - now3_q;
      start4_q <= start3_q;
      sync4_q <= sync3_q;

      {launch5_carry_q, launch5_low_q} <= {1'b0, sync4_q[31:0]} + {1'b0, offset4_q};
      launch5_high_q <= sync4_q[63:32];
      start5_q <= start4_q;

      launch6_q <= {launch5_high_q + 32'(launch5_carry_q), launch5_low_q};
      start6_q <= start5_q;

      // committed frame
      commit1_q <= commit;
      if (commit) begin
        commit1_length_q <= pick.length;
        commit1_start_q  <= pick.is_sync ? start6_q : start3_q;
      end

      commit2_q         <= commit1_q;
      commit2_quarter_q <= {commit1_length_q, 2'b00} + QUARTER_BIAS;
      commit2_start_q   <= commit1_start_q;

      commit3_q         <= commit2_q;
      commit3_wire_q    <= commit2_product[33:18];
      commit3_start_q   <= commit2_start_q;
      if (commit2_q) begin
        history_q[0] <= commit2_product[33:18];
        for (int unsigned i = 1; i < HISTORY; i++) history_q[i] <= history_q[i-1];
      end

      if (commit3_q) next_free_q <= commit3_start_q + 32'(commit3_wire_q);

      window_q <= 32'(history_q[0]) + 32'(history_q[1]) + 32'(history_q[2]) + BACKLOG_NS;

      if (commit && pick.is_sync) begin
        launch_wait_q <= 1'b1;
        launch_at_q   <= start6_q;
        launch_lead_q <= start6_q + LEAD_NS;
      end else if (launch_wait_q && $signed(now1_q - launch_at_q) > 0) begin
        launch_wait_q <= 1'b0;
      end
    end
  end

  // queue handshake
  `HG_INVARIANT(a_deq_head_valid, clk_i, rst_ni, !deq_valid_o || qhead_i[deq_queue_o].valid)
  `HG_INVARIANT(a_deq_is_commit, clk_i, rst_ni, deq_valid_o == (fetch_valid_o && fetch_ready_i))
  `HG_INVARIANT(a_launch_sync_only, clk_i, rst_ni,
                !fetch_valid_o || fetch_o.launch_valid == pick.is_sync)
  `HG_ASSERT(a_no_pop_before_update, clk_i, rst_ni, deq_valid_o |=> !deq_valid_o)
  `HG_ASSERT(a_pop_shown, clk_i, rst_ni, deq_valid_o |=> !qhead_i[$past(deq_queue_o)
                                         ].valid || qhead_i[$past(deq_queue_o)].handle != $past
                                         (pick.handle))

  // projection settled before the next commit, and never earlier than the lead
  `HG_INVARIANT(a_settled, clk_i, rst_ni, !commit || !(commit1_q || commit2_q || commit3_q))
  `HG_INVARIANT(a_start_after_lead, clk_i, rst_ni, !commit || $signed
                ((pick.is_sync ? start6_q : start3_q) - timebus_i.continuous_ns[31:0] - FETCH_NS)
                >= 32'sd0)

  // deficits
  `HG_INVARIANT(a_deficit_bound, clk_i, rst_ni,
                deficit_q[0] <= DEFICIT_LIMIT && deficit_q[1] <= DEFICIT_LIMIT)
  `HG_INVARIANT(a_drr_turn_sync, clk_i, rst_ni,
                !(commit && !strict_valid) || pick_queue == hg_queue_t'(turn_q))

endmodule
