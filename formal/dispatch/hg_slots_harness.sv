module hg_slots_harness
  import hg_pkg::*;
(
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

  // slot service of one port and its slot pipeline with two streams
  logic                entry_ready;
  logic                slot_req_valid;
  hg_slot_req_t        slot_req;
  logic                slot_rsp_valid;
  hg_slot_rsp_t        slot_rsp;
  logic                fetch_valid;
  logic                pending;
  logic                init_done;
  logic                enq_rsp_valid;
  logic                enq_refused;
  logic                fetch_taken;
  // outputs that the properties do not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic                scrub_ready;
  logic                fetch_hold;
  hg_fetch_t           fetch;
  logic         [31:0] pending_time;
  logic                resolve;
  hg_len_t             resolve_length;
  logic                empty;
  logic                event_valid;
  hg_eg_event_t        event_data;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fetch_taken = fetch_valid && fetch_ready_i;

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
      .enq_length_i   (hg_len_t'(HG_HOST_MIN_FRAME)),
      .enq_sync_i     (1'b0),
      .enq_target_i   (enq_target_i),
      .enq_rsp_valid_o(enq_rsp_valid),
      .enq_refused_o  (enq_refused),
      .req_valid_i    (slot_req_valid),
      .req_i          (slot_req),
      .rsp_valid_o    (slot_rsp_valid),
      .rsp_o          (slot_rsp)
  );

  // entry being served
  logic          serving_q;
  logic          serving_stream_q;
  hg_cycle_num_t serving_target_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      serving_q <= 1'b0;
    end else if (entry_valid_i && entry_ready) begin
      serving_q        <= 1'b1;
      serving_stream_q <= entry_stream_i;
      serving_target_q <= entry_target_i;
    end else if (serving_q && !pending) begin
      serving_q <= 1'b0;
    end
  end

  // One frame is watched from its enqueue: its stream, target and handle,
  // whether it is in its slot and whether an entry started after that.
  logic                watching_q;
  logic                watch_stream_q;
  hg_cycle_num_t       watch_target_q;
  hg_cell_t            watch_handle_q;
  logic                watch_stored_q;
  logic                watch_entry_q;
  logic                watch_gone_q;
  logic          [1:0] answer_q;
  logic                watch_fetched;
  logic                watch_entry_done;

  assign watch_fetched = fetch_taken && fetch.handle == watch_handle_q && watch_stored_q
                      && !watch_gone_q;
  assign watch_entry_done = watch_entry_q && serving_q && !pending;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watching_q     <= 1'b0;
      watch_stored_q <= 1'b0;
      watch_entry_q  <= 1'b0;
      watch_gone_q   <= 1'b0;
      answer_q       <= '0;
    end else begin
      answer_q <= {answer_q[0], enq_valid_i && watch_i && !watching_q};
      if (enq_valid_i && watch_i && !watching_q) begin
        watching_q     <= 1'b1;
        watch_stream_q <= enq_stream_i;
        watch_target_q <= enq_target_i;
        watch_handle_q <= handle_q;
      end
      if (answer_q[1] && enq_rsp_valid) begin
        watch_stored_q <= !enq_refused;
      end
      // an entry of the watched stream for a later cycle, accepted once the
      // frame is in its slot
      if (watch_stored_q && !watch_gone_q && entry_valid_i && entry_ready
          && entry_stream_i == watch_stream_q
          && $signed(
              entry_target_i - watch_target_q
          ) > 0) begin
        watch_entry_q <= 1'b1;
      end else if (watch_entry_done) begin
        watch_entry_q <= 1'b0;
      end
      if (watch_fetched) watch_gone_q <= 1'b1;
    end
  end

`ifdef FORMAL
  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // per stream, the target of the latest enqueue
  hg_cycle_num_t [STREAMS-1:0] last_target_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      last_target_q <= '0;
    end else if (enq_valid_i) begin
      last_target_q[enq_stream_i] <= enq_target_i;
    end
  end

  // inputs held while waiting, targets small and in admission order, and no
  // frame admitted for a cycle that an entry of its stream is serving
  logic          entry_wait_q;
  logic          entry_stream_held_q;
  hg_cycle_num_t entry_target_held_q;
  logic          scrub_wait_q;
  logic          scrub_stream_held_q;

  always_ff @(posedge clk_i) begin
    entry_wait_q        <= rst_ni && entry_valid_i && !entry_ready;
    entry_stream_held_q <= entry_stream_i;
    entry_target_held_q <= entry_target_i;
    scrub_wait_q        <= rst_ni && scrub_valid_i && !scrub_ready;
    scrub_stream_held_q <= scrub_stream_i;
  end

  always_comb begin
    assume (rst_ni == started_q);
    assume (entry_target_i < 32'd4 && enq_target_i < 32'd4);
    // the egress port and the counters take everything at once, which
    // shortens the traces without removing any order of slot operations
    assume (fetch_ready_i && commit_ready_i && event_ready_i);
    // the other stream only adds slot operations between those of the
    // watched one, so it is left idle
    assume (!enq_valid_i || enq_stream_i == 1'b0);
    assume (!entry_valid_i || entry_stream_i == 1'b0);
    assume (!scrub_valid_i || scrub_stream_i == 1'b0);
    assume (!enq_valid_i || init_done);
    assume (!entry_valid_i || init_done);
    assume (!scrub_valid_i || init_done);
    assume (!enq_valid_i || enq_target_i >= last_target_q[enq_stream_i]);
    assume (!(enq_valid_i && serving_q && enq_stream_i == serving_stream_q
              && enq_target_i <= serving_target_q));
    assume (!(enq_valid_i && entry_valid_i && enq_stream_i == entry_stream_i
              && enq_target_i <= entry_target_i));
    assume (!entry_wait_q || (entry_valid_i && entry_stream_i == entry_stream_held_q
                              && entry_target_i == entry_target_held_q));
    assume (!scrub_wait_q || (scrub_valid_i && scrub_stream_i == scrub_stream_held_q));
  end
`endif

  // A frame in its slot when an entry of its stream for a later cycle starts
  // is sent or discarded by the time that entry ends: every admitted TT frame
  // is sent in its slot or counted late within one cycle.
  `HG_INVARIANT(p_late_within_cycle, clk_i, rst_ni,
                !watch_entry_done || watch_gone_q || watch_fetched)
  // it is sent only by an entry of its own cycle, and dropped only as late or scrubbed
  `HG_INVARIANT(p_sent_in_slot, clk_i, rst_ni,
                !watch_fetched || (fetch.discard ? (fetch.discard_kind == HG_EG_SCRUBBED || ($signed
                (watch_target_q - serving_target_q)
                < 0 && fetch.discard_kind == HG_EG_TT_LATE)) : serving_target_q == watch_target_q))
`ifdef FORMAL
  // the watched frame sent, dropped as late, and an entry that completes
  // after it has gone
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (watch_fetched && !fetch.discard);
      cover (watch_fetched && fetch.discard_kind == HG_EG_TT_LATE);
      cover (watch_entry_done && (watch_gone_q || watch_fetched));
    end
  end
`endif

endmodule
