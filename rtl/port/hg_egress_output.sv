module hg_egress_output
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

    // frame at the output pointer
    input  hg_egress_ptr_t alloc_i,
    output hg_egress_ptr_t out_o,
    output logic           done_o,
    input  logic           skip_i,
    input  logic           discard_i,
    input  hg_eg_kind_e    discard_kind_i,
    input  logic           launch_i,
    input  logic           desc_valid_i,
    // only the ingress port, stream and sync flag are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  hg_desc_t       desc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  hg_len_t        length_i,

    input  hg_stamp_t stamp_i,
    input  logic      stamp_empty_i,
    output logic      stamp_pop_o,

    input  hg_egress_tag_t  tag_i,
    input  logic            tag_empty_i,
    output logic            tag_pop_o,
    input  hg_egress_beat_t beat_i,
    input  logic            beat_empty_i,
    output logic            beat_pop_o,

    // editor
    input  logic        sum_valid_i,
    output logic        sum_pop_o,
    output logic [63:0] edit_word_o,
    output logic        edit_header_o,
    output logic [ 2:0] edit_index_o,
    output logic        edit_o,
    input  logic [63:0] edit_word_i,
    input  logic        edit_hold_i,

    output logic               tx_valid_o,
    input  logic               tx_ready_i,
    output hg_tx_word_t        tx_word_o,
    output logic        [15:0] tx_user_o,
    input  logic               tx_active_i,
    input  logic               tx_late_i,
    input  logic               tx_sent_i,
    input  logic               tx_underrun_i,
    input  logic               tx_sync_late_i,

    // transmit register, for the backlog
    output logic    tx_live_o,
    output logic    tx_held_o,
    output logic    first_load_o,
    output logic    frame_event_o,
    output logic    tx_push_o,
    output logic    tx_cut_o,
    output logic    tx_eof_o,
    output hg_len_t tx_length_o,

    output logic         eg_event_valid_o,
    input  logic         eg_event_ready_i,
    output hg_eg_event_t eg_event_o
);

  `include "hg_assert.svh"

  localparam int unsigned EVENTS = 4;
  localparam int unsigned OUTSTANDING = 16;
  localparam int unsigned LATE_W = 4;

  hg_egress_ptr_t                     out_q;
  hg_egress_out_e                     out_state_q;
  hg_egress_out_e                     out_state_d;
  logic                               out_sof_q;
  logic                               out_sof_d;
  logic            [             1:0] out_sel_q;
  logic            [             1:0] out_sel_d;
  logic                               out_frame;
  logic                               out_start_ok;
  logic                               out_done;
  logic                               out_beat_ok;
  logic                               out_load;
  hg_tx_word_t                        out_word;
  hg_eg_kind_e                        out_kind;

  hg_egress_tag_t                     tag_head;
  logic                               tag_empty;
  logic                               tag_pop;
  hg_egress_beat_t                    beat_head;
  logic                               beat_empty;
  logic                               beat_pop;
  hg_stamp_t                          stamp_head;
  logic                               stamp_empty;
  logic                               stamp_pop;

  logic                               tx_valid_q;
  hg_tx_word_t                        tx_word_q;
  logic            [            15:0] tx_user_q;
  hg_eg_kind_e                        tx_kind_q;
  hg_len_t                            tx_length_q;
  logic                               tx_push;
  logic                               tx_cut;
  logic                               tx_live;
  logic                               load_ok;

  logic                               event_push;
  hg_eg_event_t                       event_in;
  logic                               event_empty;
  logic                               event_full;
  logic            [$clog2(EVENTS):0] event_count;
  logic                               tx_eof_held;
  logic                               event_reg;
  logic                               event_frame;
  hg_eg_kind_e                        event_frame_kind;
  logic                               event_late;
  logic                               frame_end;
  hg_eg_kind_e                        end_kind;
  hg_len_t                            end_length;
  logic                               end_room;
  logic            [      LATE_W-1:0] late_q;

  // The last tag of a frame stays hidden until the frame's corrected field
  // is in, so the field is popped with the frame in every way it can end.
  assign tag_head     = tag_i;
  assign tag_empty    = tag_empty_i || (tag_i.last && !sum_valid_i);
  assign beat_head    = beat_i;
  assign beat_empty   = beat_empty_i;
  assign stamp_head   = stamp_i;
  assign stamp_empty  = stamp_empty_i;
  assign tag_pop_o    = tag_pop;
  assign beat_pop_o   = beat_pop;
  assign stamp_pop_o  = stamp_pop;

  assign out_o        = out_q;
  assign done_o       = out_done;
  assign sum_pop_o    = out_done && !skip_i;
  assign out_frame    = out_q != alloc_i;
  assign out_start_ok = desc_valid_i && (!launch_i || !stamp_empty);
  assign out_beat_ok  = !tag_empty && (tag_head.broken || !beat_empty);

  assign tx_push      = tx_valid_o && tx_ready_i;
  assign tx_cut       = tx_valid_q && !tx_live;
  assign load_ok      = tx_live && (!tx_valid_q || tx_ready_i) && !edit_hold_i;

  // An end-of-frame word holds a place for its frame end from the cycle it is
  // loaded, so the end can be written when the word is pushed or cut in
  // reset. Frames that end without a word wait for it, to keep the ends in
  // frame order.
  assign tx_eof_held  = tx_valid_q && tx_word_q.eof;
  assign event_reg    = tx_valid_q && tx_word_q.eof && (tx_push || tx_cut);
  assign frame_end    = event_reg || event_frame;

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
    out_word.launch_valid = out_sof_q && launch_i;
    out_word.launch       = out_word.launch_valid ? stamp_head : '0;
    out_word.sync         = out_word.launch_valid && desc_i.is_sync;

    case (out_state_q)
      HG_OUT_SEND: begin
        if (!out_frame) begin
          out_state_d = HG_OUT_SEND;
        end else if (skip_i) begin
          if (!tx_eof_held && end_room) begin
            event_frame      = 1'b1;
            event_frame_kind = discard_i ? discard_kind_i : HG_EG_RESET_DROP;
            out_done         = 1'b1;
          end
        end else if (!tx_live) begin
          out_state_d = HG_OUT_DROP;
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
                out_state_d = HG_OUT_FLUSH;
              end
            end
          end else begin
            out_word.eof        = tag_head.last && out_sel_q == tag_head.words;
            out_word.last_bytes = out_word.eof ? tag_head.last_bytes : 3'd7;
            out_word.data       = edit_word_i;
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

      HG_OUT_FLUSH: begin
        if (out_beat_ok) begin
          tag_pop  = 1'b1;
          beat_pop = !tag_head.broken;
          out_done = tag_head.last;
        end
      end

      HG_OUT_DROP: begin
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
        out_state_d = HG_OUT_SEND;
      end
    endcase

    if (out_done) begin
      out_state_d = HG_OUT_SEND;
      out_sof_d   = 1'b1;
      out_sel_d   = '0;
    end
  end

  // word to the editor
  assign edit_word_o   = beat_head.data[{out_sel_q, 6'd0}+:64];
  assign edit_header_o = tag_head.first || tag_head.second;
  assign edit_index_o  = {tag_head.second, out_sel_q};
  assign edit_o        = launch_i && desc_i.is_sync;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q       <= '0;
      out_state_q <= HG_OUT_SEND;
      out_sof_q   <= 1'b1;
      out_sel_q   <= '0;
      late_q      <= '0;
    end else begin
      out_state_q <= out_state_d;
      out_sof_q   <= out_sof_d;
      out_sel_q   <= out_sel_d;
      if (out_done) out_q <= out_q + 1'b1;
      late_q <= late_q + LATE_W'(tx_late_i) - LATE_W'(event_late);
    end
  end

  // transmit register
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
      tx_user_q   <= {desc_i.in_port, desc_i.stream};
      tx_kind_q   <= out_kind;
      tx_length_q <= length_i;
    end else if (tx_push || tx_cut) begin
      tx_valid_q <= 1'b0;
    end
  end

  // nothing reaches a transmitter or FIFO that is in reset
  assign tx_valid_o    = tx_valid_q && tx_live;
  assign tx_word_o     = tx_word_q;
  assign tx_user_o     = IS_HOST ? tx_user_q : '0;

  assign tx_live_o     = tx_live;
  assign tx_held_o     = tx_valid_q;
  assign first_load_o  = out_load && out_word.sof;
  assign frame_event_o = event_frame;
  assign tx_push_o     = tx_push;
  assign tx_cut_o      = tx_cut;
  assign tx_eof_o      = tx_word_q.eof;
  assign tx_length_o   = tx_length_q;

  // frame ends
  always_comb begin
    end_kind   = event_frame_kind;
    end_length = length_i;
    if (event_reg) begin
      end_kind   = tx_cut ? HG_EG_RESET_DROP : tx_kind_q;
      end_length = tx_length_q;
    end
  end

  // The host port never drops a frame and counts it when it is pushed. A MAC
  // port counts a pushed frame when the transmitter reports its end on the
  // wire, or as RESET_DROP when the transmit FIFO goes inactive before that.
  if (IS_HOST) begin : g_host_ends
    logic unused_reports;

    assign tx_live         = tx_active_i;
    assign end_room        = 32'(event_count) + 32'(tx_eof_held) < EVENTS;
    assign event_late      = !frame_end && !(out_load && out_word.eof) && end_room && late_q != '0;
    assign event_push      = frame_end || event_late;
    assign event_in.port   = PORT;
    assign event_in.kind   = frame_end ? end_kind : HG_EG_LATE_LAUNCH;
    assign event_in.length = frame_end ? end_length : '0;
    assign unused_reports  = tx_sent_i ^ tx_underrun_i ^ tx_sync_late_i;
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
        .tx_underrun_i (tx_underrun_i),
        .tx_sync_late_i(tx_sync_late_i),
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

  `HG_ASSERT(a_tx_held, clk_i, rst_ni,
             tx_valid_o && !tx_ready_i |=> !tx_live || (tx_valid_o && $stable(tx_word_o)))
  `HG_ASSERT(a_event_held, clk_i, rst_ni,
             eg_event_valid_o && !eg_event_ready_i |=> eg_event_valid_o && $stable(eg_event_o))
  `HG_INVARIANT(a_stamp_ready, clk_i, rst_ni, !stamp_pop || !stamp_empty)
  `HG_INVARIANT(a_event_credit, clk_i, rst_ni, !event_push || !event_full)
  `HG_INVARIANT(a_late_no_overflow, clk_i, rst_ni, !tx_late_i || late_q != '1)
  `HG_INVARIANT(a_done_with_sum, clk_i, rst_ni, !sum_pop_o || sum_valid_i)
  `HG_INVARIANT(
      a_discard_kind, clk_i, rst_ni,
      !(event_frame && skip_i && discard_i) || discard_kind_i == HG_EG_TT_LATE || discard_kind_i == HG_EG_SCRUBBED || discard_kind_i == HG_EG_GAP_DROP)

endmodule
