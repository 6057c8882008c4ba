module hg_host_port
  import hg_pkg::*;
  import hg_ingress_pkg::*;
(
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic init_done_i,
    // only the low words of both times and stepped
    /* verilator lint_off UNUSEDSIGNAL */
    input hg_timebus_t timebus_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic        s_tvalid_i,
    output logic        s_tready_o,
    input  logic [63:0] s_tdata_i,
    input  logic [ 7:0] s_tkeep_i,
    input  logic        s_tlast_i,
    // only bit 0 (frame bad) has a meaning on input
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [15:0] s_tuser_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic           in_valid_o,
    input  logic           in_ready_i,
    output hg_rx_word_t    in_word_o,
    output hg_host_stamp_t in_stamp_o,

    output logic        m_tvalid_o,
    input  logic        m_tready_i,
    output logic [63:0] m_tdata_o,
    output logic [ 7:0] m_tkeep_o,
    output logic        m_tlast_o,
    output logic [16:0] m_tuser_o,

    input  logic               out_valid_i,
    output logic               out_ready_o,
    // launch tags mean nothing on the host side
    /* verilator lint_off UNUSEDSIGNAL */
    input  hg_tx_word_t        out_word_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [15:0] out_user_i
);

  `include "hg_assert.svh"

  localparam int unsigned WORD_COUNT_W = 11;
  localparam int unsigned PAD_LAST_WORD = HG_HOST_MIN_FRAME / 8;
  localparam int unsigned MAX_WORDS = (HG_MAX_FRAME - HG_FCS_BYTES + 7) / 8;
  localparam int unsigned MAX_LAST_BYTES = HG_MAX_FRAME - HG_FCS_BYTES - 8 * (MAX_WORDS - 1);

  // input side
  logic                             in_frame_q;
  logic                             pad_q;
  logic                             drop_q;
  logic                             keep_error_q;
  logic          [WORD_COUNT_W-1:0] words_q;
  hg_rx_status_e                    pad_status_q;
  logic                             word_valid_q;
  hg_rx_word_t                      word_q;

  logic                             load;
  logic                             beat;
  logic                             last_keep_good;
  logic                             keep_error;
  logic                             frame_keep_error;
  logic          [             3:0] beat_bytes;
  logic          [WORD_COUNT_W-1:0] index;
  logic          [            14:0] total_bytes;
  hg_rx_status_e                    end_status;
  logic          [            63:0] beat_data;
  logic                             emit;
  hg_rx_word_t                      emit_word;
  logic                             start_pad;
  logic                             start_drop;

  assign load             = !word_valid_q || in_ready_i;
  assign s_tready_o       = init_done_i && load && !pad_q;
  assign beat             = s_tvalid_i && s_tready_o;

  // a good last beat keeps bytes 0 to n-1, every other beat keeps all eight
  assign last_keep_good   = s_tkeep_i[0] && ((s_tkeep_i + 8'd1) & s_tkeep_i) == 8'h00;
  assign keep_error       = s_tlast_i ? !last_keep_good : (s_tkeep_i != 8'hFF);
  assign frame_keep_error = keep_error || (in_frame_q && keep_error_q);

  // a beat with a keep error is taken whole
  always_comb begin
    beat_bytes = 4'd0;
    for (int lane = 0; lane < 8; lane++) begin
      if (s_tkeep_i[lane]) begin
        beat_bytes = 4'(unsigned'(lane + 1));
      end
    end
    if (!s_tlast_i || keep_error) begin
      beat_bytes = 4'd8;
    end
  end

  always_comb begin
    for (int lane = 0; lane < 8; lane++) begin
      beat_data[8*lane+:8] = (lane < int'(beat_bytes)) ? s_tdata_i[8*lane+:8] : 8'h00;
    end
  end

  assign index       = in_frame_q ? words_q : '0;
  assign total_bytes = 15'({index, 3'b000}) + 15'(beat_bytes);
  assign end_status  = (s_tuser_i[0] || frame_keep_error) ? HG_RX_CODE : HG_RX_OK;

  always_comb begin
    emit           = 1'b0;
    start_pad      = 1'b0;
    start_drop     = 1'b0;
    emit_word      = '0;
    emit_word.sof  = !in_frame_q;
    emit_word.data = beat_data;
    if (pad_q) begin
      // zero words up to 60 bytes
      emit_word     = '0;
      emit          = load;
      emit_word.eof = 32'(words_q) == PAD_LAST_WORD;
      if (emit_word.eof) begin
        emit_word.last_bytes = 3'(HG_HOST_MIN_FRAME - 1);
        emit_word.status     = pad_status_q;
      end
    end else if (beat && !drop_q) begin
      emit = 1'b1;
      if (32'(index) == MAX_WORDS - 1 && (!s_tlast_i || 32'(beat_bytes) > MAX_LAST_BYTES)) begin
        // cut at 9,212 bytes, the rest of the frame is discarded
        emit_word.eof        = 1'b1;
        emit_word.last_bytes = 3'(MAX_LAST_BYTES - 1);
        emit_word.status     = frame_keep_error ? HG_RX_CODE : HG_RX_OVERSIZE;
        emit_word.data       = {32'h0, beat_data[31:0]};
        start_drop           = !s_tlast_i;
      end else if (s_tlast_i) begin
        if (32'(total_bytes) >= HG_HOST_MIN_FRAME || 32'(index) == PAD_LAST_WORD) begin
          emit_word.eof = 1'b1;
          emit_word.last_bytes = (32'(total_bytes) >= HG_HOST_MIN_FRAME)
                                 ? 3'(beat_bytes - 4'd1) : 3'(HG_HOST_MIN_FRAME - 1);
          emit_word.status = end_status;
        end else begin
          start_pad = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frame_q   <= 1'b0;
      pad_q        <= 1'b0;
      drop_q       <= 1'b0;
      keep_error_q <= 1'b0;
      words_q      <= '0;
      pad_status_q <= HG_RX_OK;
      word_valid_q <= 1'b0;
    end else begin
      if (emit) begin
        word_valid_q <= 1'b1;
      end else if (in_ready_i) begin
        word_valid_q <= 1'b0;
      end
      if (pad_q) begin
        if (emit) begin
          words_q <= words_q + 1'b1;
          if (emit_word.eof) begin
            pad_q      <= 1'b0;
            in_frame_q <= 1'b0;
          end
        end
      end else if (beat) begin
        if (drop_q) begin
          drop_q <= !s_tlast_i;
        end else begin
          words_q      <= index + 1'b1;
          in_frame_q   <= !emit_word.eof;
          drop_q       <= start_drop;
          keep_error_q <= frame_keep_error;
          if (start_pad) begin
            pad_q        <= 1'b1;
            pad_status_q <= end_status;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      word_q <= emit_word;
    end
  end

  assign in_valid_o = word_valid_q;
  assign in_word_o  = word_q;

  // Time of the first beat. The time bus shows the time of an edge in the
  // cycle after it, so the stamp is taken one cycle after the start word is
  // loaded, and the word is marked current while the bus still shows it.
  logic        stamp_current_q;
  logic        stamp_stepped_q;
  logic [31:0] stamp_ns_q;
  logic [31:0] stamp_continuous_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stamp_current_q <= 1'b0;
      stamp_stepped_q <= 1'b0;
    end else begin
      stamp_current_q <= emit && emit_word.sof;
      if (stamp_current_q) begin
        stamp_stepped_q <= 1'b0;
      end else if (timebus_i.stepped) begin
        stamp_stepped_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stamp_current_q) begin
      stamp_ns_q         <= timebus_i.now.ns[31:0];
      stamp_continuous_q <= timebus_i.continuous_ns[31:0];
    end
  end

  assign in_stamp_o = '{
          ns: stamp_ns_q,
          continuous_ns: stamp_continuous_q,
          current: stamp_current_q,
          stepped: stamp_stepped_q
      };

  // output side
  logic        out_valid_q;
  logic [63:0] out_data_q;
  logic [ 7:0] out_keep_q;
  logic        out_last_q;
  logic [16:0] out_user_q;
  logic [15:0] user_hold_q;
  logic        out_take;

  assign out_ready_o = !out_valid_q || m_tready_i;
  assign out_take    = out_valid_i && out_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_take) begin
      out_valid_q <= 1'b1;
    end else if (m_tready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_take) begin
      out_data_q <= out_word_i.data;
      if (out_word_i.eof && out_word_i.error) begin
        out_keep_q <= '0;
      end else if (out_word_i.eof) begin
        out_keep_q <= 8'hFF >> (3'd7 - out_word_i.last_bytes);
      end else begin
        out_keep_q <= 8'hFF;
      end
      out_last_q <= out_word_i.eof;
      out_user_q <= {out_word_i.eof && out_word_i.error, out_word_i.sof ? out_user_i : user_hold_q};
      if (out_word_i.sof) begin
        user_hold_q <= out_user_i;
      end
    end
  end

  assign m_tvalid_o = out_valid_q;
  assign m_tdata_o  = out_data_q;
  assign m_tkeep_o  = out_keep_q;
  assign m_tlast_o  = out_last_q;
  assign m_tuser_o  = out_user_q;

  // checks
  `HG_ASSERT(a_keep_error_code, clk_i, rst_ni,
             emit && emit_word.eof && !pad_q && frame_keep_error |-> emit_word.status == HG_RX_CODE)
  `HG_ASSERT(a_pad_status_held, clk_i, rst_ni, pad_q && !(emit && emit_word.eof) |=> $stable
                                               (pad_status_q))
  `HG_ASSERT(a_s_stable, clk_i, rst_ni, s_tvalid_i && !s_tready_o && init_done_i |=> s_tvalid_i)
  `HG_ASSERT(a_in_stable, clk_i, rst_ni, in_valid_o && !in_ready_i |=> in_valid_o && $stable
                                         (in_word_o))
  `HG_ASSERT(a_m_stable, clk_i, rst_ni, m_tvalid_o && !m_tready_i |=> m_tvalid_o && $stable
                                        ({m_tdata_o, m_tkeep_o, m_tlast_o, m_tuser_o}))
  `HG_ASSERT(a_out_stable, clk_i, rst_ni, out_valid_i && !out_ready_o |=> out_valid_i)
  `HG_INVARIANT(a_no_ready_before_init, clk_i, rst_ni, init_done_i || !s_tready_o)
  `HG_ASSERT_NEXT(a_stamp_at_handshake, clk_i, rst_ni, beat && !in_frame_q && !drop_q,
                  stamp_current_q && in_valid_o && in_word_o.sof)
  `HG_ASSERT_NEXT(a_stamp_is_handshake_time, clk_i, rst_ni, stamp_current_q, stamp_ns_q == $past
                  (timebus_i.now.ns[31:0]) && stamp_continuous_q == $past
                  (timebus_i.continuous_ns[31:0]))
  `HG_ASSERT_NEXT(a_stamp_kept, clk_i, rst_ni, in_valid_o && in_word_o.sof && !in_ready_i,
                  !stamp_current_q && ($past(stamp_current_q)
                  || {stamp_ns_q, stamp_continuous_q} == $past({stamp_ns_q, stamp_continuous_q})))

endmodule
