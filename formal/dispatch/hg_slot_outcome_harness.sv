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
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (watch_fetched && !fetch.discard);
      cover (watch_fetched && fetch.discard_kind == HG_EG_TT_LATE);
      cover (watch_fetched && fetch.discard_kind == HG_EG_SCRUBBED);
      cover (entry_done && later_entry_q);
      cover (entry_done && own_entry_q && !watch_done_q);
    end
  end
`endif

endmodule
