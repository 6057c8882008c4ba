module hg_sync_servo
  import hg_pkg::*;
  import hg_sync_pkg::*;
(
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic                           enable_i,
    input logic [HG_SYNC_PRECISION_W-1:0] precision_i,
    input logic [   HG_SYNC_CYCLES_W-1:0] sync_cycles_i,
    input logic [   HG_SYNC_CYCLES_W-1:0] loss_cycles_i,
    input logic [    HG_SYNC_SHIFT_W-1:0] kp_shift_i,
    input logic [    HG_SYNC_SHIFT_W-1:0] ki_shift_i,
    input logic [    HG_SYNC_LIMIT_W-1:0] rate_limit_i,
    input logic [                   63:0] base_increment_i,

    input logic          done_i,
    input logic          usable_i,
    input hg_ns_t        step_ns_i,
    input logic   [31:0] offset8_i,

    output hg_sync_state_e                        state_o,
    output logic                                  synced_o,
    output logic           [HG_SYNC_CYCLES_W-1:0] good_o,
    output logic           [HG_SYNC_CYCLES_W-1:0] bad_o,
    output logic           [                31:0] offset8_o,
    output logic           [                31:0] rate_o,
    output logic                                  state_change_o,
    output logic                                  step_valid_o,
    output hg_ns_t                                step_ns_o,
    output logic           [                63:0] increment_o
);

  `include "hg_assert.svh"

  localparam int unsigned WORD_W = 32;
  localparam int unsigned WIDE_W = 48;
  localparam int unsigned RATE_W = 34;
  localparam int unsigned FRAC_W = 8;

  typedef logic signed [WORD_W-1:0] rate_t;
  typedef logic signed [RATE_W-1:0] rate_sum_t;
  typedef logic signed [WIDE_W-1:0] wide_t;

  typedef enum logic [2:0] {
    UPDATE_IDLE,
    UPDATE_INTEGRAL,
    UPDATE_INTEGRAL_CLAMP,
    UPDATE_RATE,
    UPDATE_RATE_CLAMP
  } update_state_e;

  // o8 x 2^16 / 2^shift, saturated to 32 bits by a sign-bit check
  function automatic rate_t term(logic [31:0] offset8, logic [HG_SYNC_SHIFT_W-1:0] shift);
    wide_t shifted;
    shifted = $signed({offset8, 16'd0}) >>> shift;
    if (shifted[WIDE_W-1:WORD_W-1] == '0 || shifted[WIDE_W-1:WORD_W-1] == '1) begin
      return rate_t'(shifted[WORD_W-1:0]);
    end else if (shifted[WIDE_W-1]) begin
      return {1'b1, {(WORD_W - 1) {1'b0}}};
    end
    return {1'b0, {(WORD_W - 1) {1'b1}}};
  endfunction

  function automatic rate_t clamp(rate_sum_t value, rate_sum_t limit);
    if (value > limit) begin
      return rate_t'(limit);
    end else if (value < -limit) begin
      return rate_t'(-limit);
    end
    return rate_t'(value);
  endfunction

  // close decisions
  hg_sync_state_e                                state_q;
  hg_sync_state_e                                state_d;
  logic           [        HG_SYNC_CYCLES_W-1:0] good_q;
  logic           [        HG_SYNC_CYCLES_W-1:0] good_d;
  logic           [        HG_SYNC_CYCLES_W-1:0] bad_q;
  logic           [        HG_SYNC_CYCLES_W-1:0] bad_d;
  logic           [        HG_SYNC_CYCLES_W-1:0] sync_cycles;
  logic           [        HG_SYNC_CYCLES_W-1:0] loss_cycles;
  logic           [FRAC_W+HG_SYNC_PRECISION_W:0] precision8;
  logic                                          within_bound;
  logic                                          good;
  logic                                          step;
  logic                                          update;
  logic                                          proportional;

  assign sync_cycles = (sync_cycles_i == '0) ? HG_SYNC_CYCLES_W'(1) : sync_cycles_i;
  assign loss_cycles = (loss_cycles_i == '0) ? HG_SYNC_CYCLES_W'(1) : loss_cycles_i;
  assign precision8  = {1'b0, precision_i, {FRAC_W{1'b0}}};

  // both bounds registered, so the check is two compares
  rate_t upper_q;
  rate_t lower_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upper_q <= '0;
      lower_q <= '0;
    end else begin
      upper_q <= rate_t'(precision8);
      lower_q <= -rate_t'(precision8);
    end
  end

  assign within_bound = $signed(offset8_i) <= upper_q && $signed(offset8_i) >= lower_q;
  assign good = usable_i && within_bound;

  function automatic logic [HG_SYNC_CYCLES_W-1:0] bump(logic [HG_SYNC_CYCLES_W-1:0] count);
    return (count == '1) ? count : count + 1'b1;
  endfunction

  always_comb begin
    state_d      = state_q;
    good_d       = good_q;
    bad_d        = bad_q;
    step         = 1'b0;
    update       = 1'b0;
    proportional = 1'b0;
    if (done_i) begin
      case (state_q)
        HG_SYNC_COLDSTART, HG_SYNC_LOST: begin
          if (usable_i) begin
            step    = 1'b1;
            state_d = HG_SYNC_INTEGRATING;
          end
        end
        HG_SYNC_INTEGRATING: begin
          if (usable_i) begin
            step   = 1'b1;
            update = 1'b1;
            bad_d  = '0;
            good_d = good ? bump(good_q) : '0;
            if (good && bump(good_q) >= sync_cycles) begin
              state_d = HG_SYNC_SYNCHRONIZED;
            end
          end else begin
            good_d = '0;
            bad_d  = bump(bad_q);
            if (bump(bad_q) >= loss_cycles) begin
              state_d = HG_SYNC_COLDSTART;
            end
          end
        end
        default: begin
          update       = usable_i;
          proportional = 1'b1;
          bad_d        = good ? '0 : bump(bad_q);
          if (!good && bump(bad_q) >= loss_cycles) begin
            state_d = HG_SYNC_LOST;
          end
        end
      endcase
      if (state_d != state_q) begin
        good_d = '0;
        bad_d  = '0;
      end
    end
    if (!enable_i) begin
      state_d = HG_SYNC_COLDSTART;
      good_d  = '0;
      bad_d   = '0;
      step    = 1'b0;
      update  = 1'b0;
    end
  end

  logic          state_change_q;
  logic          step_valid_q;
  hg_ns_t        step_ns_q;
  logic   [31:0] offset8_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= HG_SYNC_COLDSTART;
      good_q         <= '0;
      bad_q          <= '0;
      state_change_q <= 1'b0;
      step_valid_q   <= 1'b0;
      offset8_q      <= '0;
    end else begin
      state_q        <= state_d;
      good_q         <= good_d;
      bad_q          <= bad_d;
      state_change_q <= state_d != state_q;
      step_valid_q   <= step && step_ns_i != '0;
      if (done_i && usable_i && enable_i) begin
        offset8_q <= offset8_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (step) begin
      step_ns_q <= step_ns_i;
    end
  end

  // rate: integral part, then the proportional part, each sum clamped
  update_state_e update_q;
  logic          proportional_q;
  rate_t         integral_term_q;
  rate_t         proportional_term_q;
  rate_sum_t     sum_q;
  rate_t         integral_q;
  rate_t         rate_q;
  rate_sum_t     limit;

  assign limit = rate_sum_t'(rate_limit_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_q   <= UPDATE_IDLE;
      integral_q <= '0;
      rate_q     <= '0;
    end else if (!enable_i || state_d == HG_SYNC_COLDSTART) begin
      update_q   <= UPDATE_IDLE;
      integral_q <= '0;
      rate_q     <= '0;
    end else begin
      case (update_q)
        UPDATE_IDLE: begin
          if (update) begin
            update_q <= UPDATE_INTEGRAL;
          end
        end
        UPDATE_INTEGRAL: update_q <= UPDATE_INTEGRAL_CLAMP;
        UPDATE_INTEGRAL_CLAMP: begin
          integral_q <= clamp(sum_q, limit);
          update_q   <= UPDATE_RATE;
        end
        UPDATE_RATE:     update_q <= UPDATE_RATE_CLAMP;
        default: begin
          rate_q   <= proportional_q ? clamp(sum_q, limit) : integral_q;
          update_q <= UPDATE_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (update) begin
      proportional_q      <= proportional;
      integral_term_q     <= term(offset8_i, ki_shift_i);
      proportional_term_q <= term(offset8_i, kp_shift_i);
    end
    if (update_q == UPDATE_INTEGRAL) begin
      sum_q <= rate_sum_t'(integral_q) + rate_sum_t'(integral_term_q);
    end
    if (update_q == UPDATE_RATE) begin
      sum_q <= rate_sum_t'(integral_q) + rate_sum_t'(proportional_term_q);
    end
  end

  // increment = base + rate, high word one stage behind the low word
  logic [WORD_W-1:0] increment_low_q;
  logic              increment_carry_q;
  logic [WORD_W-1:0] base_high_q;
  logic [WORD_W-1:0] rate_high_q;
  logic [      63:0] increment_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      increment_low_q   <= HG_NOMINAL_INCREMENT[WORD_W-1:0];
      increment_carry_q <= 1'b0;
      base_high_q       <= HG_NOMINAL_INCREMENT[63:WORD_W];
      rate_high_q       <= '0;
      increment_q       <= HG_NOMINAL_INCREMENT;
    end else begin
      {increment_carry_q, increment_low_q} <= {1'b0, base_increment_i[WORD_W-1:0]} + {1'b0, rate_q};
      base_high_q <= base_increment_i[63:WORD_W];
      rate_high_q <= {WORD_W{rate_q[WORD_W-1]}};
      increment_q <= {base_high_q + rate_high_q + WORD_W'(increment_carry_q), increment_low_q};
    end
  end

  // outputs
  logic synced_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      synced_q <= 1'b1;
    end else begin
      synced_q <= !enable_i || state_d == HG_SYNC_SYNCHRONIZED;
    end
  end

  assign state_o        = state_q;
  assign synced_o       = synced_q;
  assign good_o         = good_q;
  assign bad_o          = bad_q;
  assign offset8_o      = offset8_q;
  assign rate_o         = rate_q;
  assign state_change_o = state_change_q;
  assign step_valid_o   = step_valid_q;
  assign step_ns_o      = step_ns_q;
  assign increment_o    = increment_q;

  `HG_ASSERT(a_update_when_idle, clk_i, rst_ni, update |-> update_q == UPDATE_IDLE)
  `HG_ASSERT(a_step_only_before_sync, clk_i, rst_ni, step_valid_o |-> $past(state_q)
                                                     != HG_SYNC_SYNCHRONIZED)

endmodule
