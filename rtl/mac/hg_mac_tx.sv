module hg_mac_tx
  import hg_pkg::*;
#(
    parameter int unsigned LEVEL_W = 7
) (
    input logic      clk_i,
    input logic      rst_ni,
    input hg_count_t count_i,

    input  logic                      fifo_active_i,
    input  logic                      word_valid_i,
    output logic                      word_ready_o,
    input  hg_tx_word_t               word_i,
    input  logic        [LEVEL_W-1:0] level_i,
    input  logic        [LEVEL_W-1:0] marks_i,

    output logic [63:0] xgmii_txd_o,
    output logic [ 7:0] xgmii_txc_o,
    output logic        late_o,
    output logic        sent_o,
    output logic        underrun_o,
    output logic        sync_late_o
);

  `include "hg_assert.svh"

  localparam logic [7:0] XGMII_TERMINATE = 8'hFD;
  localparam logic [7:0] XGMII_IDLE = 8'h07;
  localparam logic [7:0] XGMII_ERROR = 8'hFE;
  localparam logic [63:0] IDLE_WORD = {8{XGMII_IDLE}};
  localparam logic [63:0] PREAMBLE = 64'hD555_5555_5555_55FB;
  localparam logic [7:0] PREAMBLE_CTRL = 8'h01;
  localparam logic [LEVEL_W-1:0] START_LEVEL = LEVEL_W'(16);

  typedef enum logic [2:0] {
    TX_IDLE,
    TX_DATA,
    TX_TAIL,
    TX_ABORT,
    TX_DISCARD
  } tx_state_e;

  tx_state_e          state_d;
  tx_state_e          state_q;
  logic               offset_d;
  logic               offset_q;
  logic               word_held_d;
  logic               word_held_q;
  hg_tx_word_t        word_d;
  hg_tx_word_t        word_q;
  logic        [63:0] tail_data_d;
  logic        [63:0] tail_data_q;
  logic        [ 7:0] tail_ctrl_d;
  logic        [ 7:0] tail_ctrl_q;
  logic        [ 2:0] tail_term_d;
  logic        [ 2:0] tail_term_q;
  logic        [31:0] chunk_data_q;
  logic        [ 3:0] chunk_ctrl_q;
  logic        [63:0] txd_q;
  logic        [ 7:0] txc_q;

  // deficit idle count: the next start is the first lane 0 or 4 at least
  // 9 + deficit bytes after /T/, counted in half words from the next word
  logic        [ 1:0] deficit_d;
  logic        [ 1:0] deficit_q;
  logic signed [ 3:0] ready_half_d;
  logic signed [ 3:0] ready_half_q;
  logic        [ 1:0] exact_deficit_d;
  logic        [ 1:0] exact_deficit_q;

  // launch decision, made one cycle ahead of the word on the pins
  hg_count_t          count_next;
  hg_count_t          launch_diff;
  logic               launch_due;
  logic               launch_now;
  logic        [ 2:0] requested_half;
  logic        [ 2:0] earliest_half;
  logic        [ 2:0] start_half;
  logic               frame_ready;
  logic               start;
  logic               late;
  logic               abort;

  assign count_next = count_i + 1'b1;
  assign launch_diff = word_i.launch.count - count_next;
  assign launch_now = word_i.launch_valid && (launch_diff == '0);
  assign launch_due = !word_i.launch_valid || launch_diff[HG_COUNT_W-1] || launch_now;
  assign requested_half = launch_now ? {2'b00, word_i.launch.lane} : 3'd0;
  assign earliest_half = (ready_half_q > 0) ? ready_half_q[2:0] : 3'd0;
  assign start_half = (requested_half > earliest_half) ? requested_half : earliest_half;
  assign frame_ready = (marks_i != '0) || (level_i >= START_LEVEL);

  assign start = (state_q == TX_IDLE) && word_valid_i && word_i.sof && frame_ready && launch_due &&
                 (start_half <= 3'd1);
  assign late = word_i.launch_valid && (!launch_now || (start_half[0] != word_i.launch.lane));

  // A late sync frame would leave with a correction short by the lateness,
  // so only its preamble goes out, closed by an error character.
  assign abort = late && word_i.sync;

  // frame check sequence
  logic        crc_valid;
  logic [31:0] fcs;

  hg_crc32_64 u_crc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (crc_valid),
      .start_i     (word_i.sof),
      .data_i      (word_i.data),
      .last_bytes_i(word_i.eof ? word_i.last_bytes : 3'd7),
      .crc_o       (fcs)
  );

  // last word, FCS or error, and terminate laid out over two chunks
  logic [127:0] end_data;
  logic [ 15:0] end_ctrl;
  logic [  4:0] end_term;
  logic [  4:0] end_bytes;

  logic [  1:0] fcs_lane;

  always_comb begin
    // an error word carries no frame bytes, so the error character follows
    // the last good byte
    end_bytes = word_q.error ? 5'd0 : 5'(word_q.last_bytes) + 5'd1;
    end_term  = word_q.error ? end_bytes + 5'd1 : end_bytes + 5'd4;
    fcs_lane  = '0;
    for (int unsigned i = 0; i < 16; i++) begin
      end_data[8*i+:8] = XGMII_IDLE;
      end_ctrl[i] = 1'b1;
      fcs_lane    = 2'(5'(i) - end_bytes);
      if (5'(i) < end_bytes) begin
        end_data[8*i+:8] = word_q.data[8*(i%8)+:8];
        end_ctrl[i] = 1'b0;
      end else if (5'(i) == end_term && !word_q.error) begin
        end_data[8*i+:8] = XGMII_TERMINATE;
      end else if (word_q.error && 5'(i) == end_bytes) begin
        end_data[8*i+:8] = XGMII_ERROR;
      end else if (!word_q.error && 5'(i) < end_bytes + 5'd4) begin
        end_data[8*i+:8] = fcs[{fcs_lane, 3'b000}+:8];
        end_ctrl[i] = 1'b0;
      end
    end
  end

  // chunk of the frame byte stream for this cycle
  logic [63:0] chunk_data;
  logic [ 7:0] chunk_ctrl;
  logic        chunk_ends;
  logic [ 2:0] chunk_term;
  logic        chunk_sent;
  logic        chunk_short;
  logic        chunk_abort;
  logic        pop;

  always_comb begin
    state_d     = state_q;
    offset_d    = offset_q;
    word_held_d = word_held_q;
    word_d      = word_q;
    tail_data_d = tail_data_q;
    tail_ctrl_d = tail_ctrl_q;
    tail_term_d = tail_term_q;
    deficit_d   = deficit_q;
    chunk_data  = IDLE_WORD;
    chunk_ctrl  = '1;
    chunk_ends  = 1'b0;
    chunk_term  = '0;
    chunk_sent  = 1'b0;
    chunk_short = 1'b0;
    chunk_abort = 1'b0;
    pop         = 1'b0;
    crc_valid   = 1'b0;

    case (state_q)
      TX_IDLE: begin
        if (start) begin
          pop         = 1'b1;
          crc_valid   = 1'b1;
          word_held_d = 1'b1;
          word_d      = word_i;
          offset_d    = start_half[0];
          deficit_d   = ($signed({1'b0, start_half}) == ready_half_q) ? exact_deficit_q : 2'd0;
          chunk_data  = PREAMBLE;
          chunk_ctrl  = PREAMBLE_CTRL;
          state_d     = abort ? TX_ABORT : TX_DATA;
        end else if (word_valid_i && !word_i.sof) begin
          pop = 1'b1;
        end
      end

      TX_DATA: begin
        if (!word_held_q) begin
          // the FIFO ran dry, or was reset, inside the frame
          chunk_data  = {{7{XGMII_IDLE}}, XGMII_ERROR};
          chunk_ends  = 1'b1;
          chunk_term  = 3'd1;
          chunk_short = fifo_active_i;
          state_d     = fifo_active_i ? TX_DISCARD : TX_IDLE;
        end else if (!word_q.eof) begin
          chunk_data  = word_q.data;
          chunk_ctrl  = '0;
          pop         = word_valid_i;
          crc_valid   = word_valid_i;
          word_held_d = word_valid_i;
          word_d      = word_i;
        end else begin
          chunk_data  = end_data[63:0];
          chunk_ctrl  = end_ctrl[7:0];
          word_held_d = 1'b0;
          tail_data_d = end_data[127:64];
          tail_ctrl_d = end_ctrl[15:8];
          tail_term_d = end_term[2:0];
          if (end_term < 5'd8) begin
            chunk_ends = 1'b1;
            chunk_term = end_term[2:0];
            chunk_sent = 1'b1;
            state_d    = TX_IDLE;
          end else begin
            state_d = TX_TAIL;
          end
        end
      end

      TX_TAIL: begin
        chunk_data = tail_data_q;
        chunk_ctrl = tail_ctrl_q;
        chunk_ends = 1'b1;
        chunk_term = tail_term_q;
        chunk_sent = 1'b1;
        state_d    = TX_IDLE;
      end

      TX_ABORT: begin
        chunk_data  = {{7{XGMII_IDLE}}, XGMII_ERROR};
        chunk_ends  = 1'b1;
        chunk_term  = 3'd1;
        chunk_abort = 1'b1;
        word_held_d = 1'b0;
        state_d     = (fifo_active_i && !word_q.eof) ? TX_DISCARD : TX_IDLE;
      end

      TX_DISCARD: begin
        pop = word_valid_i;
        if (!fifo_active_i || (word_valid_i && word_i.eof)) begin
          state_d = TX_IDLE;
        end
      end

      default: state_d = TX_IDLE;
    endcase
  end

  assign word_ready_o = pop;
  assign late_o = start && late;

  // gap after the frame
  logic [3:0] term_position;
  logic [4:0] earliest_byte;
  logic [2:0] earliest_slot;

  assign term_position = {1'b0, offset_q, 2'b00} + {1'b0, chunk_term};
  assign earliest_byte = 5'(term_position) + 5'd9 + 5'(deficit_q);
  assign earliest_slot = 3'((earliest_byte + 5'd3) >> 2);

  always_comb begin
    ready_half_d    = (ready_half_q > -4'sd1) ? ready_half_q - 4'sd2 : -4'sd1;
    exact_deficit_d = exact_deficit_q;
    if (chunk_ends) begin
      ready_half_d    = $signed({1'b0, earliest_slot}) - 4'sd2;
      exact_deficit_d = 2'(5'(deficit_q) + 5'd12 + 5'(term_position) - {earliest_slot, 2'b00});
    end
  end

  // output word, shifted by four lanes for a lane 4 start
  logic        out_offset;
  logic [63:0] txd_d;
  logic [ 7:0] txc_d;
  logic        sent_high_d;
  logic        sent_high_q;
  logic        running_q;

  assign out_offset = start ? start_half[0] : offset_q;
  assign txd_d = out_offset ? {chunk_data[31:0], chunk_data_q} : chunk_data;
  assign txc_d = out_offset ? {chunk_ctrl[3:0], chunk_ctrl_q} : chunk_ctrl;

  // a terminate in the upper half of a shifted chunk reaches the pins a cycle later
  assign sent_high_d = chunk_sent && out_offset && chunk_term[2];
  assign sent_o = out_offset ? sent_high_q || (chunk_sent && !chunk_term[2]) : chunk_sent;

  // the error and terminate of an underrun or abort always sit in the low half of the chunk
  assign underrun_o = chunk_short;
  assign sync_late_o = chunk_abort;

  // The pins go to idle the moment the reset is asserted, so a reset inside
  // the cycle of a terminate word cuts a frame that sent_o has already reported.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      txd_q <= IDLE_WORD;
      txc_q <= '1;
    end else begin
      txd_q <= running_q ? txd_d : IDLE_WORD;
      txc_q <= running_q ? txc_d : '1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= TX_IDLE;
      offset_q        <= 1'b0;
      word_held_q     <= 1'b0;
      tail_term_q     <= '0;
      tail_ctrl_q     <= '1;
      chunk_data_q    <= IDLE_WORD[63:32];
      chunk_ctrl_q    <= '1;
      sent_high_q     <= 1'b0;
      running_q       <= 1'b0;
      deficit_q       <= '0;
      ready_half_q    <= -4'sd1;
      exact_deficit_q <= '0;
    end else begin
      state_q         <= state_d;
      offset_q        <= offset_d;
      word_held_q     <= word_held_d;
      tail_term_q     <= tail_term_d;
      tail_ctrl_q     <= tail_ctrl_d;
      chunk_data_q    <= chunk_data[63:32];
      chunk_ctrl_q    <= chunk_ctrl[7:4];
      sent_high_q     <= sent_high_d;
      running_q       <= 1'b1;
      deficit_q       <= deficit_d;
      ready_half_q    <= ready_half_d;
      exact_deficit_q <= exact_deficit_d;
    end
  end

  always_ff @(posedge clk_i) begin
    word_q      <= word_d;
    tail_data_q <= tail_data_d;
  end

  assign xgmii_txd_o = txd_q;
  assign xgmii_txc_o = txc_q;

  // checks
  `HG_COVER(c_underrun, clk_i, rst_ni, underrun_o)
  `HG_COVER(c_sync_late, clk_i, rst_ni, sync_late_o)
  `HG_ASSERT(a_frame_starts_with_sof, clk_i, rst_ni,
             (state_q == TX_IDLE) && word_valid_i |-> word_i.sof)
  `HG_ASSERT(a_no_sof_inside_frame, clk_i, rst_ni, (state_q == TX_DATA) && pop |-> !word_i.sof)
  `HG_ASSERT(a_pop_only_valid, clk_i, rst_ni, pop |-> word_valid_i)
  `HG_ASSERT(a_deficit_bounded, clk_i, rst_ni, ready_half_q <= 4'sd5)
  `HG_ASSERT(a_sent_high_shifted, clk_i, rst_ni, sent_high_q |-> out_offset)
  `HG_ASSERT(a_sent_running, clk_i, rst_ni, sent_o |-> running_q)
  `HG_ASSERT(a_one_end, clk_i, rst_ni, !(sent_o && underrun_o) && !(sent_o && sync_late_o))

endmodule
