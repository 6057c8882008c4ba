module hg_ingress_input
  import hg_pkg::*;
  import hg_ingress_pkg::*;
#(
    parameter bit          IS_HOST      = 1'b0,
    parameter int unsigned WORD_COUNT_W = 12
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic    init_done_i,
    input logic    obs_valid_i,
    input hg_vid_t default_vid_i,

    input  logic        in_valid_i,
    output logic        in_ready_o,
    // the stamp is taken by the lookup unit
    /* verilator lint_off UNUSEDSIGNAL */
    input  hg_rx_word_t in_word_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        in_active_i,

    input logic staging_room_i,
    input logic request_room_i,
    input logic frame_room_i,
    input logic sync_slots_full_i,

    output logic                       start_o,
    output logic                       extend_o,
    output logic    [WORD_COUNT_W-1:0] word_index_o,
    output hg_len_t                    length_next_o,
    output logic                       open_o,

    output logic             push_o,
    output hg_ingress_beat_t push_beat_o,
    output logic             finish_o,
    output hg_ingress_info_t finish_info_o,

    output logic                request_o,
    output hg_ingress_request_t request_data_o
);

  `include "hg_assert.svh"

  localparam int unsigned WORDS_PER_BEAT = HG_BEAT_W / 64;
  localparam int unsigned SLOT_W = $clog2(WORDS_PER_BEAT + 1);
  localparam int unsigned HEADER_WORDS = (HG_HEADER_BYTES + 7) / 8;
  localparam hg_len_t MAX_STORED = hg_len_t'(HG_MAX_FRAME - HG_FCS_BYTES);

  // input state
  logic                                           in_frame_q;
  logic                                           flush_q;
  logic             [     WORD_COUNT_W-1:0]       words_q;
  logic             [   WORDS_PER_BEAT-1:0][63:0] assembly_q;
  logic             [           SLOT_W-1:0]       assembly_count_q;
  logic                                           assembly_sof_q;
  logic             [HG_HEADER_BYTES*8-1:0]       header_q;
  logic                                           header_sent_q;
  hg_len_t                                        length_q;
  hg_rx_status_e                                  flush_status_q;

  // input events
  logic                                           close_needed;
  logic                                           close;
  logic                                           flush;
  logic                                           accept;
  logic                                           start;
  logic                                           extend;
  logic                                           word_last;
  logic             [                  3:0]       word_bytes;
  hg_len_t                                        length_next;
  logic             [HG_HEADER_BYTES*8-1:0]       header_next;
  logic                                           push;
  hg_ingress_beat_t                               push_beat;
  logic                                           finish;
  hg_ingress_info_t                               finish_info;
  logic                                           request;
  hg_len_t                                        request_length;

  // A start word is held back while the frame before it is still open (it is
  // closed as truncated first), while the frame queues or the sync slots
  // are full, and until the receive domain has been observed since its reset.
  // A time jump does not hold it, because the lookup unit keeps the last
  // observation in continuous time.
  always_comb begin
    in_ready_o = init_done_i && in_active_i && !flush_q && staging_room_i
                 && ((in_frame_q && header_sent_q) || request_room_i);
    if (in_valid_i && in_word_i.sof) begin
      if (in_frame_q || !frame_room_i || sync_slots_full_i || (!IS_HOST && !obs_valid_i)) begin
        in_ready_o = 1'b0;
      end
    end
  end

  assign accept = in_valid_i && in_ready_o;
  assign start = accept && in_word_i.sof;
  assign extend = accept && !in_word_i.sof && in_frame_q;

  assign close_needed = in_frame_q && !flush_q && (!in_active_i || (in_valid_i && in_word_i.sof));
  assign close = close_needed && staging_room_i && (header_sent_q || request_room_i);
  assign flush = flush_q && staging_room_i;

  assign word_last = in_word_i.eof;
  always_comb begin
    word_bytes = 4'd8;
    if (word_last) begin
      word_bytes = in_word_i.empty ? 4'd0 : 4'(in_word_i.last_bytes) + 4'd1;
    end
  end
  assign length_next = (start ? '0 : length_q) + hg_len_t'(word_bytes);

  // header bytes 0 to 21 from the first three words
  always_comb begin
    header_next = start ? '0 : header_q;
    if (start) begin
      header_next[63:0] = in_word_i.data;
    end else if (32'(words_q) == 1) begin
      header_next[127:64] = in_word_i.data;
    end else if (32'(words_q) == 2) begin
      header_next[HG_HEADER_BYTES*8-1:128] = in_word_i.data[HG_HEADER_BYTES*8-129:0];
    end
  end

  // beat to stage, at most one per cycle
  always_comb begin
    push        = 1'b0;
    push_beat   = '0;
    finish      = 1'b0;
    finish_info = '{status: in_word_i.status, length: length_next};
    if (close || flush) begin
      push          = 1'b1;
      push_beat.sof = assembly_sof_q;
      push_beat.eof = 1'b1;
      for (int slot = 0; slot < int'(WORDS_PER_BEAT); slot++) begin
        if (slot < int'(assembly_count_q)) begin
          push_beat.data[64*slot+:64] = assembly_q[slot];
        end
      end
      finish = 1'b1;
      finish_info = '{status: close ? HG_RX_TRUNCATED : flush_status_q, length: length_q};
    end else if (extend && 32'(assembly_count_q) == WORDS_PER_BEAT) begin
      // the full beat leaves now that the frame is known to go on
      push           = 1'b1;
      push_beat.sof  = assembly_sof_q;
      push_beat.data = HG_BEAT_W'(assembly_q);
    end else if ((start || extend) && word_last) begin
      push          = 1'b1;
      push_beat.sof = start || assembly_sof_q;
      push_beat.eof = 1'b1;
      for (int slot = 0; slot < int'(WORDS_PER_BEAT); slot++) begin
        if (!start && slot < int'(assembly_count_q)) begin
          push_beat.data[64*slot+:64] = assembly_q[slot];
        end else if ((start && slot == 0) || (!start && slot == int'(assembly_count_q))) begin
          push_beat.data[64*slot+:64] = in_word_i.data;
        end
      end
      finish = 1'b1;
    end
  end

  // lookup request, once per frame at 22 bytes or at the end
  always_comb begin
    request        = 1'b0;
    request_length = length_next;
    if (close && !header_sent_q) begin
      request        = 1'b1;
      request_length = length_q;
    end else if ((start || extend) && (start || !header_sent_q)
                 && (word_last || (!start && 32'(words_q) == HEADER_WORDS - 1))) begin
      request = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frame_q       <= 1'b0;
      flush_q          <= 1'b0;
      words_q          <= '0;
      assembly_count_q <= '0;
      assembly_sof_q   <= 1'b0;
      header_sent_q    <= 1'b0;
      length_q         <= '0;
      flush_status_q   <= HG_RX_OK;
    end else begin
      if (start || extend) begin
        in_frame_q <= 1'b1;
        words_q    <= start ? WORD_COUNT_W'(1) : words_q + 1'b1;
        length_q   <= length_next;
        if (request) begin
          header_sent_q <= 1'b1;
        end else if (start) begin
          header_sent_q <= 1'b0;
        end
        if (start || 32'(assembly_count_q) == WORDS_PER_BEAT) begin
          assembly_count_q <= SLOT_W'(1);
          assembly_sof_q   <= start;
        end else begin
          assembly_count_q <= assembly_count_q + 1'b1;
        end
        if (word_last) begin
          if (!start && 32'(assembly_count_q) == WORDS_PER_BEAT) begin
            // the last word opens a beat of its own, staged next cycle
            flush_q        <= 1'b1;
            flush_status_q <= in_word_i.status;
          end else begin
            in_frame_q <= 1'b0;
          end
        end
      end
      if (close || flush) begin
        in_frame_q <= 1'b0;
        flush_q    <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start || extend) begin
      header_q <= header_next;
      if (start || 32'(assembly_count_q) == WORDS_PER_BEAT) begin
        assembly_q[0] <= in_word_i.data;
      end else begin
        assembly_q[assembly_count_q[$clog2(WORDS_PER_BEAT)-1:0]] <= in_word_i.data;
      end
    end
  end

  // request fields, captured with the header
  always_comb begin
    request_data_o.header = close ? header_q : header_next;
    request_data_o.header_bytes = (request_length > hg_len_t'(HG_HEADER_BYTES))
                                  ? 5'(HG_HEADER_BYTES) : 5'(request_length);
    request_data_o.default_vid = default_vid_i;
  end

  assign start_o       = start;
  assign extend_o      = extend;
  assign word_index_o  = start ? '0 : words_q;
  assign length_next_o = length_next;
  assign open_o        = in_frame_q || flush_q;
  assign push_o        = push;
  assign push_beat_o   = push_beat;
  assign finish_o      = finish;
  assign finish_info_o = finish_info;
  assign request_o     = request;

  `HG_ASSERT(a_request_room, clk_i, rst_ni, request |-> request_room_i)
  `HG_ASSERT_IMPLIES(a_empty_single_word, clk_i, rst_ni, accept && in_word_i.empty, start && word_last)
  `HG_ASSERT(a_frame_length, clk_i, rst_ni, (start || extend) |-> length_next <= MAX_STORED)
  `HG_INVARIANT(a_no_ready_before_init, clk_i, rst_ni, init_done_i || !in_ready_o)

endmodule
