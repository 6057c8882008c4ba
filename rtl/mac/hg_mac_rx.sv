module hg_mac_rx
  import hg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [63:0] xgmii_rxd_i,
    input logic [7:0] xgmii_rxc_i,
    input hg_count_t count_i,

    input  logic        fifo_active_i,
    input  logic        core_ready_i,
    output logic        word_valid_o,
    input  logic        word_ready_i,
    output hg_rx_word_t word_o,
    output logic        dropped_o
);

  `include "hg_assert.svh"

  localparam logic [7:0] XGMII_START = 8'hFB;
  localparam logic [7:0] XGMII_TERMINATE = 8'hFD;
  localparam logic [7:0] XGMII_IDLE = 8'h07;
  localparam logic [63:0] IDLE_WORD = {8{XGMII_IDLE}};
  localparam logic [63:0] PREAMBLE = 64'hD555_5555_5555_55FB;
  localparam logic [7:0] PREAMBLE_CTRL = 8'h01;
  localparam logic [31:0] CRC_RESIDUE = 32'h2144_DF1C;

  localparam int unsigned BYTE_COUNT_W = 15;
  localparam int unsigned WORD_INDEX_W = 11;
  localparam int unsigned MAX_STORED = HG_MAX_FRAME - HG_FCS_BYTES;
  localparam logic [WORD_INDEX_W-1:0] LAST_INDEX = WORD_INDEX_W'((MAX_STORED - 1) / 8);
  localparam logic [2:0] LAST_INDEX_BYTES = 3'((MAX_STORED - 1) % 8);
  localparam logic [BYTE_COUNT_W-1:0] MAX_BYTES = BYTE_COUNT_W'(HG_MAX_FRAME);
  localparam logic [BYTE_COUNT_W-1:0] MIN_BYTES = BYTE_COUNT_W'(HG_MIN_FRAME);
  localparam logic [BYTE_COUNT_W-1:0] WORD_BYTES = BYTE_COUNT_W'(8);

  typedef enum logic [1:0] {
    RX_IDLE,
    RX_DATA,
    RX_DISCARD
  } rx_state_e;

  // input registers and the upper half of the previous word for lane 4
  logic [63:0] rxd_q;
  logic [7:0] rxc_q;
  hg_count_t count_q;
  logic [31:0] prev_rxd_q;
  logic [3:0] prev_rxc_q;
  hg_count_t prev_count_q;
  logic end_at_lane4;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rxd_q        <= IDLE_WORD;
      rxc_q        <= '1;
      count_q      <= '0;
      prev_rxd_q   <= IDLE_WORD[63:32];
      prev_rxc_q   <= '1;
      prev_count_q <= '0;
    end else begin
      rxd_q        <= xgmii_rxd_i;
      rxc_q        <= xgmii_rxc_i;
      count_q      <= count_i;
      prev_rxd_q   <= rxd_q[63:32];
      prev_rxc_q   <= {rxc_q[7:5], rxc_q[4] && !end_at_lane4};
      prev_count_q <= count_q;
    end
  end

  // frame state
  rx_state_e                    state_d;
  rx_state_e                    state_q;
  logic                         offset_d;
  logic                         offset_q;
  hg_stamp_t                    stamp_d;
  hg_stamp_t                    stamp_q;
  logic                         first_d;
  logic                         first_q;
  logic                         written_d;
  logic                         written_q;
  logic                         hold_valid_d;
  logic                         hold_valid_q;
  logic      [            63:0] hold_d;
  logic      [            63:0] hold_q;
  logic      [WORD_INDEX_W-1:0] hold_index_d;
  logic      [WORD_INDEX_W-1:0] hold_index_q;
  logic                         capped_d;
  logic                         capped_q;
  logic      [BYTE_COUNT_W-1:0] bytes_d;
  logic      [BYTE_COUNT_W-1:0] bytes_q;
  logic                         over_d;
  logic                         over_q;
  logic                         code_d;
  logic                         code_q;

  // pending end-of-frame word
  logic                         eof_valid_d;
  logic                         eof_valid_q;
  logic                         eof_fresh_d;
  logic                         eof_fresh_q;
  logic      [            63:0] eof_data_d;
  logic      [            63:0] eof_data_q;
  logic      [             2:0] eof_last_d;
  logic      [             2:0] eof_last_q;
  logic                         eof_sof_d;
  logic                         eof_sof_q;
  hg_stamp_t                    eof_stamp_d;
  hg_stamp_t                    eof_stamp_q;
  logic                         eof_trunc_d;
  logic                         eof_trunc_q;
  logic                         eof_code_d;
  logic                         eof_code_q;
  logic                         eof_over_d;
  logic                         eof_over_q;
  logic                         eof_runt_d;
  logic                         eof_runt_q;
  logic                         eof_fcs_bad_d;
  logic                         eof_fcs_bad_q;
  logic                         eof_empty_d;
  logic                         eof_empty_q;

  // start detection
  logic                         start_lane0;
  logic                         start_lane4;
  logic      [            63:0] start_data;
  logic      [             7:0] start_ctrl;
  logic                         preamble_ok;

  assign start_lane0 = rxc_q[0] && (rxd_q[7:0] == XGMII_START);
  assign start_lane4 = prev_rxc_q[0] && (prev_rxd_q[7:0] == XGMII_START);
  assign start_data  = start_lane4 ? {rxd_q[31:0], prev_rxd_q} : rxd_q;
  assign start_ctrl  = start_lane4 ? {rxc_q[3:0], prev_rxc_q} : rxc_q;
  assign preamble_ok = (start_ctrl == PREAMBLE_CTRL) && (start_data == PREAMBLE);

  // aligned data and the first terminating character
  logic [63:0] aligned_data;
  logic [ 7:0] aligned_ctrl;
  logic        term_found;
  logic        term_normal;
  logic [ 3:0] word_bytes;
  logic        control_inside;
  logic        word_code;
  logic [ 7:0] lane_byte;

  assign aligned_data = offset_q ? {rxd_q[31:0], prev_rxd_q} : rxd_q;
  assign aligned_ctrl = offset_q ? {rxc_q[3:0], prev_rxc_q} : rxc_q;

  // /I/ and /S/ cannot occur inside a frame and end it like /T/, with CODE
  always_comb begin
    term_found     = 1'b0;
    term_normal    = 1'b0;
    word_bytes     = 4'd8;
    control_inside = 1'b0;
    lane_byte      = '0;
    for (int unsigned lane = 0; lane < 8; lane++) begin
      lane_byte = aligned_data[8*lane+:8];
      if (!term_found && aligned_ctrl[lane]) begin
        if (lane_byte == XGMII_TERMINATE || lane_byte == XGMII_IDLE || lane_byte == XGMII_START) begin
          term_found  = 1'b1;
          term_normal = lane_byte == XGMII_TERMINATE;
          word_bytes  = 4'(lane);
        end else begin
          control_inside = 1'b1;
        end
      end
    end
  end

  assign word_code = control_inside || (term_found && !term_normal);

  // Clear the lane-4 control bit of a word whose lane 4 ended a lane-0 frame, because a
  // start character there would otherwise open a frame from the previous word next cycle.
  assign end_at_lane4 = (state_q != RX_IDLE) && !offset_q && term_found && (word_bytes == 4'd4);

  // frame check sequence over every data byte, FCS included
  logic        crc_valid;
  logic [31:0] crc;
  logic        fcs_bad;

  assign crc_valid = (state_q == RX_DATA) && fifo_active_i && (word_bytes != 4'd0);

  hg_crc32_64 u_crc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (crc_valid),
      .start_i     (first_q),
      .data_i      (aligned_data),
      .last_bytes_i(3'(word_bytes - 4'd1)),
      .crc_o       (crc)
  );

  assign fcs_bad = eof_fresh_q ? (crc != CRC_RESIDUE) : eof_fcs_bad_q;

  // fifo writes: the pending end word goes first, data only when none waits
  logic          eof_write;
  logic          eof_free;
  logic          slot_free;
  logic          flush;
  hg_rx_status_e eof_status;

  assign eof_write = eof_valid_q && word_ready_i;
  assign eof_free  = !eof_valid_q || eof_write;
  assign slot_free = !eof_valid_q && word_ready_i;

  always_comb begin
    if (eof_trunc_q) begin
      eof_status = HG_RX_TRUNCATED;
    end else if (eof_code_q) begin
      eof_status = HG_RX_CODE;
    end else if (eof_over_q) begin
      eof_status = HG_RX_OVERSIZE;
    end else if (eof_runt_q) begin
      eof_status = HG_RX_RUNT;
    end else if (fcs_bad) begin
      eof_status = HG_RX_FCS;
    end else begin
      eof_status = HG_RX_OK;
    end
  end

  always_comb begin
    word_valid_o = eof_write || flush;
    word_o.stamp = stamp_q;
    word_o.data  = hold_q;
    if (eof_write) begin
      word_o.sof        = eof_sof_q;
      word_o.eof        = 1'b1;
      word_o.last_bytes = eof_last_q;
      word_o.empty      = eof_empty_q;
      word_o.status     = eof_status;
      word_o.stamp      = eof_stamp_q;
      word_o.data       = eof_data_q;
    end else begin
      word_o.sof        = !written_q;
      word_o.eof        = 1'b0;
      word_o.last_bytes = 3'd7;
      word_o.empty      = 1'b0;
      word_o.status     = HG_RX_OK;
    end
  end

  // frame handling
  logic [BYTE_COUNT_W-1:0] total_bytes;
  logic [BYTE_COUNT_W-1:0] full_bytes;
  logic                    hold_at_limit;
  logic                    end_flush;
  logic                    end_from_word;
  logic [             2:0] end_last;
  logic                    end_empty;

  assign total_bytes   = bytes_q + BYTE_COUNT_W'(word_bytes);
  assign full_bytes    = bytes_q + WORD_BYTES;
  assign hold_at_limit = hold_index_q == LAST_INDEX;

  // where the end word comes from once the FCS is removed
  always_comb begin
    end_flush     = 1'b0;
    end_from_word = 1'b0;
    end_last      = '0;
    end_empty     = 1'b0;
    if (capped_q) begin
      end_last = LAST_INDEX_BYTES;
    end else if (!hold_valid_q) begin
      end_from_word = 1'b1;
      end_last      = (word_bytes > 4'd4) ? 3'(word_bytes - 4'd5) : 3'd0;
      end_empty     = word_bytes <= 4'd4;
    end else if (word_bytes > 4'd4 && !hold_at_limit) begin
      end_flush     = 1'b1;
      end_from_word = 1'b1;
      end_last      = 3'(word_bytes - 4'd5);
    end else begin
      end_last = (word_bytes > 4'd4) ? 3'd7 : 3'(word_bytes + 4'd3);
      if (hold_at_limit && end_last > LAST_INDEX_BYTES) begin
        end_last = LAST_INDEX_BYTES;
      end
    end
  end

  always_comb begin
    state_d       = state_q;
    offset_d      = offset_q;
    stamp_d       = stamp_q;
    first_d       = first_q;
    written_d     = written_q;
    hold_valid_d  = hold_valid_q;
    hold_d        = hold_q;
    hold_index_d  = hold_index_q;
    capped_d      = capped_q;
    bytes_d       = bytes_q;
    over_d        = over_q;
    code_d        = code_q;
    eof_valid_d   = eof_valid_q && !eof_write;
    eof_fresh_d   = 1'b0;
    eof_data_d    = eof_data_q;
    eof_last_d    = eof_last_q;
    eof_sof_d     = eof_sof_q;
    eof_stamp_d   = eof_stamp_q;
    eof_trunc_d   = eof_trunc_q;
    eof_code_d    = eof_code_q;
    eof_over_d    = eof_over_q;
    eof_runt_d    = eof_runt_q;
    eof_fcs_bad_d = eof_fresh_q ? fcs_bad : eof_fcs_bad_q;
    eof_empty_d   = eof_empty_q;
    flush         = 1'b0;
    dropped_o     = 1'b0;

    if (crc_valid) begin
      first_d = 1'b0;
    end

    case (state_q)
      RX_IDLE: begin
        if (start_lane4 || start_lane0) begin
          offset_d = start_lane4;
          stamp_d = start_lane4 ?
          '{count: prev_count_q, lane: 1'b1}
          :
          '{count: count_q, lane: 1'b0};
          first_d = 1'b1;
          written_d = 1'b0;
          hold_valid_d = 1'b0;
          hold_index_d = '0;
          capped_d = 1'b0;
          bytes_d = '0;
          over_d = 1'b0;
          code_d = 1'b0;
          if (preamble_ok && fifo_active_i && core_ready_i) begin
            state_d = RX_DATA;
          end else begin
            dropped_o = 1'b1;
            state_d   = RX_DISCARD;
          end
        end
      end

      RX_DATA: begin
        if (!fifo_active_i) begin
          dropped_o = !written_q;
          written_d = 1'b0;
          state_d   = term_found ? RX_IDLE : RX_DISCARD;
        end else if (!term_found) begin
          code_d = code_q || word_code;
          if (full_bytes > MAX_BYTES) begin
            over_d = 1'b1;
          end else begin
            bytes_d = full_bytes;
          end
          if (!hold_valid_q) begin
            hold_valid_d = 1'b1;
            hold_d       = aligned_data;
          end else if (!capped_q && hold_at_limit) begin
            capped_d = 1'b1;
          end else if (!capped_q) begin
            if (slot_free) begin
              flush        = 1'b1;
              written_d    = 1'b1;
              hold_d       = aligned_data;
              hold_index_d = hold_index_q + 1'b1;
            end else if (!written_q) begin
              dropped_o = 1'b1;
              state_d   = RX_DISCARD;
            end else begin
              eof_valid_d = 1'b1;
              eof_trunc_d = 1'b1;
              eof_sof_d   = 1'b0;
              eof_empty_d = 1'b0;
              state_d     = RX_DISCARD;
            end
          end
        end else begin
          state_d = RX_IDLE;
          if (end_flush && !slot_free) begin
            if (!written_q) begin
              dropped_o = 1'b1;
            end else begin
              eof_valid_d = 1'b1;
              eof_trunc_d = 1'b1;
              eof_sof_d   = 1'b0;
              eof_empty_d = 1'b0;
            end
          end else if (!written_q && !end_flush && !eof_free) begin
            dropped_o = 1'b1;
          end else begin
            flush         = end_flush;
            eof_valid_d   = 1'b1;
            eof_fresh_d   = 1'b1;
            eof_data_d    = end_from_word ? aligned_data : hold_q;
            eof_last_d    = end_last;
            eof_sof_d     = !(written_q || end_flush);
            eof_stamp_d   = stamp_q;
            eof_trunc_d   = 1'b0;
            eof_code_d    = code_q || word_code;
            eof_over_d    = over_q || (total_bytes > MAX_BYTES);
            eof_runt_d    = total_bytes < MIN_BYTES;
            eof_fcs_bad_d = 1'b0;
            eof_empty_d   = end_empty;
          end
        end
      end

      RX_DISCARD: begin
        if (term_found) begin
          state_d = RX_IDLE;
        end
      end

      default: state_d = RX_IDLE;
    endcase

    // the fifo was reset under us
    if (!fifo_active_i) begin
      eof_valid_d = 1'b0;
      eof_fresh_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= RX_IDLE;
      offset_q      <= 1'b0;
      stamp_q       <= '0;
      first_q       <= 1'b0;
      written_q     <= 1'b0;
      hold_valid_q  <= 1'b0;
      hold_index_q  <= '0;
      capped_q      <= 1'b0;
      bytes_q       <= '0;
      over_q        <= 1'b0;
      code_q        <= 1'b0;
      eof_valid_q   <= 1'b0;
      eof_fresh_q   <= 1'b0;
      eof_last_q    <= '0;
      eof_sof_q     <= 1'b0;
      eof_stamp_q   <= '0;
      eof_trunc_q   <= 1'b0;
      eof_code_q    <= 1'b0;
      eof_over_q    <= 1'b0;
      eof_runt_q    <= 1'b0;
      eof_fcs_bad_q <= 1'b0;
      eof_empty_q   <= 1'b0;
    end else begin
      state_q       <= state_d;
      offset_q      <= offset_d;
      stamp_q       <= stamp_d;
      first_q       <= first_d;
      written_q     <= written_d;
      hold_valid_q  <= hold_valid_d;
      hold_index_q  <= hold_index_d;
      capped_q      <= capped_d;
      bytes_q       <= bytes_d;
      over_q        <= over_d;
      code_q        <= code_d;
      eof_valid_q   <= eof_valid_d;
      eof_fresh_q   <= eof_fresh_d;
      eof_last_q    <= eof_last_d;
      eof_sof_q     <= eof_sof_d;
      eof_stamp_q   <= eof_stamp_d;
      eof_trunc_q   <= eof_trunc_d;
      eof_code_q    <= eof_code_d;
      eof_over_q    <= eof_over_d;
      eof_runt_q    <= eof_runt_d;
      eof_fcs_bad_q <= eof_fcs_bad_d;
      eof_empty_q   <= eof_empty_d;
    end
  end

  always_ff @(posedge clk_i) begin
    hold_q     <= hold_d;
    eof_data_q <= eof_data_d;
  end

  // checks
  `HG_ASSERT(a_write_only_when_ready, clk_i, rst_ni, word_valid_o |-> word_ready_i)
  `HG_ASSERT(a_single_write, clk_i, rst_ni, !(eof_write && flush))
  `HG_ASSERT(a_end_after_fcs, clk_i, rst_ni, eof_write && eof_fresh_q |-> $past(state_q) == RX_DATA)
  `HG_ASSERT_IMPLIES(a_empty_single_word, clk_i, rst_ni, word_valid_o && word_o.empty,
                    word_o.sof && word_o.eof && word_o.status != HG_RX_OK)
  `HG_ASSERT(a_trunc_slot_free, clk_i, rst_ni,
             (state_q == RX_DATA) && fifo_active_i && written_q && !slot_free |-> eof_free)

`ifndef SYNTHESIS
  // framing as seen by the fifo
  logic open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else if (!fifo_active_i) begin
      open_q <= 1'b0;
    end else if (word_valid_o) begin
      open_q <= !word_o.eof;
    end
  end

  `HG_ASSERT(a_sof_opens_frame, clk_i, rst_ni, word_valid_o |-> word_o.sof == !open_q)
`endif

endmodule
