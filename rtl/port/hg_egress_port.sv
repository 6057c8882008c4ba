module hg_egress_port
  import hg_pkg::*;
  import hg_egress_pkg::*;
#(
    parameter hg_port_t PORT    = '0,
    parameter bit       IS_HOST = 1'b0
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // the host instance launches nothing
    /* verilator lint_off UNUSEDSIGNAL */
    input hg_obs_t tx_obs_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic      fetch_valid_i,
    output logic      fetch_ready_o,
    // the class comes from the descriptor, and the continuous launch time is used modulo 2^48
    /* verilator lint_off UNUSEDSIGNAL */
    input  hg_fetch_t fetch_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic     desc_rd_valid_o,
    input  logic     desc_rd_ready_i,
    output hg_cell_t desc_rd_handle_o,
    input  logic     desc_rd_rsp_valid_i,
    input  hg_desc_t desc_rd_rsp_i,

    output logic     link_rd_valid_o,
    input  logic     link_rd_ready_i,
    output hg_cell_t link_rd_cell_o,
    input  logic     link_rd_rsp_valid_i,
    input  hg_cell_t link_rd_next_i,
    input  logic     link_rd_broken_i,

    output logic                          data_rd_valid_o,
    input  logic                          data_rd_ready_i,
    output hg_beat_addr_t                 data_rd_addr_o,
    input  logic                          data_rd_rsp_valid_i,
    input  logic          [HG_BEAT_W-1:0] data_rd_data_i,
    input  logic                          data_rd_error_i,

    output logic        release_valid_o,
    input  logic        release_ready_i,
    output hg_release_t release_o,

    output logic               tx_valid_o,
    input  logic               tx_ready_i,
    output hg_tx_word_t        tx_word_o,
    output logic        [15:0] tx_user_o,
    input  logic               tx_active_i,
    input  logic               tx_late_i,
    input  logic               tx_sent_i,
    input  logic               tx_underrun_i,
    input  logic               tx_sync_late_i,

    output logic         eg_event_valid_o,
    input  logic         eg_event_ready_i,
    output hg_eg_event_t eg_event_o
);

  `include "hg_assert.svh"

  localparam int unsigned CONTEXTS = HG_EGRESS_FRAMES;
  localparam int unsigned CTX_W = HG_EGRESS_CTX_W;
  // the host port runs at a word per cycle and needs more reads in flight
  localparam int unsigned BEATS = IS_HOST ? 8 : 4;
  localparam int unsigned CELL_SLOTS = 4;
  localparam int unsigned OUTSTANDING = 16;
  localparam int unsigned FIRST_WORD_CYCLES = 48;
  localparam int unsigned BACKLOG_W = 18;

  // A new fetch is taken only while the backlog is at most what the port
  // sends during a fetch (160 ns on the wire, 48 cycles of host words) plus
  // a margin for the report and gap slack of the wire estimate.
  localparam int unsigned COMMIT_BYTES = IS_HOST ? FIRST_WORD_CYCLES * 8 + 128
                                                 : HG_FETCH_LATENCY_NS * 5 / 4 + 48;

  // frame contexts, allocated at fetch and retired in order
  hg_egress_ptr_t                           alloc_q;
  hg_egress_ptr_t                           retire_q;
  hg_egress_ptr_t                           desc_req_q;
  hg_egress_ptr_t                           desc_rsp_q;
  hg_egress_ptr_t                           rel_q;
  hg_egress_ptr_t                           out;

  hg_cell_t            [ CONTEXTS-1:0]      ctx_handle_q;
  hg_len_t             [ CONTEXTS-1:0]      ctx_length_q;
  hg_egress_beat_idx_t [ CONTEXTS-1:0]      ctx_last_beat_q;
  logic                [ CONTEXTS-1:0][1:0] ctx_tail_words_q;
  logic                [ CONTEXTS-1:0][2:0] ctx_tail_bytes_q;
  hg_cell_count_t      [ CONTEXTS-1:0]      ctx_links_q;
  hg_desc_t            [ CONTEXTS-1:0]      ctx_desc_q;
  hg_eg_kind_e         [ CONTEXTS-1:0]      ctx_discard_kind_q;
  hg_sync_sum_t        [ CONTEXTS-1:0]      ctx_launch_cont_q;
  logic                [ CONTEXTS-1:0]      ctx_skip_q;
  logic                [ CONTEXTS-1:0]      ctx_discard_q;
  logic                [ CONTEXTS-1:0]      ctx_launch_q;
  logic                [ CONTEXTS-1:0]      ctx_desc_valid_q;
  logic                [ CONTEXTS-1:0]      ctx_issued_q;
  logic                [ CONTEXTS-1:0]      ctx_released_q;
  logic                [ CONTEXTS-1:0]      ctx_sent_q;

  hg_egress_ctx_t                           alloc_idx;
  hg_egress_ctx_t                           walk_idx;
  hg_egress_ctx_t                           read_idx;
  hg_egress_ctx_t                           out_idx;
  logic                                     tx_live;
  logic                                     ready_q;
  logic                                     accept;
  logic                                     accept_skip;
  logic                                     accept_launch;
  logic                                     launch_hold;
  hg_len_t                                  accept_last_byte;
  logic                                     retire;
  logic                                     read_issued;
  logic                                     out_done;

  logic                [BACKLOG_W-1:0]      backlog;
  logic                                     accept_q;

  assign alloc_idx = alloc_q[CTX_W-1:0];
  assign out_idx = out[CTX_W-1:0];

  // the backlog settles two cycles after an accept, so the cycle after one takes none
  assign fetch_ready_o = ready_q && (alloc_q - retire_q) != (CTX_W + 1)'(CONTEXTS)
                      && !accept_q && backlog <= BACKLOG_W'(COMMIT_BYTES) && !launch_hold;
  assign accept = fetch_valid_i && fetch_ready_o;

  // A launch is converted with the observation of its accept cycle. Time sets
  // leave the observation invalid until the next count step, so a frame with
  // a launch waits for a valid one while the transmitter runs, and is drained
  // like any frame while the transmitter is in reset.
  assign accept_launch = !IS_HOST && fetch_i.launch_valid;
  assign launch_hold = accept_launch && tx_live && !tx_obs_i.valid;
  assign accept_skip = fetch_i.discard || !tx_live;
  assign accept_last_byte = fetch_i.length - 1'b1;

  assign retire = retire_q != alloc_q
               && ctx_released_q[retire_q[CTX_W-1:0]]
               && ctx_sent_q[retire_q[CTX_W-1:0]];

  always_ff @(posedge clk_i) begin
    if (accept) begin
      ctx_handle_q[alloc_idx]       <= fetch_i.handle;
      ctx_length_q[alloc_idx]       <= fetch_i.length;
      ctx_last_beat_q[alloc_idx]    <= accept_last_byte[HG_LEN_W-1:5];
      ctx_tail_words_q[alloc_idx]   <= accept_last_byte[4:3];
      ctx_tail_bytes_q[alloc_idx]   <= accept_last_byte[2:0];
      ctx_links_q[alloc_idx]        <= hg_cell_count_t'(accept_last_byte[HG_LEN_W-1:6]);
      ctx_discard_q[alloc_idx]      <= fetch_i.discard;
      ctx_discard_kind_q[alloc_idx] <= fetch_i.discard_kind;
      ctx_launch_q[alloc_idx]       <= accept_launch && !accept_skip;
      ctx_launch_cont_q[alloc_idx]  <= fetch_i.launch_cont_ns[HG_SYNC_SUM_W-1:0];
    end
    if (desc_rd_rsp_valid_i) begin
      ctx_desc_q[desc_rsp_q[CTX_W-1:0]] <= desc_rd_rsp_i;
    end
  end

  // descriptor reads
  assign desc_rd_valid_o  = desc_req_q != alloc_q;
  assign desc_rd_handle_o = ctx_handle_q[desc_req_q[CTX_W-1:0]];

  // chain walk
  hg_egress_cell_t cell_head;
  logic            cell_empty;
  logic            cell_pop;

  hg_egress_walk #(
      .CELL_SLOTS(CELL_SLOTS)
  ) u_walk (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .alloc_i            (alloc_q),
      .walk_o             (walk_idx),
      .skip_i             (ctx_skip_q[walk_idx]),
      .handle_i           (ctx_handle_q[walk_idx]),
      .links_i            (ctx_links_q[walk_idx]),
      .link_rd_valid_o    (link_rd_valid_o),
      .link_rd_ready_i    (link_rd_ready_i),
      .link_rd_cell_o     (link_rd_cell_o),
      .link_rd_rsp_valid_i(link_rd_rsp_valid_i),
      .link_rd_next_i     (link_rd_next_i),
      .link_rd_broken_i   (link_rd_broken_i),
      .cell_pop_i         (cell_pop),
      .cell_o             (cell_head),
      .cell_empty_o       (cell_empty)
  );

  // beat reads
  logic               pending_empty;
  hg_egress_pending_t pending_head;
  logic               tag_pop;
  hg_egress_tag_t     tag_head;
  logic               tag_empty;
  logic               beat_pop;
  hg_egress_beat_t    beat_head;
  logic               beat_empty;

  hg_egress_read #(
      .BEATS(BEATS)
  ) u_read (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .alloc_i            (alloc_q),
      .read_o             (read_idx),
      .issued_o           (read_issued),
      .skip_i             (ctx_skip_q[read_idx]),
      .last_beat_i        (ctx_last_beat_q[read_idx]),
      .tail_words_i       (ctx_tail_words_q[read_idx]),
      .tail_bytes_i       (ctx_tail_bytes_q[read_idx]),
      .cell_empty_i       (cell_empty),
      .cell_i             (cell_head),
      .cell_pop_o         (cell_pop),
      .data_rd_valid_o    (data_rd_valid_o),
      .data_rd_ready_i    (data_rd_ready_i),
      .data_rd_addr_o     (data_rd_addr_o),
      .data_rd_rsp_valid_i(data_rd_rsp_valid_i),
      .data_rd_data_i     (data_rd_data_i),
      .data_rd_error_i    (data_rd_error_i),
      .pending_empty_o    (pending_empty),
      .pending_o          (pending_head),
      .tag_pop_i          (tag_pop),
      .tag_o              (tag_head),
      .tag_empty_o        (tag_empty),
      .beat_pop_i         (beat_pop),
      .beat_o             (beat_head),
      .beat_empty_o       (beat_empty)
  );

  // releases, once the descriptor is in and the last read has returned
  hg_egress_ctx_t rel_idx;
  logic           rel_frame;
  logic           rel_load;
  logic           release_valid_q;
  hg_release_t    release_q;

  assign rel_idx = rel_q[CTX_W-1:0];
  assign rel_frame = rel_q != alloc_q
                  && ctx_desc_valid_q[rel_idx]
                  && ctx_issued_q[rel_idx]
                  && (pending_empty || pending_head.frame != rel_idx);
  assign rel_load = rel_frame && (!release_valid_q || release_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q <= 1'b0;
      release_q       <= '0;
    end else if (rel_load) begin
      release_valid_q        <= 1'b1;
      release_q.handle       <= ctx_handle_q[rel_idx];
      release_q.tail         <= ctx_desc_q[rel_idx].tail;
      release_q.cells        <= ctx_desc_q[rel_idx].cells;
      release_q.destinations <= ctx_desc_q[rel_idx].destinations;
      release_q.in_port      <= ctx_desc_q[rel_idx].in_port;
      release_q.tclass       <= ctx_desc_q[rel_idx].tclass;
    end else if (release_ready_i) begin
      release_valid_q <= 1'b0;
    end
  end

  assign release_valid_o = release_valid_q;
  assign release_o       = release_q;

  // launch tags
  logic                stamp_valid;
  hg_stamp_t           stamp_in;
  logic                stamp_pop;
  hg_stamp_t           stamp_head;
  logic                stamp_empty;
  logic                stamp_full;
  logic      [CTX_W:0] stamp_count;

  if (IS_HOST) begin : g_no_launch
    assign stamp_valid = 1'b0;
    assign stamp_in    = '0;
  end else begin : g_launch
    logic           launch_req_q;
    hg_ns_t         launch_ns_q;
    logic    [31:0] launch_cont_q;
    hg_obs_t        launch_obs_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        launch_req_q <= 1'b0;
      end else begin
        launch_req_q <= accept && accept_launch && !accept_skip;
      end
    end

    // The observation is taken with the launch time in the accept cycle,
    // where it was found valid, because a time jump in the next cycle would
    // leave it invalid or in the new timeline.
    always_ff @(posedge clk_i) begin
      if (accept) begin
        launch_ns_q   <= fetch_i.launch_ns;
        launch_cont_q <= fetch_i.launch_cont_ns[31:0];
        launch_obs_q  <= tx_obs_i;
      end
    end

    hg_launch_to_tx u_launch (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .valid_i      (launch_req_q),
        .launch_ns_i  (launch_ns_q),
        .launch_cont_i(launch_cont_q),
        .tx_obs_i     (launch_obs_q),
        .restart_i    (!tx_live),
        .valid_o      (stamp_valid),
        .launch_o     (stamp_in)
    );
  end

  hg_egress_fifo #(
      .T    (hg_stamp_t),
      .DEPTH(CONTEXTS)
  ) u_stamps (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (stamp_valid),
      .data_i (stamp_in),
      .pop_i  (stamp_pop),
      .data_o (stamp_head),
      .empty_o(stamp_empty),
      .full_o (stamp_full),
      .count_o(stamp_count)
  );

  // editor
  logic        sum_valid;
  logic        sum_pop;
  logic [63:0] edit_word_in;
  logic        edit_header;
  logic [ 2:0] edit_index;
  logic        edit_frame;
  logic [63:0] edit_word_out;
  logic        edit_hold;

  hg_egress_editor #(
      .TRANSPARENT(!IS_HOST)
  ) u_editor (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rsp_valid_i  (data_rd_rsp_valid_i),
      .rsp_first_i  (pending_head.first),
      .rsp_second_i (pending_head.second),
      .rsp_data_i   (data_rd_data_i),
      .rsp_launch_i (ctx_launch_cont_q[pending_head.frame]),
      .sum_pop_i    (sum_pop),
      .sum_valid_o  (sum_valid),
      .word_i       (edit_word_in),
      .header_i     (edit_header),
      .index_i      (edit_index),
      .edit_i       (edit_frame),
      .pcp_rewrite_i(ctx_desc_q[out_idx].pcp_rewrite),
      .pcp_i        (ctx_desc_q[out_idx].pcp),
      .word_o       (edit_word_out),
      .hold_o       (edit_hold)
  );

  // word output and frame ends
  logic    tx_held;
  logic    first_load;
  logic    frame_event;
  logic    tx_push;
  logic    tx_cut;
  logic    tx_eof;
  hg_len_t tx_length;

  hg_egress_output #(
      .PORT   (PORT),
      .IS_HOST(IS_HOST)
  ) u_output (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .alloc_i         (alloc_q),
      .out_o           (out),
      .done_o          (out_done),
      .skip_i          (ctx_skip_q[out_idx]),
      .discard_i       (ctx_discard_q[out_idx]),
      .discard_kind_i  (ctx_discard_kind_q[out_idx]),
      .launch_i        (ctx_launch_q[out_idx]),
      .desc_valid_i    (ctx_desc_valid_q[out_idx]),
      .desc_i          (ctx_desc_q[out_idx]),
      .length_i        (ctx_length_q[out_idx]),
      .stamp_i         (stamp_head),
      .stamp_empty_i   (stamp_empty),
      .stamp_pop_o     (stamp_pop),
      .tag_i           (tag_head),
      .tag_empty_i     (tag_empty),
      .tag_pop_o       (tag_pop),
      .beat_i          (beat_head),
      .beat_empty_i    (beat_empty),
      .beat_pop_o      (beat_pop),
      .sum_valid_i     (sum_valid),
      .sum_pop_o       (sum_pop),
      .edit_word_o     (edit_word_in),
      .edit_header_o   (edit_header),
      .edit_index_o    (edit_index),
      .edit_o          (edit_frame),
      .edit_word_i     (edit_word_out),
      .edit_hold_i     (edit_hold),
      .tx_valid_o      (tx_valid_o),
      .tx_ready_i      (tx_ready_i),
      .tx_word_o       (tx_word_o),
      .tx_user_o       (tx_user_o),
      .tx_active_i     (tx_active_i),
      .tx_late_i       (tx_late_i),
      .tx_sent_i       (tx_sent_i),
      .tx_underrun_i   (tx_underrun_i),
      .tx_sync_late_i  (tx_sync_late_i),
      .tx_live_o       (tx_live),
      .tx_held_o       (tx_held),
      .first_load_o    (first_load),
      .frame_event_o   (frame_event),
      .tx_push_o       (tx_push),
      .tx_cut_o        (tx_cut),
      .tx_eof_o        (tx_eof),
      .tx_length_o     (tx_length),
      .eg_event_valid_o(eg_event_valid_o),
      .eg_event_ready_i(eg_event_ready_i),
      .eg_event_o      (eg_event_o)
  );

  // commit pacing
  hg_egress_backlog #(
      .IS_HOST    (IS_HOST),
      .OUTSTANDING(OUTSTANDING)
  ) u_backlog (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .accept_i          (accept),
      .accept_ctx_i      (alloc_idx),
      .accept_counted_i  (!accept_skip),
      .accept_length_i   (fetch_i.length),
      .out_ctx_i         (out_idx),
      .out_launch_i      (ctx_launch_q[out_idx]),
      .out_launch_count_i(stamp_head.count),
      .out_length_i      (ctx_length_q[out_idx]),
      .first_load_i      (first_load),
      .frame_event_i     (frame_event),
      .now_count_i       (tx_obs_i.count),
      .tx_live_i         (tx_live),
      .tx_push_i         (tx_push),
      .tx_cut_i          (tx_cut),
      .tx_eof_i          (tx_eof),
      .tx_length_i       (tx_length),
      .tx_ended_i        (tx_sent_i || tx_underrun_i || tx_sync_late_i),
      .backlog_o         (backlog)
  );

  // control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q          <= 1'b0;
      accept_q         <= 1'b0;
      alloc_q          <= '0;
      retire_q         <= '0;
      desc_req_q       <= '0;
      desc_rsp_q       <= '0;
      rel_q            <= '0;
      ctx_skip_q       <= '0;
      ctx_desc_valid_q <= '0;
      ctx_issued_q     <= '0;
      ctx_released_q   <= '0;
      ctx_sent_q       <= '0;
    end else begin
      ready_q  <= 1'b1;
      accept_q <= accept;

      if (accept) begin
        alloc_q                     <= alloc_q + 1'b1;
        ctx_skip_q[alloc_idx]       <= accept_skip;
        ctx_desc_valid_q[alloc_idx] <= 1'b0;
        ctx_issued_q[alloc_idx]     <= accept_skip;
        ctx_released_q[alloc_idx]   <= 1'b0;
        ctx_sent_q[alloc_idx]       <= 1'b0;
      end
      if (retire) retire_q <= retire_q + 1'b1;

      if (desc_rd_valid_o && desc_rd_ready_i) desc_req_q <= desc_req_q + 1'b1;
      if (desc_rd_rsp_valid_i) begin
        desc_rsp_q                              <= desc_rsp_q + 1'b1;
        ctx_desc_valid_q[desc_rsp_q[CTX_W-1:0]] <= 1'b1;
      end

      if (read_issued) ctx_issued_q[read_idx] <= 1'b1;

      if (rel_load) begin
        rel_q                   <= rel_q + 1'b1;
        ctx_released_q[rel_idx] <= 1'b1;
      end

      if (out_done) ctx_sent_q[out_idx] <= 1'b1;
    end
  end

  // handshakes
  `HG_ASSERT(a_desc_held, clk_i, rst_ni,
             desc_rd_valid_o && !desc_rd_ready_i |=> desc_rd_valid_o && $stable(desc_rd_handle_o))
  `HG_ASSERT(a_release_held, clk_i, rst_ni,
             release_valid_o && !release_ready_i |=> release_valid_o && $stable(release_o))

  // responses only for requests in flight
  `HG_INVARIANT(a_desc_rsp_expected, clk_i, rst_ni,
                !desc_rd_rsp_valid_i || desc_rsp_q != desc_req_q)
  `HG_INVARIANT(a_fetch_length, clk_i, rst_ni, !accept || fetch_i.length != '0)
  `HG_INVARIANT(a_launch_observed, clk_i, rst_ni,
                !(accept && accept_launch && !accept_skip) || tx_obs_i.valid)

  // credits
  `HG_INVARIANT(a_stamp_credit, clk_i, rst_ni, !stamp_valid || !stamp_full)
  `HG_INVARIANT(a_stamp_frames, clk_i, rst_ni, stamp_count <= alloc_q - retire_q)
  `HG_INVARIANT(a_contexts, clk_i, rst_ni, (alloc_q - retire_q) <= (CTX_W + 1)'(CONTEXTS))
  `HG_INVARIANT(
      a_ctx_order, clk_i, rst_ni,
      (rel_q - retire_q) <= (alloc_q - retire_q) && (out - retire_q) <= (alloc_q - retire_q))

  `HG_COVER(c_sync_edited, clk_i, rst_ni, out_done && edit_frame)

`ifndef SYNTHESIS
  // fetch latency budget: an idle port offers the first word within 48 cycles
  logic       latency_run_q;
  logic [7:0] latency_q;
  logic       latency_start;

  assign latency_start = accept && !accept_skip && alloc_q == retire_q && !tx_held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latency_run_q <= 1'b0;
      latency_q     <= '0;
    end else if (latency_start) begin
      latency_run_q <= 1'b1;
      latency_q     <= '0;
    end else if (latency_run_q) begin
      latency_q <= latency_q + 1'b1;
      if (!tx_live || (tx_valid_o && tx_word_o.sof)) latency_run_q <= 1'b0;
    end
  end

  `HG_INVARIANT(a_fetch_latency, clk_i, rst_ni, !latency_run_q || latency_q < 8'(FIRST_WORD_CYCLES))
`endif

endmodule
