module hg_egress_port
  import hg_pkg::*;
#(
    parameter hg_port_t PORT    = '0,
    parameter bit       IS_HOST = 1'b0
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // kept for the residence-time edit of sync frames, which this port does not make yet
    /* verilator lint_off UNUSEDSIGNAL */
    input hg_timebus_t timebus_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // the host instance launches nothing
    /* verilator lint_off UNUSEDSIGNAL */
    input hg_obs_t     tx_obs_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic      fetch_valid_i,
    output logic      fetch_ready_o,
    // the class is taken from the descriptor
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

    output logic         eg_event_valid_o,
    input  logic         eg_event_ready_i,
    output hg_eg_event_t eg_event_o
);

  `include "hg_assert.svh"

  localparam int unsigned CONTEXTS = HG_EGRESS_FRAMES;
  localparam int unsigned CTX_W = $clog2(CONTEXTS);
  // the host port runs at a word per cycle and needs more reads in flight
  localparam int unsigned BEATS = IS_HOST ? 8 : 4;
  localparam int unsigned CELL_SLOTS = 4;
  localparam int unsigned EVENTS = 4;
  localparam int unsigned OUTSTANDING = 16;
  localparam int unsigned FRAME_BEAT_W = 9;
  localparam int unsigned LATE_W = 4;
  localparam int unsigned FIRST_WORD_CYCLES = 48;

  // Backlog, in bytes still to leave the port ahead of a new frame. A MAC
  // frame costs its preamble, FCS and largest gap on top of its length.
  localparam int unsigned BACKLOG_W = 18;
  localparam int unsigned FRAME_OVERHEAD = IS_HOST ? 0 : HG_PREAMBLE_BYTES + HG_FCS_BYTES + HG_MAX_GAP_BYTES;
  // A new fetch is taken only while the backlog is at most what the port
  // sends during a fetch (160 ns on the wire, 48 cycles of host words) plus
  // a margin for the report and gap slack of the wire estimate.
  localparam int unsigned COMMIT_BYTES = IS_HOST ? FIRST_WORD_CYCLES * 8 + 128
                                                 : HG_FETCH_LATENCY_NS * 5 / 4 + 48;
  // a frame is handed to the transmitter estimate once the transmitter can start it
  localparam int unsigned START_WORDS = 16;

  typedef logic [CTX_W:0] hg_ctx_ptr_t;
  typedef logic [CTX_W-1:0] hg_ctx_idx_t;

  typedef struct packed {
    hg_cell_t addr;
    logic     broken;
  } hg_egress_cell_t;

  typedef struct packed {
    logic       first;
    logic       last;
    logic       broken;
    logic [1:0] words;
    logic [2:0] last_bytes;
  } hg_egress_tag_t;

  typedef struct packed {
    logic                 error;
    logic [HG_BEAT_W-1:0] data;
  } hg_egress_beat_t;

  typedef enum logic [1:0] {
    OUT_SEND  = 2'd0,
    OUT_FLUSH = 2'd1,
    OUT_DROP  = 2'd2
  } hg_egress_out_e;

  // frame contexts, allocated at fetch and retired in order
  hg_ctx_ptr_t                                      alloc_q;
  hg_ctx_ptr_t                                      retire_q;
  hg_ctx_ptr_t                                      desc_req_q;
  hg_ctx_ptr_t                                      desc_rsp_q;
  hg_ctx_ptr_t                                      walk_q;
  hg_ctx_ptr_t                                      read_q;
  hg_ctx_ptr_t                                      rel_q;
  hg_ctx_ptr_t                                      out_q;

  hg_cell_t       [ CONTEXTS-1:0]                   ctx_handle_q;
  hg_len_t        [ CONTEXTS-1:0]                   ctx_length_q;
  logic           [ CONTEXTS-1:0][FRAME_BEAT_W-1:0] ctx_last_beat_q;
  logic           [ CONTEXTS-1:0][             1:0] ctx_tail_words_q;
  logic           [ CONTEXTS-1:0][             2:0] ctx_tail_bytes_q;
  hg_cell_count_t [ CONTEXTS-1:0]                   ctx_links_q;
  hg_desc_t       [ CONTEXTS-1:0]                   ctx_desc_q;
  logic           [ CONTEXTS-1:0]                   ctx_skip_q;
  logic           [ CONTEXTS-1:0]                   ctx_discard_q;
  logic           [ CONTEXTS-1:0]                   ctx_launch_q;
  logic           [ CONTEXTS-1:0]                   ctx_desc_valid_q;
  logic           [ CONTEXTS-1:0]                   ctx_issued_q;
  logic           [ CONTEXTS-1:0]                   ctx_released_q;
  logic           [ CONTEXTS-1:0]                   ctx_sent_q;

  logic                                             tx_live;
  logic                                             ready_q;
  logic                                             accept;
  logic                                             accept_skip;
  logic                                             accept_launch;
  hg_len_t                                          accept_last_byte;
  hg_ctx_idx_t                                      alloc_idx;
  logic                                             retire;

  logic           [BACKLOG_W-1:0]                   backlog_q;
  logic                                             accept_q;

  // the backlog settles two cycles after an accept, so the cycle after one takes none
  assign alloc_idx = alloc_q[CTX_W-1:0];
  assign fetch_ready_o = ready_q && (alloc_q - retire_q) != (CTX_W + 1)'(CONTEXTS)
                      && !accept_q && backlog_q <= BACKLOG_W'(COMMIT_BYTES);
  assign accept = fetch_valid_i && fetch_ready_o;

  // A launch needs an observed tx domain. A frame fetched while the domain
  // is in reset or not yet observed is drained like any frame during a reset.
  assign accept_launch = !IS_HOST && fetch_i.launch_valid;
  assign accept_skip = fetch_i.discard || !tx_live || (accept_launch && !tx_obs_i.valid);
  assign accept_last_byte = fetch_i.length - 1'b1;

  assign retire = retire_q != alloc_q
               && ctx_released_q[retire_q[CTX_W-1:0]]
               && ctx_sent_q[retire_q[CTX_W-1:0]];

  always_ff @(posedge clk_i) begin
    if (accept) begin
      ctx_handle_q[alloc_idx]     <= fetch_i.handle;
      ctx_length_q[alloc_idx]     <= fetch_i.length;
      ctx_last_beat_q[alloc_idx]  <= accept_last_byte[HG_LEN_W-1:5];
      ctx_tail_words_q[alloc_idx] <= accept_last_byte[4:3];
      ctx_tail_bytes_q[alloc_idx] <= accept_last_byte[2:0];
      ctx_links_q[alloc_idx]      <= hg_cell_count_t'(accept_last_byte[HG_LEN_W-1:6]);
      ctx_discard_q[alloc_idx]    <= fetch_i.discard;
      ctx_launch_q[alloc_idx]     <= accept_launch && !accept_skip;
    end
    if (desc_rd_rsp_valid_i) begin
      ctx_desc_q[desc_rsp_q[CTX_W-1:0]] <= desc_rd_rsp_i;
    end
  end

  // descriptor reads
  assign desc_rd_valid_o  = desc_req_q != alloc_q;
  assign desc_rd_handle_o = ctx_handle_q[desc_req_q[CTX_W-1:0]];

  // chain walk, one link read in flight
  logic                                   walk_busy_q;
  logic                                   walk_busy_d;
  hg_cell_count_t                         walk_left_q;
  hg_cell_count_t                         walk_left_d;
  hg_cell_t                               walk_cell_q;
  hg_cell_t                               walk_cell_d;
  logic                                   link_req_q;
  logic                                   link_req_d;
  logic                                   link_wait_q;
  logic                                   link_wait_d;
  logic                                   walk_advance;

  logic                                   cell_push;
  hg_egress_cell_t                        cell_in;
  logic                                   cell_pop;
  hg_egress_cell_t                        cell_head;
  logic                                   cell_empty;
  logic                                   cell_full;
  logic            [$clog2(CELL_SLOTS):0] cell_count;
  logic                                   cell_room;
  hg_ctx_idx_t                            walk_idx;

  assign walk_idx = walk_q[CTX_W-1:0];
  assign cell_room = cell_count < ($clog2(CELL_SLOTS) + 1)'(CELL_SLOTS);

  // the walker pushes nothing while its read waits, so this stays high once raised
  assign link_rd_valid_o = link_req_q && cell_room;
  assign link_rd_cell_o = walk_cell_q;

  always_comb begin
    walk_busy_d  = walk_busy_q;
    walk_left_d  = walk_left_q;
    walk_cell_d  = walk_cell_q;
    link_req_d   = link_req_q;
    link_wait_d  = link_wait_q;
    walk_advance = 1'b0;
    cell_push    = 1'b0;
    cell_in      = '0;

    if (link_rd_valid_o && link_rd_ready_i) begin
      link_req_d  = 1'b0;
      link_wait_d = 1'b1;
    end

    if (link_rd_rsp_valid_i) begin
      link_wait_d    = 1'b0;
      cell_push      = 1'b1;
      cell_in.addr   = link_rd_next_i;
      cell_in.broken = link_rd_broken_i;
      if (link_rd_broken_i || walk_left_q == hg_cell_count_t'(1)) begin
        walk_busy_d  = 1'b0;
        walk_advance = 1'b1;
      end else begin
        walk_left_d = walk_left_q - 1'b1;
        walk_cell_d = link_rd_next_i;
        link_req_d  = 1'b1;
      end
    end else if (!walk_busy_q && walk_q != alloc_q) begin
      if (ctx_skip_q[walk_idx]) begin
        walk_advance = 1'b1;
      end else if (cell_room) begin
        cell_push    = 1'b1;
        cell_in.addr = ctx_handle_q[walk_idx];
        if (ctx_links_q[walk_idx] == '0) begin
          walk_advance = 1'b1;
        end else begin
          walk_busy_d = 1'b1;
          walk_left_d = ctx_links_q[walk_idx];
          walk_cell_d = ctx_handle_q[walk_idx];
          link_req_d  = 1'b1;
        end
      end
    end
  end

  hg_egress_fifo #(
      .T    (hg_egress_cell_t),
      .DEPTH(CELL_SLOTS)
  ) u_cells (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (cell_push),
      .data_i (cell_in),
      .pop_i  (cell_pop),
      .data_o (cell_head),
      .empty_o(cell_empty),
      .full_o (cell_full),
      .count_o(cell_count)
  );

  // beat reads
  logic            [FRAME_BEAT_W-1:0] read_beat_q;
  hg_ctx_idx_t                        read_idx;
  logic                               read_frame;
  logic                               read_last;
  logic                               read_issue;
  logic                               read_abort;
  logic                               read_skip;
  logic                               read_done;

  logic                               tag_push;
  hg_egress_tag_t                     tag_in;
  logic                               tag_pop;
  hg_egress_tag_t                     tag_head;
  logic                               tag_empty;
  logic                               tag_full;
  logic            [ $clog2(BEATS):0] tag_count;

  logic                               pending_pop;
  hg_ctx_idx_t                        pending_head;
  logic                               pending_empty;
  logic                               pending_full;
  logic            [ $clog2(BEATS):0] pending_count;

  logic                               beat_pop;
  hg_egress_beat_t                    beat_in;
  hg_egress_beat_t                    beat_head;
  logic                               beat_empty;
  logic                               beat_full;
  logic            [ $clog2(BEATS):0] beat_count;

  assign read_idx          = read_q[CTX_W-1:0];
  assign read_frame        = read_q != alloc_q && !ctx_skip_q[read_idx];
  assign read_skip         = read_q != alloc_q && ctx_skip_q[read_idx];
  assign read_last         = read_beat_q == ctx_last_beat_q[read_idx];

  // a tag slot is taken when a read is issued, so every response has a place
  assign data_rd_valid_o   = read_frame && !cell_empty && !cell_head.broken && !tag_full;
  assign data_rd_addr_o    = {cell_head.addr, read_beat_q[0]};
  assign read_issue        = data_rd_valid_o && data_rd_ready_i;
  assign read_abort        = read_frame && !cell_empty && cell_head.broken && !tag_full;
  assign read_done         = (read_issue && read_last) || read_abort;

  assign cell_pop          = (read_issue && (read_beat_q[0] || read_last)) || read_abort;

  assign tag_push          = read_issue || read_abort;
  assign tag_in.first      = read_beat_q == '0;
  assign tag_in.last       = read_last || read_abort;
  assign tag_in.broken     = read_abort;
  assign tag_in.words      = read_last ? ctx_tail_words_q[read_idx] : 2'd3;
  assign tag_in.last_bytes = ctx_tail_bytes_q[read_idx];

  hg_egress_fifo #(
      .T    (hg_egress_tag_t),
      .DEPTH(BEATS)
  ) u_tags (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (tag_push),
      .data_i (tag_in),
      .pop_i  (tag_pop),
      .data_o (tag_head),
      .empty_o(tag_empty),
      .full_o (tag_full),
      .count_o(tag_count)
  );

  // frame of every read still in flight, for the release check
  assign pending_pop = data_rd_rsp_valid_i;

  hg_egress_fifo #(
      .T    (hg_ctx_idx_t),
      .DEPTH(BEATS)
  ) u_pending (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (read_issue),
      .data_i (read_idx),
      .pop_i  (pending_pop),
      .data_o (pending_head),
      .empty_o(pending_empty),
      .full_o (pending_full),
      .count_o(pending_count)
  );

  assign beat_in.error = data_rd_error_i;
  assign beat_in.data  = data_rd_data_i;

  hg_egress_fifo #(
      .T         (hg_egress_beat_t),
      .DEPTH     (BEATS),
      .RESET_DATA(1'b0)
  ) u_beats (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (data_rd_rsp_valid_i),
      .data_i (beat_in),
      .pop_i  (beat_pop),
      .data_o (beat_head),
      .empty_o(beat_empty),
      .full_o (beat_full),
      .count_o(beat_count)
  );

  // releases, once the descriptor is in and the last read has returned
  hg_ctx_idx_t rel_idx;
  logic        rel_frame;
  logic        rel_load;
  logic        release_valid_q;
  hg_release_t release_q;

  assign rel_idx = rel_q[CTX_W-1:0];
  assign rel_frame = rel_q != alloc_q
                  && ctx_desc_valid_q[rel_idx]
                  && ctx_issued_q[rel_idx]
                  && (pending_empty || pending_head != rel_idx);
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
    logic   launch_req_q;
    hg_ns_t launch_ns_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        launch_req_q <= 1'b0;
      end else begin
        launch_req_q <= accept && accept_launch && !accept_skip;
      end
    end

    always_ff @(posedge clk_i) begin
      if (accept) launch_ns_q <= fetch_i.launch_ns;
    end

    hg_launch_to_tx u_launch (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .valid_i    (launch_req_q),
        .launch_ns_i(launch_ns_q),
        .tx_obs_i   (tx_obs_i),
        .valid_o    (stamp_valid),
        .launch_o   (stamp_in)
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

  // word output
  hg_egress_out_e                    out_state_q;
  hg_egress_out_e                    out_state_d;
  logic                              out_sof_q;
  logic                              out_sof_d;
  logic           [             1:0] out_sel_q;
  logic           [             1:0] out_sel_d;
  hg_ctx_idx_t                       out_idx;
  logic                              out_frame;
  logic                              out_start_ok;
  logic                              out_done;
  logic                              out_beat_ok;
  logic                              out_load;
  hg_tx_word_t                       out_word;
  hg_eg_kind_e                       out_kind;
  logic                              out_pcp;
  logic                              out_tagged;

  logic                              tx_valid_q;
  hg_tx_word_t                       tx_word_q;
  logic           [            15:0] tx_user_q;
  hg_eg_kind_e                       tx_kind_q;
  hg_len_t                           tx_length_q;
  logic                              tx_push;
  logic                              tx_cut;
  logic                              load_ok;

  logic                              event_push;
  hg_eg_event_t                      event_in;
  logic                              event_empty;
  logic                              event_full;
  logic           [$clog2(EVENTS):0] event_count;
  logic                              tx_eof_held;
  logic                              event_reg;
  logic                              event_frame;
  hg_eg_kind_e                       event_frame_kind;
  logic                              event_late;
  logic                              frame_end;
  hg_eg_kind_e                       end_kind;
  hg_len_t                           end_length;
  logic                              end_room;
  logic           [      LATE_W-1:0] late_q;

  assign out_idx      = out_q[CTX_W-1:0];
  assign out_frame    = out_q != alloc_q;
  assign out_start_ok = ctx_desc_valid_q[out_idx] && (!ctx_launch_q[out_idx] || !stamp_empty);
  assign out_beat_ok  = !tag_empty && (tag_head.broken || !beat_empty);

  assign tx_push      = tx_valid_o && tx_ready_i;
  assign tx_cut       = tx_valid_q && !tx_live;
  assign load_ok      = tx_live && (!tx_valid_q || tx_ready_i);

  // An end-of-frame word holds a place for its frame end from the cycle it is
  // loaded, so the end can be written when the word is pushed or cut in
  // reset. Frames that end without a word wait for it, to keep the ends in
  // frame order.
  assign tx_eof_held  = tx_valid_q && tx_word_q.eof;
  assign event_reg    = tx_valid_q && tx_word_q.eof && (tx_push || tx_cut);
  assign frame_end    = event_reg || event_frame;

  // outer tag and PCP rewrite on word 1 (frame bytes 8 to 15)
  logic [63:0] beat_word;

  assign beat_word = beat_head.data[{out_sel_q, 6'd0}+:64];
  assign out_tagged = (beat_word[39:32] == 8'h81 && beat_word[47:40] == 8'h00)
                   || (beat_word[39:32] == 8'h88 && beat_word[47:40] == 8'hA8);
  assign out_pcp    = tag_head.first && out_sel_q == 2'd1 && ctx_desc_q[out_idx].pcp_rewrite && out_tagged;

  always_comb begin
    out_state_d           = out_state_q;
    out_sof_d             = out_sof_q;
    out_sel_d             = out_sel_q;
    out_done              = 1'b0;
    out_load              = 1'b0;
    out_word              = '0;
    out_kind              = HG_EG_SENT;
    tag_pop               = 1'b0;
    beat_pop              = 1'b0;
    stamp_pop             = 1'b0;
    event_frame           = 1'b0;
    event_frame_kind      = HG_EG_RESET_DROP;

    out_word.sof          = out_sof_q;
    out_word.launch_valid = out_sof_q && ctx_launch_q[out_idx];
    out_word.launch       = out_word.launch_valid ? stamp_head : '0;

    case (out_state_q)
      OUT_SEND: begin
        if (!out_frame) begin
          out_state_d = OUT_SEND;
        end else if (ctx_skip_q[out_idx]) begin
          if (!tx_eof_held && end_room) begin
            event_frame      = 1'b1;
            event_frame_kind = ctx_discard_q[out_idx] ? HG_EG_TT_LATE : HG_EG_RESET_DROP;
            out_done         = 1'b1;
          end
        end else if (!tx_live) begin
          out_state_d = OUT_DROP;
        end else if ((!out_sof_q || out_start_ok) && out_beat_ok && load_ok) begin
          if (tag_head.broken || beat_head.error) begin
            // the frame ends here with no further data
            if (end_room) begin
              out_load       = 1'b1;
              out_word.eof   = 1'b1;
              out_word.error = 1'b1;
              out_kind       = HG_EG_ECC_ABORT;
              stamp_pop      = out_word.launch_valid;
              tag_pop        = 1'b1;
              beat_pop       = !tag_head.broken;
              out_sof_d      = 1'b0;
              out_sel_d      = '0;
              if (tag_head.last) begin
                out_done = 1'b1;
              end else begin
                out_state_d = OUT_FLUSH;
              end
            end
          end else begin
            out_word.eof        = tag_head.last && out_sel_q == tag_head.words;
            out_word.last_bytes = out_word.eof ? tag_head.last_bytes : 3'd7;
            out_word.data       = beat_word;
            if (out_pcp) out_word.data[55:53] = ctx_desc_q[out_idx].pcp;
            if (!out_word.eof || end_room) begin
              out_load  = 1'b1;
              stamp_pop = out_word.launch_valid;
              out_sof_d = 1'b0;
              if (out_sel_q == tag_head.words) begin
                tag_pop   = 1'b1;
                beat_pop  = 1'b1;
                out_sel_d = '0;
              end else begin
                out_sel_d = out_sel_q + 1'b1;
              end
              out_done = out_word.eof;
            end
          end
        end
      end

      OUT_FLUSH: begin
        if (out_beat_ok) begin
          tag_pop  = 1'b1;
          beat_pop = !tag_head.broken;
          out_done = tag_head.last;
        end
      end

      OUT_DROP: begin
        if (out_beat_ok) begin
          if (!tag_head.last) begin
            tag_pop  = 1'b1;
            beat_pop = !tag_head.broken;
          end else if (!tx_eof_held && end_room && (!out_word.launch_valid || !stamp_empty)) begin
            tag_pop     = 1'b1;
            beat_pop    = !tag_head.broken;
            stamp_pop   = out_word.launch_valid;
            event_frame = 1'b1;
            out_done    = 1'b1;
          end
        end
      end

      default: begin
        out_state_d = OUT_SEND;
      end
    endcase

    if (out_done) begin
      out_state_d = OUT_SEND;
      out_sof_d   = 1'b1;
      out_sel_d   = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_valid_q  <= 1'b0;
      tx_word_q   <= '0;
      tx_user_q   <= '0;
      tx_kind_q   <= HG_EG_SENT;
      tx_length_q <= '0;
    end else if (out_load) begin
      tx_valid_q  <= 1'b1;
      tx_word_q   <= out_word;
      tx_user_q   <= {ctx_desc_q[out_idx].in_port, ctx_desc_q[out_idx].stream};
      tx_kind_q   <= out_kind;
      tx_length_q <= ctx_length_q[out_idx];
    end else if (tx_push || tx_cut) begin
      tx_valid_q <= 1'b0;
    end
  end

  // nothing reaches a transmitter or FIFO that is in reset
  assign tx_valid_o = tx_valid_q && tx_live;
  assign tx_word_o  = tx_word_q;
  assign tx_user_o  = IS_HOST ? tx_user_q : '0;

  // frame ends
  always_comb begin
    end_kind   = event_frame_kind;
    end_length = ctx_length_q[out_idx];
    if (event_reg) begin
      end_kind   = tx_cut ? HG_EG_RESET_DROP : tx_kind_q;
      end_length = tx_length_q;
    end
  end

  // The host port never drops a frame and counts it when it is pushed. A MAC
  // port counts a pushed frame when the transmitter reports its end on the
  // wire, or as RESET_DROP when the transmit FIFO goes inactive before that.
  if (IS_HOST) begin : g_host_ends
    logic unused_sent;

    assign tx_live         = tx_active_i;
    assign end_room        = 32'(event_count) + 32'(tx_eof_held) < EVENTS;
    assign event_late      = !frame_end && !(out_load && out_word.eof) && end_room && late_q != '0;
    assign event_push      = frame_end || event_late;
    assign event_in.port   = PORT;
    assign event_in.kind   = frame_end ? end_kind : HG_EG_LATE_LAUNCH;
    assign event_in.length = frame_end ? end_length : '0;
    assign unused_sent     = tx_sent_i;
  end else begin : g_mac_ends
    logic        [$clog2(OUTSTANDING):0] ends_count;
    logic                                ends_valid;
    logic                                ends_ready;
    hg_eg_kind_e                         ends_kind;
    hg_len_t                             ends_length;
    logic                                unused_count;

    hg_egress_outstanding #(
        .FRAMES(OUTSTANDING)
    ) u_outstanding (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .tx_active_i   (tx_active_i),
        .tx_sent_i     (tx_sent_i),
        .live_o        (tx_live),
        .push_i        (frame_end),
        .push_wait_i   (event_reg && !tx_cut),
        .push_kind_i   (end_kind),
        .push_length_i (end_length),
        .count_o       (ends_count),
        .event_valid_o (ends_valid),
        .event_ready_i (ends_ready),
        .event_kind_o  (ends_kind),
        .event_length_o(ends_length)
    );

    assign end_room        = 32'(ends_count) + 32'(tx_eof_held) < OUTSTANDING;
    assign ends_ready      = !event_full;
    assign event_late      = !ends_valid && !event_full && late_q != '0;
    assign event_push      = (ends_valid && !event_full) || event_late;
    assign event_in.port   = PORT;
    assign event_in.kind   = ends_valid ? ends_kind : HG_EG_LATE_LAUNCH;
    assign event_in.length = ends_valid ? ends_length : '0;
    assign unused_count    = ^event_count;
  end

  hg_egress_fifo #(
      .T    (hg_eg_event_t),
      .DEPTH(EVENTS)
  ) u_events (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (event_push),
      .data_i (event_in),
      .pop_i  (eg_event_valid_o && eg_event_ready_i),
      .data_o (eg_event_o),
      .empty_o(event_empty),
      .full_o (event_full),
      .count_o(event_count)
  );

  assign eg_event_valid_o = !event_empty;

  // backlog of fetched frames, counted from accept until the transmitter can start them
  logic [ CONTEXTS-1:0] counted_q;
  logic                 tx_counted_q;
  logic                 tx_launch_q;
  logic [          4:0] push_words_q;
  logic                 handoff;
  logic                 push_sub_valid;
  logic                 end_sub_valid;
  logic [BACKLOG_W-1:0] accept_bytes;
  logic [BACKLOG_W-1:0] push_bytes;
  logic [BACKLOG_W-1:0] end_bytes;
  logic [BACKLOG_W-1:0] held_q;
  logic [BACKLOG_W-1:0] wire_ahead;

  function automatic logic [BACKLOG_W-1:0] frame_bytes(hg_len_t length);
    return BACKLOG_W'(length) + BACKLOG_W'(FRAME_OVERHEAD);
  endfunction

  assign handoff = tx_push && tx_counted_q
                && (tx_word_q.eof || push_words_q >= 5'(START_WORDS - 1));
  assign push_sub_valid = tx_counted_q && (handoff || !tx_live);
  assign end_sub_valid = event_frame && counted_q[out_idx];
  assign accept_bytes = accept && !accept_skip ? frame_bytes(fetch_i.length) : '0;
  assign push_bytes = push_sub_valid ? frame_bytes(tx_length_q) : '0;
  assign end_bytes = end_sub_valid ? frame_bytes(ctx_length_q[out_idx]) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counted_q    <= '0;
      tx_counted_q <= 1'b0;
      tx_launch_q  <= 1'b0;
      push_words_q <= '0;
      held_q       <= '0;
      backlog_q    <= '0;
      accept_q     <= 1'b0;
    end else begin
      // the count moves with the first word into the transmit register
      if (push_sub_valid) tx_counted_q <= 1'b0;
      if (out_load && out_word.sof) begin
        tx_counted_q       <= counted_q[out_idx];
        tx_launch_q        <= ctx_launch_q[out_idx];
        counted_q[out_idx] <= 1'b0;
      end
      if (event_frame) counted_q[out_idx] <= 1'b0;
      if (accept) counted_q[alloc_idx] <= !accept_skip;

      if ((tx_push && tx_word_q.eof) || tx_cut) begin
        push_words_q <= '0;
      end else if (tx_push && push_words_q != 5'(START_WORDS)) begin
        push_words_q <= push_words_q + 1'b1;
      end

      held_q    <= held_q + accept_bytes - push_bytes - end_bytes;
      backlog_q <= held_q + wire_ahead;
      accept_q  <= accept;
    end
  end

  if (IS_HOST) begin : g_no_wire
    logic unused_launch;

    assign wire_ahead    = '0;
    assign unused_launch = tx_launch_q;
  end else begin : g_wire
    hg_egress_wire #(
        .SLOTS    (2 * OUTSTANDING),
        .BACKLOG_W(BACKLOG_W),
        .OVERHEAD (FRAME_OVERHEAD)
    ) u_wire (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .live_i   (tx_live),
        .handoff_i(handoff),
        .length_i (tx_length_q),
        .launch_i (tx_launch_q),
        .sent_i   (tx_sent_i),
        .ahead_o  (wire_ahead)
    );
  end

  // a frame in the transmit register may have given its context back already
  `HG_INVARIANT(a_held_bound, clk_i, rst_ni,
                32'(held_q) <= (CONTEXTS + 1) * (HG_MAX_FRAME + FRAME_OVERHEAD))
  `HG_INVARIANT(a_held_no_underflow, clk_i, rst_ni, 32'(push_bytes) + 32'(end_bytes) <= 32'(held_q))

  // control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q          <= 1'b0;
      alloc_q          <= '0;
      retire_q         <= '0;
      desc_req_q       <= '0;
      desc_rsp_q       <= '0;
      walk_q           <= '0;
      read_q           <= '0;
      rel_q            <= '0;
      out_q            <= '0;
      ctx_skip_q       <= '0;
      ctx_desc_valid_q <= '0;
      ctx_issued_q     <= '0;
      ctx_released_q   <= '0;
      ctx_sent_q       <= '0;
      walk_busy_q      <= 1'b0;
      walk_left_q      <= '0;
      walk_cell_q      <= '0;
      link_req_q       <= 1'b0;
      link_wait_q      <= 1'b0;
      read_beat_q      <= '0;
      out_state_q      <= OUT_SEND;
      out_sof_q        <= 1'b1;
      out_sel_q        <= '0;
      late_q           <= '0;
    end else begin
      ready_q <= 1'b1;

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

      walk_busy_q <= walk_busy_d;
      walk_left_q <= walk_left_d;
      walk_cell_q <= walk_cell_d;
      link_req_q  <= link_req_d;
      link_wait_q <= link_wait_d;
      if (walk_advance) walk_q <= walk_q + 1'b1;

      if (read_skip) begin
        read_q <= read_q + 1'b1;
      end else if (read_done) begin
        read_q                 <= read_q + 1'b1;
        read_beat_q            <= '0;
        ctx_issued_q[read_idx] <= 1'b1;
      end else if (read_issue) begin
        read_beat_q <= read_beat_q + 1'b1;
      end

      if (rel_load) begin
        rel_q                   <= rel_q + 1'b1;
        ctx_released_q[rel_idx] <= 1'b1;
      end

      out_state_q <= out_state_d;
      out_sof_q   <= out_sof_d;
      out_sel_q   <= out_sel_d;
      if (out_done) begin
        out_q               <= out_q + 1'b1;
        ctx_sent_q[out_idx] <= 1'b1;
      end

      late_q <= late_q + LATE_W'(tx_late_i) - LATE_W'(event_late);
    end
  end

  // handshakes
  `HG_ASSERT(a_desc_held, clk_i, rst_ni,
             desc_rd_valid_o && !desc_rd_ready_i |=> desc_rd_valid_o && $stable(desc_rd_handle_o))
  `HG_ASSERT(a_link_held, clk_i, rst_ni,
             link_rd_valid_o && !link_rd_ready_i |=> link_rd_valid_o && $stable(link_rd_cell_o))
  `HG_ASSERT(a_data_held, clk_i, rst_ni,
             data_rd_valid_o && !data_rd_ready_i |=> data_rd_valid_o && $stable(data_rd_addr_o))
  `HG_ASSERT(a_release_held, clk_i, rst_ni,
             release_valid_o && !release_ready_i |=> release_valid_o && $stable(release_o))
  `HG_ASSERT(a_tx_held, clk_i, rst_ni,
             tx_valid_o && !tx_ready_i |=> !tx_live || (tx_valid_o && $stable(tx_word_o)))
  `HG_ASSERT(a_event_held, clk_i, rst_ni,
             eg_event_valid_o && !eg_event_ready_i |=> eg_event_valid_o && $stable(eg_event_o))

  // responses only for requests in flight
  `HG_INVARIANT(a_desc_rsp_expected, clk_i, rst_ni,
                !desc_rd_rsp_valid_i || desc_rsp_q != desc_req_q)
  `HG_INVARIANT(a_link_rsp_expected, clk_i, rst_ni, !link_rd_rsp_valid_i || link_wait_q)
  `HG_INVARIANT(a_data_rsp_expected, clk_i, rst_ni, !data_rd_rsp_valid_i || !pending_empty)
  `HG_INVARIANT(a_fetch_length, clk_i, rst_ni, !accept || fetch_i.length != '0)

  // credits
  `HG_INVARIANT(a_cell_credit, clk_i, rst_ni, !link_rd_rsp_valid_i || !cell_full)
  `HG_INVARIANT(a_beat_credit, clk_i, rst_ni, beat_count <= tag_count)
  `HG_INVARIANT(a_beat_room, clk_i, rst_ni, !data_rd_rsp_valid_i || !beat_full)
  `HG_INVARIANT(a_pending_credit, clk_i, rst_ni, pending_count <= tag_count)
  `HG_INVARIANT(a_pending_room, clk_i, rst_ni, !read_issue || !pending_full)
  `HG_INVARIANT(a_stamp_credit, clk_i, rst_ni, !stamp_valid || !stamp_full)
  `HG_INVARIANT(a_stamp_frames, clk_i, rst_ni, stamp_count <= alloc_q - retire_q)
  `HG_INVARIANT(a_event_credit, clk_i, rst_ni, !event_push || !event_full)
  `HG_INVARIANT(a_late_no_overflow, clk_i, rst_ni, !tx_late_i || late_q != '1)
  `HG_INVARIANT(a_contexts, clk_i, rst_ni, (alloc_q - retire_q) <= (CTX_W + 1)'(CONTEXTS))
  `HG_INVARIANT(
      a_ctx_order, clk_i, rst_ni,
      (rel_q - retire_q) <= (alloc_q - retire_q) && (out_q - retire_q) <= (alloc_q - retire_q))

`ifndef SYNTHESIS
  // fetch latency budget: an idle port offers the first word within 48 cycles
  logic       latency_run_q;
  logic [7:0] latency_q;
  logic       latency_start;

  assign latency_start = accept && !accept_skip && alloc_q == retire_q && !tx_valid_q;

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
