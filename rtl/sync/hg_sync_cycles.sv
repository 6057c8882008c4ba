module hg_sync_cycles
  import hg_pkg::*;
(
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic                enable_i,
    input hg_ns_t              now_ns_i,
    input logic         [31:0] continuous_low_i,
    input logic                stepped_i,
    input logic                config_write_i,
    input hg_cycle_ns_t        cycle_len_i,
    input hg_cycle_ns_t        close_delay_i,

    output logic          restart_o,
    output logic          close_o,
    output hg_cycle_num_t collection_o,
    output hg_cycle_num_t next_collection_o
);

  `include "hg_assert.svh"

  localparam int unsigned WORD_W = 32;

  typedef logic [WORD_W-1:0] word_t;

  typedef enum logic [2:0] {
    CYCLES_IDLE,
    CYCLES_MARK,
    CYCLES_SUBTRACT,
    CYCLES_DIVIDE,
    CYCLES_PLACE_LOW,
    CYCLES_PLACE_HIGH,
    CYCLES_SETTLE,
    CYCLES_RUN
  } cycles_state_e;

  cycles_state_e state_q;
  logic          enable_q;
  logic          restart;

  // A step moves every close point, so the next one is found again from a
  // mark taken at the step: the remainder of mark - D over L gives the distance.
  assign restart = enable_i && (!enable_q || stepped_i || config_write_i);

  // The frames of a cycle arrive within D of its start, so a restart less than
  // D after a close moves the mark to D after that close. Otherwise a step back
  // would close the cycle just closed a second time, empty.
  word_t guard_end_q;
  word_t guard_left;
  logic  guard_active_q;
  word_t holdoff_q;

  assign guard_left = guard_end_q - continuous_low_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      guard_active_q <= 1'b0;
      holdoff_q      <= '0;
    end else if (!enable_i) begin
      guard_active_q <= 1'b0;
      holdoff_q      <= '0;
    end else if (close_o) begin
      guard_active_q <= 1'b1;
      holdoff_q      <= word_t'(close_delay_i);
    end else if (!guard_active_q || guard_left[WORD_W-1]) begin
      guard_active_q <= 1'b0;
      holdoff_q      <= '0;
    end else begin
      holdoff_q <= guard_left;
    end
  end

  always_ff @(posedge clk_i) begin
    if (close_o) begin
      guard_end_q <= continuous_low_i + word_t'(close_delay_i);
    end
  end

  // mark and dividend
  word_t                    mark_low_q;
  word_t                    mark_high_q;
  logic                     mark_carry_q;
  logic                     mark_over_q;
  word_t                    dividend_low_q;
  logic                     dividend_borrow_q;
  logic                     divide_start;
  logic                     divider_done;
  hg_cycle_num_t            quotient;
  hg_cycle_ns_t             remainder;
  logic          [WORD_W:0] mark_sum;
  logic          [WORD_W:0] dividend_low;

  assign mark_sum     = {1'b0, now_ns_i[WORD_W-1:0]} + {1'b0, holdoff_q};
  assign dividend_low = {1'b0, mark_low_q} - {1'b0, word_t'(close_delay_i)};
  assign divide_start = state_q == CYCLES_SUBTRACT;

  // A mark below D has D itself as its first close, collection 0, so the
  // divider is given zero and its result is replaced by D - m.
  hg_ns_t dividend;
  logic   below_delay;
  logic   below_delay_q;
  word_t  delay_left_q;

  assign below_delay = mark_high_q == '0 && dividend_borrow_q;

  always_comb begin
    if (below_delay) begin
      dividend = '0;
    end else begin
      dividend = {mark_high_q - word_t'(dividend_borrow_q), dividend_low_q};
    end
  end

  always_ff @(posedge clk_i) begin
    if (divide_start) begin
      below_delay_q <= below_delay;
      delay_left_q  <= word_t'(0) - dividend_low_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (restart) begin
      mark_low_q   <= mark_sum[WORD_W-1:0];
      mark_high_q  <= now_ns_i[HG_NS_W-1:WORD_W];
      mark_carry_q <= mark_sum[WORD_W];
    end else if (state_q == CYCLES_MARK) begin
      mark_high_q       <= mark_high_q + word_t'(mark_carry_q);
      mark_over_q       <= mark_carry_q && mark_high_q == '1;
      dividend_low_q    <= dividend_low[WORD_W-1:0];
      dividend_borrow_q <= dividend_low[WORD_W];
    end
  end

  hg_cycle_divider u_divider (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (divide_start),
      .dividend_i (dividend),
      .divisor_i  (cycle_len_i),
      .done_o     (divider_done),
      .quotient_o (quotient),
      .remainder_o(remainder)
  );

  // close point and collection number
  word_t                    close_low_q;
  word_t                    close_high_q;
  logic                     close_carry_q;
  logic                     close_over_q;
  word_t                    distance_q;
  hg_cycle_num_t            collection_q;
  hg_cycle_num_t            next_collection_q;
  logic          [WORD_W:0] close_low_sum;
  logic                     reached_q;
  logic                     close;

  assign close_low_sum = {1'b0, close_low_q} + {1'b0, distance_q};
  assign close = state_q == CYCLES_RUN && reached_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q           <= CYCLES_IDLE;
      enable_q          <= 1'b0;
      collection_q      <= '0;
      next_collection_q <= hg_cycle_num_t'(1);
    end else begin
      enable_q <= enable_i;
      if (!enable_i) begin
        state_q <= CYCLES_IDLE;
      end else if (restart) begin
        state_q <= (cycle_len_i == '0) ? CYCLES_IDLE : CYCLES_MARK;
      end else begin
        case (state_q)
          CYCLES_MARK:       state_q <= CYCLES_SUBTRACT;
          CYCLES_SUBTRACT:   state_q <= CYCLES_DIVIDE;
          CYCLES_DIVIDE: begin
            if (divider_done) begin
              state_q <= CYCLES_PLACE_LOW;
              collection_q <= below_delay_q ? '0 : quotient + 1'b1;
              next_collection_q <= below_delay_q ? 'd1 : quotient + 'd2;
            end
          end
          CYCLES_PLACE_LOW:  state_q <= CYCLES_PLACE_HIGH;
          CYCLES_PLACE_HIGH: state_q <= CYCLES_SETTLE;
          CYCLES_SETTLE:     state_q <= CYCLES_RUN;
          CYCLES_RUN: begin
            if (close) begin
              state_q           <= CYCLES_PLACE_LOW;
              collection_q      <= next_collection_q;
              next_collection_q <= next_collection_q + 1'b1;
            end
          end
          default:           state_q <= CYCLES_IDLE;
        endcase
      end
    end
  end

  // the first close is L - r after the mark, every later one L after the last
  always_ff @(posedge clk_i) begin
    if (state_q == CYCLES_DIVIDE && divider_done) begin
      close_low_q  <= mark_low_q;
      close_high_q <= mark_high_q;
      close_over_q <= mark_over_q;
      distance_q   <= below_delay_q ? delay_left_q : word_t'(cycle_len_i) - word_t'(remainder);
    end else if (close) begin
      distance_q <= word_t'(cycle_len_i);
    end
    if (state_q == CYCLES_PLACE_LOW) begin
      close_low_q   <= close_low_sum[WORD_W-1:0];
      close_carry_q <= close_low_sum[WORD_W];
    end
    if (state_q == CYCLES_PLACE_HIGH) begin
      close_high_q <= close_high_q + word_t'(close_carry_q);
      close_over_q <= close_over_q || (close_carry_q && close_high_q == '1);
    end
  end

  // A close point at or past 2^64 is never reached. The wrap of the time base
  // comes first and, as a step, places the next close again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reached_q <= 1'b0;
    end else begin
      reached_q <= !close_over_q && (now_ns_i[HG_NS_W-1:WORD_W] > close_high_q
          || (now_ns_i[HG_NS_W-1:WORD_W] == close_high_q && now_ns_i[WORD_W-1:0] >= close_low_q));
    end
  end

  assign restart_o         = restart;
  assign close_o           = close && !restart;
  assign collection_o      = collection_q;
  assign next_collection_o = next_collection_q;

  // a close less than D/2 after the one before closes that cycle again
  logic early_close;

  assign early_close = guard_active_q && !guard_left[WORD_W-1]
                       && guard_left > (word_t'(close_delay_i) >> 1);

  `HG_ASSERT(a_close_only_running, clk_i, rst_ni, close_o |-> enable_i && state_q == CYCLES_RUN)
  `HG_ASSERT(a_divide_from_subtract, clk_i, rst_ni,
             divide_start |=> state_q == CYCLES_DIVIDE || restart || !enable_i)
  `HG_ASSERT(a_one_close_per_cycle, clk_i, rst_ni, close_o |-> !early_close)
  `HG_INVARIANT(a_next_collection, clk_i, rst_ni, next_collection_q == collection_q + 1'b1)

  `HG_COVER(c_mark_below_delay, clk_i, rst_ni,
            state_q == CYCLES_DIVIDE && divider_done && below_delay_q)

endmodule
