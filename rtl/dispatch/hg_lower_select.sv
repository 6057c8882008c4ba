module hg_lower_select
  import hg_pkg::*;
(
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic [1:0][15:0] drr_quantum_i,

    input  hg_qhead_t [HG_QUEUES-1:0] qhead_i,
    output logic                      deq_valid_o,
    output hg_queue_t                 deq_queue_o,

    input logic         gap_enable_i,
    input hg_cycle_ns_t largest_gap_i,

    input logic               commit_ready_i,
    input logic signed [15:0] limit_i,
    input logic               floor_i,
    input hg_ns_t             launch_ns_i,
    input hg_ns_t             launch_cont_ns_i,

    output logic      offer_valid_o,
    input  logic      offer_ready_i,
    output hg_fetch_t offer_o,

    output logic    commit_o,
    output logic    commit_launch_o,
    output hg_len_t commit_length_o
);

  `include "hg_assert.svh"

  localparam int unsigned DEFICIT_W = 17;
  localparam logic [DEFICIT_W-1:0] DEFAULT_QUANTUM = 17'd1518;
  localparam logic [DEFICIT_W-1:0] DEFICIT_LIMIT = 17'd74751;

  // link RAM read and SECDED decode in the queue manager, and the head register
  localparam int unsigned HEAD_FETCH_CYCLES = 3;

  // gap and launch error after a frame, and its preamble, SFD and FCS
  localparam logic signed [31:0] GUARD_NS = 32'sd20;
  localparam logic signed [31:0] OVERHEAD_BYTES = 32'(HG_PREAMBLE_BYTES + HG_FCS_BYTES);
  localparam logic signed [31:0] LIMIT_ALL = 32'sd32767;

  localparam hg_queue_t STRICT_ORDER[6] = '{
      hg_queue_t'(HG_TC_RC0),
      hg_queue_t'(HG_TC_RC1),
      hg_queue_t'(HG_TC_BE5),
      hg_queue_t'(HG_TC_BE4),
      hg_queue_t'(HG_TC_BE3),
      hg_queue_t'(HG_TC_BE2)
  };

  // largest stored length that fits the largest usable gap, floor(1.25 m) - 12
  logic signed [31:0] gap_free_q;
  logic signed [31:0] gap_bytes_q;
  logic signed [15:0] gap_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_free_q  <= '0;
      gap_bytes_q <= '0;
      gap_limit_q <= 16'(LIMIT_ALL);
    end else begin
      gap_free_q  <= $signed({2'b00, largest_gap_i}) - GUARD_NS;
      gap_bytes_q <= gap_free_q < 0 ? '0 : gap_free_q + (gap_free_q >>> 2);
      if (gap_bytes_q >= LIMIT_ALL + OVERHEAD_BYTES) begin
        gap_limit_q <= 16'(LIMIT_ALL);
      end else begin
        gap_limit_q <= 16'(gap_bytes_q - OVERHEAD_BYTES);
      end
    end
  end

  // The heads are taken through a register, so no path runs from the queue
  // manager's head flops through the selection and back to its pop inputs.
  // The pop leaves from flops a cycle after the commit or gap drop that takes
  // the head, so the queue manager still shows that head for one cycle. The
  // register hides it both after the take and after the pop, and a head that
  // was not popped does not change, so the register never offers a frame
  // that has left its queue.
  hg_qhead_t [HG_QUEUES-1:0] head_q;
  logic                      take;
  hg_queue_t                 take_queue;
  logic                      pop_q;
  hg_queue_t                 pop_queue_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
    end else begin
      head_q <= qhead_i;
      if (take) head_q[take_queue].valid <= 1'b0;
      if (pop_q) head_q[pop_queue_q].valid <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_q       <= 1'b0;
      pop_queue_q <= '0;
    end else begin
      pop_q       <= take;
      pop_queue_q <= take_queue;
    end
  end

  assign deq_valid_o = pop_q;
  assign deq_queue_o = pop_queue_q;

  // A taken head stays hidden in the cycle of its pop and for
  // HEAD_FETCH_CYCLES after it, while the queue manager reads and decodes the
  // next link word and the head register takes it. Only a head that is still
  // invalid afterwards means an empty queue, so a queue in that window is
  // treated as holding a frame.
  logic [HG_QUEUES-1:0][1:0] refill_q;
  logic [HG_QUEUES-1:0]      fetching;

  for (genvar q = 0; q < HG_QUEUES; q++) begin : g_fetching
    assign fetching[q] = refill_q[q] != '0 || (pop_q && pop_queue_q == hg_queue_t'(q));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refill_q <= '0;
    end else begin
      for (int q = 0; q < HG_QUEUES; q++) begin
        if (deq_valid_o && deq_queue_o == hg_queue_t'(q)) begin
          refill_q[q] <= 2'(HEAD_FETCH_CYCLES);
        end else if (refill_q[q] != '0) begin
          refill_q[q] <= refill_q[q] - 1'b1;
        end
      end
    end
  end

  // heads that fit no usable gap
  logic      [HG_QUEUES-1:0] over;
  logic                      drop_valid;
  hg_queue_t                 drop_queue;

  always_comb begin
    drop_valid = 1'b0;
    drop_queue = '0;
    for (int q = 0; q < HG_QUEUES; q++) begin
      over[q] = gap_enable_i && head_q[q].valid &&
          $signed({2'b00, head_q[q].length}) > gap_limit_q;
    end
    for (int q = HG_QUEUES - 1; q >= 0; q--) begin
      if (over[q]) begin
        drop_valid = 1'b1;
        drop_queue = hg_queue_t'(q);
      end
    end
  end

  // Strict priority. A queue whose next head is still being fetched holds
  // back every class below it, or a lower frame would pass a queued one.
  logic      strict_busy;
  logic      strict_valid;
  hg_queue_t strict_queue;

  always_comb begin
    strict_busy  = 1'b0;
    strict_valid = 1'b0;
    strict_queue = '0;
    for (int i = 5; i >= 0; i--) begin
      if (head_q[STRICT_ORDER[i]].valid || fetching[STRICT_ORDER[i]]) begin
        strict_busy  = 1'b1;
        strict_valid = head_q[STRICT_ORDER[i]].valid;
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
  logic      [1:0]                refilling;

  for (genvar q = 0; q < 2; q++) begin : g_quantum
    assign quantum[q] = drr_quantum_i[q] == '0 ? DEFAULT_QUANTUM : DEFICIT_W'(drr_quantum_i[q]);
  end

  assign turn_head = head_q[hg_queue_t'(turn_q)];
  assign drr_ready = !strict_busy && turn_head.valid && !fresh_q
                  && deficit_q[turn_q] >= DEFICIT_W'(turn_head.length);

  // selection, guard and commit
  logic      pick_valid;
  hg_queue_t pick_queue;
  // pick.valid is already in pick_valid
  /* verilator lint_off UNUSEDSIGNAL */
  hg_qhead_t pick;
  hg_qhead_t drop;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      pick_fits;
  logic      pick_offer;
  logic      commit;
  logic      drop_taken;

  assign pick_valid = strict_valid || drr_ready;
  assign pick_queue = strict_busy ? strict_queue : hg_queue_t'(turn_q);
  assign pick = head_q[pick_queue];
  assign drop = head_q[drop_queue];
  assign pick_fits = commit_ready_i && $signed({2'b00, pick.length}) <= limit_i;
  assign pick_offer = pick_valid && pick_fits && !drop_valid;

  // The offer may change while offer_ready_i is low, as a higher class
  // arrives or the guard closes. The egress port samples it only in the
  // accepting cycle.
  assign offer_valid_o = drop_valid || pick_offer;
  assign commit = pick_offer && offer_ready_i;
  assign drop_taken = drop_valid && offer_ready_i;

  always_comb begin
    offer_o = '{
        handle: pick.handle,
        length: pick.length,
        tclass: hg_class_e'({1'b0, pick_queue}),
        discard: 1'b0,
        discard_kind: HG_EG_SENT,
        launch_valid: pick.is_sync || floor_i,
        launch_ns: launch_ns_i,
        launch_cont_ns: launch_cont_ns_i
    };
    if (drop_valid) begin
      offer_o.handle       = drop.handle;
      offer_o.length       = drop.length;
      offer_o.tclass       = hg_class_e'({1'b0, drop_queue});
      offer_o.discard      = 1'b1;
      offer_o.discard_kind = HG_EG_GAP_DROP;
      offer_o.launch_valid = 1'b0;
    end
  end

  assign take            = commit || drop_taken;
  assign take_queue      = drop_valid ? drop_queue : pick_queue;

  assign commit_o        = commit;
  assign commit_launch_o = pick.is_sync || floor_i;
  assign commit_length_o = pick.length;

  // The turn and the deficit are held while a head is being fetched, and
  // while one is about to be dropped for its gap. A head that a push made
  // valid inside the fetch window can still be sent, and it is charged.
  for (genvar q = 0; q < 2; q++) begin : g_refill
    assign refilling[q] = fetching[q] || over[q];
  end

  always_comb begin
    turn_d    = turn_q;
    fresh_d   = fresh_q;
    deficit_d = deficit_q;

    if (commit && !strict_busy) begin
      deficit_d[turn_q] = deficit_q[turn_q] - DEFICIT_W'(turn_head.length);
    end else if (!strict_busy && !refilling[turn_q]) begin
      if (!turn_head.valid) begin
        turn_d  = !turn_q;
        fresh_d = 1'b1;
      end else if (fresh_q) begin
        deficit_d[turn_q] = deficit_q[turn_q] + quantum[turn_q];
        fresh_d           = 1'b0;
      end else if (!drr_ready) begin
        turn_d  = !turn_q;
        fresh_d = 1'b1;
      end
    end

    // a queue that empties loses its deficit
    for (int q = 0; q < 2; q++) begin
      if (!head_q[q].valid && !refilling[q]) deficit_d[q] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q    <= 1'b1;
      fresh_q   <= 1'b1;
      deficit_q <= '0;
    end else begin
      turn_q    <= turn_d;
      fresh_q   <= fresh_d;
      deficit_q <= deficit_d;
    end
  end

  // queue handshake
  hg_cell_t pop_handle;

  assign pop_handle = qhead_i[deq_queue_o].handle;

  `HG_INVARIANT(a_deq_head_valid, clk_i, rst_ni, !deq_valid_o || qhead_i[deq_queue_o].valid)
  `HG_INVARIANT(a_take_is_accepted, clk_i, rst_ni, take == (offer_valid_o && offer_ready_i))
  `HG_ASSERT_NEXT(a_deq_is_taken, clk_i, rst_ni, 1'b1, deq_valid_o == $past(take))
  `HG_ASSERT_NEXT(a_deq_takes_offer, clk_i, rst_ni, take, deq_queue_o == $past(take_queue)
                  && pop_handle == $past(offer_o.handle))
  `HG_INVARIANT(a_launch_sync_or_floor, clk_i, rst_ni,
                !pick_offer || offer_o.launch_valid == (pick.is_sync || floor_i))
  `HG_INVARIANT(a_commit_guarded, clk_i, rst_ni, !commit || (commit_ready_i && $signed
                ({2'b00, pick.length}) <= limit_i))
  `HG_INVARIANT(a_drop_over_gap, clk_i, rst_ni, !drop_taken || (gap_enable_i && over[drop_queue]))
  `HG_ASSERT_NEXT(a_no_pop_before_update, clk_i, rst_ni, take, !take)
  `HG_ASSERT_NEXT(a_pop_shown, clk_i, rst_ni, deq_valid_o, !qhead_i[$past(deq_queue_o)
                  ].valid || qhead_i[$past(deq_queue_o)].handle != $past(pop_handle))

  for (genvar q = 0; q < HG_QUEUES; q++) begin : g_head_check
    `HG_INVARIANT(a_head_current, clk_i, rst_ni, !head_q[q].valid || head_q[q] == qhead_i[q])
  end

  // deficits
  `HG_INVARIANT(a_deficit_bound, clk_i, rst_ni,
                deficit_q[0] <= DEFICIT_LIMIT && deficit_q[1] <= DEFICIT_LIMIT)
  `HG_INVARIANT(a_drr_turn_sync, clk_i, rst_ni,
                !(commit && !strict_valid) || pick_queue == hg_queue_t'(turn_q))
  `HG_INVARIANT(a_drr_not_past_fetch, clk_i, rst_ni,
                !(commit && !strict_valid) || fetching[HG_QUEUES-1:2] == '0)

endmodule
