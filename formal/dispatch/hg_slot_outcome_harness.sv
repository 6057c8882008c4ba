module hg_slot_outcome_harness
  import hg_pkg::*;
#(
    // Cycle numbers of a run lie within the span from the base. The default
    // span crosses the sign change of the 32-bit cycle number.
    parameter logic [31:0] CYCLE_BASE = 32'h7fff_fffc,
    parameter logic [31:0] CYCLE_SPAN = 32'd8
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic          entry_valid_i,
    input logic          entry_stream_i,
    input hg_cycle_num_t entry_target_i,
    input logic          scrub_valid_i,
    input logic          scrub_stream_i,
    input logic          enq_valid_i,
    input logic          enq_stream_i,
    input hg_len_t       enq_length_i,
    input hg_cycle_num_t enq_target_i,
    input logic          fetch_ready_i,
    input logic          commit_ready_i,
    input logic          event_ready_i,
    input logic          watch_i
);

  `include "hg_assert.svh"

  localparam int unsigned STREAMS = 2;

  // every enqueue carries its own handle
  hg_cell_t handle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handle_q <= '0;
    end else if (enq_valid_i) begin
      handle_q <= handle_q + 1'b1;
    end
  end

  // The watched frame is the only one enqueued with the sync flag, which
  // marks it in the slot answers.
  logic watch_start;
  logic watching_q;

  assign watch_start = enq_valid_i && watch_i && !watching_q;

  // slot service and slot pipeline of one port, two streams
  logic                entry_ready;
  logic                scrub_ready;
  logic                slot_req_valid;
  hg_slot_req_t        slot_req;
  logic                slot_rsp_valid;
  hg_slot_rsp_t        slot_rsp;
  logic                fetch_valid;
  hg_fetch_t           fetch;
  logic                init_done;
  logic                enq_rsp_valid;
  logic                enq_refused;
  logic                resolve;
  logic                empty;
  // outputs that the properties do not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic                fetch_hold;
  logic                pending;
  logic         [31:0] pending_time;
  hg_len_t             resolve_length;
  logic                event_valid;
  hg_eg_event_t        event_data;
  /* verilator lint_on UNUSEDSIGNAL */

  hg_slot_service u_service (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .entry_valid_i         (entry_valid_i),
      .entry_ready_o         (entry_ready),
      .entry_stream_i        (hg_stream_t'(entry_stream_i)),
      .entry_target_i        (entry_target_i),
      .entry_launch_ns_i     ('0),
      .entry_launch_cont_ns_i('0),
      .entry_time_i          ('0),
      .scrub_valid_i         (scrub_valid_i),
      .scrub_ready_o         (scrub_ready),
      .scrub_stream_i        (hg_stream_t'(scrub_stream_i)),
      .slot_req_valid_o      (slot_req_valid),
      .slot_req_o            (slot_req),
      .slot_rsp_valid_i      (slot_rsp_valid),
      .slot_rsp_i            (slot_rsp),
      .fetch_hold_o          (fetch_hold),
      .fetch_valid_o         (fetch_valid),
      .fetch_ready_i         (fetch_ready_i),
      .fetch_o               (fetch),
      .commit_ready_i        (commit_ready_i),
      .pending_o             (pending),
      .pending_time_o        (pending_time),
      .resolve_o             (resolve),
      .resolve_length_o      (resolve_length),
      .empty_o               (empty),
      .event_valid_o         (event_valid),
      .event_ready_i         (event_ready_i),
      .event_o               (event_data)
  );

  hg_slot_pipeline #(
      .STREAMS(STREAMS)
  ) u_slots (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_o    (init_done),
      .enq_valid_i    (enq_valid_i),
      .enq_stream_i   (hg_stream_t'(enq_stream_i)),
      .enq_handle_i   (handle_q),
      .enq_length_i   (enq_length_i),
      .enq_sync_i     (watch_start),
      .enq_target_i   (enq_target_i),
      .enq_rsp_valid_o(enq_rsp_valid),
      .enq_refused_o  (enq_refused),
      .req_valid_i    (slot_req_valid),
      .req_i          (slot_req),
      .rsp_valid_o    (slot_rsp_valid),
      .rsp_o          (slot_rsp)
  );

  // entry in service and its target
  logic          accept_entry;
  logic          entry_done;
  logic          serving_q;
  hg_cycle_num_t serving_target_q;

  assign accept_entry = entry_valid_i && entry_ready;
  assign entry_done   = resolve || empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      serving_q        <= 1'b0;
      serving_target_q <= '0;
    end else if (accept_entry) begin
      serving_q        <= 1'b1;
      serving_target_q <= entry_target_i;
    end else if (entry_done) begin
      serving_q <= 1'b0;
    end
  end

  // The watched frame from its enqueue: admission cycle, handle, whether it
  // has left its slot, and whether it is fetched or was refused at its
  // enqueue. An entry of its stream accepted after the enqueue, while the
  // frame is in its slot, is marked as one of its own cycle or a later one.
  logic                watch_stream_q;
  hg_cycle_num_t       watch_cycle_q;
  hg_cell_t            watch_handle_q;
  logic          [1:0] answer_q;
  logic                watch_out_q;
  logic                watch_done_q;
  logic                own_entry_q;
  logic                later_entry_q;
  logic                watch_taken;
  logic                watch_fetched;
  logic                entry_for_watch;

  assign watch_taken = slot_rsp_valid && slot_rsp.present && slot_rsp.is_sync;
  assign watch_fetched = watch_out_q && fetch_valid && fetch_ready_i;
  assign entry_for_watch = accept_entry && watching_q && !watch_out_q && !watch_done_q
                        && entry_stream_i == watch_stream_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watching_q     <= 1'b0;
      watch_stream_q <= 1'b0;
      watch_cycle_q  <= '0;
      watch_handle_q <= '0;
      answer_q       <= '0;
      watch_out_q    <= 1'b0;
      watch_done_q   <= 1'b0;
      own_entry_q    <= 1'b0;
      later_entry_q  <= 1'b0;
    end else begin
      answer_q <= {answer_q[0], watch_start};
      if (watch_start) begin
        watching_q     <= 1'b1;
        watch_stream_q <= enq_stream_i;
        watch_cycle_q  <= enq_target_i;
        watch_handle_q <= handle_q;
      end
      if (answer_q[1] && enq_rsp_valid && enq_refused) begin
        watch_done_q <= 1'b1;
      end
      if (watch_taken) begin
        watch_out_q <= 1'b1;
      end
      if (watch_fetched) begin
        watch_out_q  <= 1'b0;
        watch_done_q <= 1'b1;
      end

      if (entry_for_watch) begin
        own_entry_q   <= entry_target_i == watch_cycle_q;
        later_entry_q <= $signed(entry_target_i - watch_cycle_q) > 0;
      end else if (entry_done) begin
        own_entry_q   <= 1'b0;
        later_entry_q <= 1'b0;
      end
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // each stream is admitted in cycle order
  hg_cycle_num_t [STREAMS-1:0] last_cycle_q;
  logic          [STREAMS-1:0] admitted_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      admitted_q <= '0;
    end else if (enq_valid_i) begin
      admitted_q[enq_stream_i]   <= 1'b1;
      last_cycle_q[enq_stream_i] <= enq_target_i;
    end
  end

  always_comb begin
    assume (rst_ni == started_q);
    assume (!(enq_valid_i || entry_valid_i || scrub_valid_i) || init_done);
    assume (enq_target_i - CYCLE_BASE < CYCLE_SPAN);
    assume (entry_target_i - CYCLE_BASE < CYCLE_SPAN);
    assume (!(enq_valid_i && admitted_q[enq_stream_i]) || $signed(
        enq_target_i - last_cycle_q[enq_stream_i]
    ) >= 0);
    assume (enq_length_i >= hg_len_t'(HG_MIN_FRAME - HG_FCS_BYTES)
            && enq_length_i <= hg_len_t'(HG_MAX_FRAME - HG_FCS_BYTES));
  end
`endif

  // The watched frame leaves its slot only as sent by an entry of its own
  // cycle, as late for an entry of a later cycle, or scrubbed.
  `HG_INVARIANT(
      p_sent_in_slot, clk_i, rst_ni,
      !watch_fetched || (fetch.handle == watch_handle_q && (fetch.discard ? (fetch.discard_kind == HG_EG_SCRUBBED || (fetch.discard_kind == HG_EG_TT_LATE && serving_q && $signed
      (serving_target_q - watch_cycle_q)
      > 0)) : (fetch.launch_valid && serving_q && serving_target_q == watch_cycle_q))))
  // An entry of a later cycle that finds it in its slot does not end before
  // it has been discarded.
  `HG_INVARIANT(p_late_within_cycle, clk_i, rst_ni, !(entry_done && later_entry_q) || watch_done_q)
  // An entry of its own cycle that finds it in its slot sends it, or sends
  // an older frame of the same cycle.
  `HG_INVARIANT(p_own_entry_sends, clk_i, rst_ni,
                !(entry_done && own_entry_q) || watch_done_q || resolve)

`ifdef FORMAL
  // Induction invariants. The slot words, the request in flight and the
  // service state are tied to the watched frame and the entry in service.
  typedef struct packed {
    hg_cell_t      handle;
    hg_len_t       length;
    logic          is_sync;
    hg_cycle_num_t target_cycle;
  } slot_frame_t;

  typedef struct packed {
    logic [1:0]  frames;
    slot_frame_t newer;
    slot_frame_t older;
  } slot_word_t;

  localparam logic [3:0] SERVE_IDLE = 4'd0;
  localparam logic [3:0] SERVE_ENTRY_WAIT = 4'd2;
  localparam logic [3:0] SERVE_SEND = 4'd3;
  localparam logic [3:0] SERVE_LATE = 4'd4;
  localparam logic [3:0] SERVE_EMPTY = 4'd5;
  localparam logic [3:0] SERVE_SCRUB_WAIT = 4'd7;
  localparam logic [3:0] SERVE_SCRUB_DROP = 4'd8;
  localparam logic [1:0] OP_ENQ = 2'd3;

  slot_word_t    [STREAMS-1:0] slot_stored;
  slot_word_t    [STREAMS-1:0] slot_word;
  slot_frame_t                 modify_frame;
  slot_frame_t                 service_frame;
  logic          [        3:0] service_state;
  hg_cycle_num_t               service_target;
  hg_slot_req_t                service_request;
  logic                        request_waits;
  logic                        request_in_modify;
  logic                        request_in_flight;
  logic                        watch_live;
  logic                        watch_older;
  logic                        watch_newer;
  logic                        watch_stored;
  logic                        watch_answered;
  logic          [        1:0] takes_done;

  // slot words with the write in the write stage already applied
  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_slot_word
    assign slot_stored[stream] = u_slots.u_slot_ram.mem[stream];
    assign slot_word[stream] = (u_slots.write_valid_q && u_slots.write_stream_q == 1'(stream))
                             ? u_slots.write_slot_q : slot_stored[stream];
  end

  assign modify_frame = u_slots.modify_frame_q;
  assign service_frame = {
    u_service.frame_q.handle,
    u_service.frame_q.length,
    u_service.frame_q.is_sync,
    u_service.frame_q.target_cycle
  };
  assign service_state = u_service.state_q;
  assign service_target = u_service.target_q;
  assign service_request = '{
          op: service_state == SERVE_SCRUB_WAIT ? HG_SLOT_SCRUB : HG_SLOT_TAKE,
          stream: u_service.stream_q,
          cycle: service_target
      };

  function automatic logic in_span(hg_cycle_num_t cycle);
    return cycle - CYCLE_BASE < CYCLE_SPAN;
  endfunction

  function automatic logic is_watched(slot_frame_t frame);
    return frame.is_sync && frame.handle == watch_handle_q && frame.target_cycle == watch_cycle_q;
  endfunction

  // slot request in flight
  assign request_waits = u_slots.waiting_fill_q != '0;
  assign request_in_modify = u_slots.modify_valid_q && u_slots.modify_op_q != OP_ENQ;
  assign request_in_flight = request_waits || request_in_modify || slot_rsp_valid;

  // place of the watched frame
  assign watch_live = watching_q && !watch_done_q && !watch_out_q
                   && !(answer_q[1] && u_slots.enq_refused_q);
  assign watch_older = slot_word[watch_stream_q].frames != 2'd0 && is_watched(
      slot_word[watch_stream_q].older
  );
  assign watch_newer = slot_word[watch_stream_q].frames == 2'd2 && is_watched(
      slot_word[watch_stream_q].newer
  );
  assign watch_stored = watch_live && !answer_q[0] && (watch_older || watch_newer);
  assign watch_answered = slot_rsp_valid && slot_rsp.present && slot_rsp.is_sync;

  // takes already applied to the slot
  assign takes_done = u_service.takes_q
                    - 2'(service_state == SERVE_ENTRY_WAIT && (request_waits || request_in_modify));

  // start-up sweep
  logic init_quiet;

  assign init_quiet = !watching_q && service_state == SERVE_IDLE && !u_slots.modify_valid_q
                   && !request_waits && !u_slots.write_valid_q && !u_slots.bypass_valid_q
                   && !slot_rsp_valid && !enq_rsp_valid && answer_q == 2'b00
                   && (u_slots.init_stream_q == 1'b0 || slot_word[0].frames == 2'd0);

  `HG_INVARIANT(h_init_quiet, clk_i, rst_ni, u_slots.init_done_q || init_quiet)

  // Slot words hold frames in admission order and within the span of
  // cycles. Only the watched frame carries the sync flag.
  logic [STREAMS-1:0] word_legal;

  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_word_legal
    slot_word_t word;
    logic       older_legal;
    logic       newer_legal;

    assign word = slot_word[stream];
    assign older_legal = in_span(
        word.older.target_cycle
    ) && admitted_q[stream] && $signed(
        last_cycle_q[stream] - word.older.target_cycle
    ) >= 0 && (!word.older.is_sync || (watch_live && stream == int'(watch_stream_q) && is_watched(
        word.older
    )));
    assign newer_legal = $signed(
        word.newer.target_cycle - word.older.target_cycle
    ) >= 0 && $signed(
        last_cycle_q[stream] - word.newer.target_cycle
    ) >= 0 && (!word.newer.is_sync || (watch_live && stream == int'(watch_stream_q) && is_watched(
        word.newer
    ) && !word.older.is_sync));
    assign word_legal[stream] = word.frames != 2'd3 && (word.frames == 2'd0 || older_legal)
                             && (word.frames != 2'd2 || newer_legal);
  end

  `HG_INVARIANT(h_word_legal, clk_i, rst_ni, !u_slots.init_done_q || word_legal == '1)
  `HG_INVARIANT(h_last_cycle_span, clk_i, rst_ni, (!admitted_q[0] || in_span(last_cycle_q[0]
                )) && (!admitted_q[1] || in_span(last_cycle_q[1])))

  // bypass and modify stage
  `HG_INVARIANT(
      h_bypass_written, clk_i, rst_ni,
      !u_slots.bypass_valid_q || slot_stored[u_slots.bypass_stream_q] == u_slots.bypass_slot_q)
  `HG_INVARIANT(h_modify_reads_word, clk_i, rst_ni,
                !u_slots.modify_valid_q || u_slots.slot == slot_word[u_slots.modify_stream_q])

  // enqueues and their answers
  logic enqueue_legal;
  logic watch_enqueue;
  logic watch_answer_legal;

  assign enqueue_legal = in_span(
      modify_frame.target_cycle
  ) && admitted_q[u_slots.modify_stream_q] && modify_frame.target_cycle ==
      last_cycle_q[u_slots.modify_stream_q] && modify_frame.is_sync == answer_q[0];
  assign watch_answer_legal = enq_rsp_valid && !watch_done_q && !watch_out_q
                           && (enq_refused || watch_older || watch_newer || watch_answered);
  assign watch_enqueue = u_slots.modify_valid_q && u_slots.modify_op_q == OP_ENQ && watching_q
                      && !watch_done_q && !watch_out_q
                      && u_slots.modify_stream_q == watch_stream_q && is_watched(
      modify_frame
  );

  `HG_INVARIANT(h_enqueue_legal, clk_i, rst_ni,
                !(u_slots.modify_valid_q && u_slots.modify_op_q == OP_ENQ) || enqueue_legal)
  `HG_INVARIANT(h_watch_enqueue, clk_i, rst_ni, !answer_q[0] || watch_enqueue)
  `HG_INVARIANT(h_watch_answer, clk_i, rst_ni, !answer_q[1] || watch_answer_legal)

  // request in flight
  logic request_single;
  logic request_matches;

  assign request_single = 32'(request_waits) + 32'(request_in_modify) + 32'(slot_rsp_valid) <= 1
                       && u_slots.waiting_fill_q <= 3'd1
                       && u_slots.waiting_write_q
                          == u_slots.waiting_read_q + 2'(u_slots.waiting_fill_q)
                       && request_in_flight
                          == (service_state == SERVE_ENTRY_WAIT
                              || service_state == SERVE_SCRUB_WAIT);
  assign request_matches = (!request_waits
                            || u_slots.waiting_q[u_slots.waiting_read_q] == service_request)
                        && (!request_in_modify
                            || (u_slots.modify_op_q == 2'(service_request.op)
                                && u_slots.modify_stream_q == service_request.stream[0]
                                && u_slots.modify_cycle_q == service_request.cycle));

  `HG_INVARIANT(h_request_single, clk_i, rst_ni, request_single)
  `HG_INVARIANT(h_request_matches, clk_i, rst_ni, request_matches)

  // answers and the held frame
  logic answer_legal;
  logic frame_legal;

  assign answer_legal = !slot_rsp.present || service_state == SERVE_SCRUB_WAIT
                     || (slot_rsp.late ? $signed(
      slot_rsp.target_cycle - service_target
  ) < 0 : slot_rsp.target_cycle == service_target);
  assign frame_legal = (service_state != SERVE_SEND
                        || (u_service.frame_q.present && !u_service.frame_q.late
                            && service_frame.target_cycle == service_target))
                    && (service_state != SERVE_LATE
                        || $signed(
      service_frame.target_cycle - service_target
  ) < 0);

  `HG_INVARIANT(h_answer_legal, clk_i, rst_ni, !slot_rsp_valid || answer_legal)
  `HG_INVARIANT(h_frame_legal, clk_i, rst_ni, frame_legal)

  // service against the entry record
  logic serving_legal;

  assign serving_legal = serving_q == pending
                      && (!serving_q || (serving_target_q == service_target
                                         && in_span(
      service_target
  ))) && service_state <= SERVE_SCRUB_DROP && u_service.takes_q <= 2'd2 &&
      (service_state == SERVE_IDLE || u_service.stream_q[11:1] == '0);

  `HG_INVARIANT(h_serving, clk_i, rst_ni, serving_legal)

  // watched frame
  logic watch_answered_legal;

  assign watch_answered_legal = watch_live && slot_rsp.handle == watch_handle_q
                             && slot_rsp.target_cycle == watch_cycle_q
                             && u_service.stream_q[0] == watch_stream_q;

  `HG_INVARIANT(h_watch_flags, clk_i, rst_ni, watching_q ? in_span(watch_cycle_q
                ) : !(watch_done_q || watch_out_q || answer_q != 2'b00))
  `HG_INVARIANT(h_watch_place, clk_i, rst_ni,
                !watch_live || answer_q[0] || watch_older || watch_newer || watch_answered)
  `HG_INVARIANT(h_watch_answered, clk_i, rst_ni, !watch_answered || watch_answered_legal)
  `HG_INVARIANT(h_watch_out, clk_i, rst_ni,
                !watch_out_q || (watching_q && !watch_done_q && is_watched(service_frame
                ) && service_state inside {SERVE_SEND, SERVE_LATE, SERVE_SCRUB_DROP}))

  // An entry of the watched stream accepted while the frame is in its slot
  // has a take left for every frame ahead of it, and every such frame is
  // late or, for an entry of its own cycle, of the same cycle.
  logic entry_for_watch_legal;
  logic entry_reaches_watch;

  assign entry_for_watch_legal = serving_q && watching_q
                              && u_service.stream_q[0] == watch_stream_q
                              && !(own_entry_q && later_entry_q)
                              && (!own_entry_q || service_target == watch_cycle_q)
                              && (!later_entry_q
                                  || $signed(
      service_target - watch_cycle_q
  ) > 0);
  assign entry_reaches_watch = service_state != SERVE_EMPTY
                            && (!later_entry_q || service_state != SERVE_SEND)
                            && (!answer_q[0] || takes_done == 2'd0)
                            && (!watch_stored || 32'(takes_done) + 32'(!watch_older) <= 1)
                            && (service_state != SERVE_LATE
                                || $signed(
      service_frame.target_cycle - watch_cycle_q
  ) <= 0) && (service_state != SERVE_SEND || service_frame.target_cycle == watch_cycle_q);

  `HG_INVARIANT(h_entry_for_watch, clk_i, rst_ni,
                !(own_entry_q || later_entry_q) || entry_for_watch_legal)
  `HG_INVARIANT(h_entry_reaches_watch, clk_i, rst_ni,
                !((own_entry_q || later_entry_q) && watch_live) || entry_reaches_watch)
`endif

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (watch_fetched && !fetch.discard);
      cover (watch_fetched && fetch.discard_kind == HG_EG_TT_LATE);
      cover (watch_fetched && fetch.discard_kind == HG_EG_SCRUBBED);
      cover (entry_done && later_entry_q);
      cover (entry_done && own_entry_q && !watch_done_q);
      // reads that miss a write in the write stage or one landing with them
      cover (u_slots.modify_valid_q && u_slots.from_write);
      cover (u_slots.modify_valid_q && u_slots.from_bypass && !u_slots.from_write);
    end
  end
`endif

endmodule
