module hg_arrival_cycle
  import hg_pkg::*;
(
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // only the cycle fields and the low words of both times are used
    /* verilator lint_off UNUSEDSIGNAL */
    input hg_timebus_t timebus_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // held until done, with the arrival's times
    input logic        request_i,
    input logic [31:0] ns_i,
    input logic [31:0] continuous_ns_i,

    output logic          done_o,
    output hg_cycle_num_t cycle_num_o,
    output hg_cycle_ns_t  cycle_ns_o
);

  `include "hg_assert.svh"

  localparam int unsigned WORD_W = 32;
  localparam int unsigned SPAN_W = WORD_W + 2;

  typedef logic [WORD_W-1:0] word_t;
  typedef logic signed [SPAN_W-1:0] span_t;

  typedef enum logic [2:0] {
    PLACE_IDLE,
    PLACE_AGE,
    PLACE_CHOOSE,
    PLACE_OFFSET,
    PLACE_BORROW
  } place_e;

  place_e        state_q;
  word_t         now_q;
  word_t         arrival_q;
  word_t         continuous_now_q;
  word_t         continuous_arrival_q;
  word_t         age_q;
  word_t         continuous_age_q;
  hg_cycle_num_t num_q;
  hg_cycle_ns_t  ns_q;
  hg_cycle_ns_t  len_q;
  span_t         offset_q;
  logic          done;

  assign done = state_q == PLACE_BORROW && !offset_q[SPAN_W-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PLACE_IDLE;
    end else begin
      unique case (state_q)
        PLACE_IDLE:   if (request_i && timebus_i.cycle_valid) state_q <= PLACE_AGE;
        PLACE_AGE:    state_q <= PLACE_CHOOSE;
        PLACE_CHOOSE: state_q <= PLACE_OFFSET;
        PLACE_OFFSET: state_q <= PLACE_BORROW;
        PLACE_BORROW: if (done) state_q <= PLACE_IDLE;
        default:      state_q <= PLACE_IDLE;
      endcase
    end
  end

  // The position of the arrival is the current one less the continuous time
  // since the arrival, so a step or set after the arrival moves it into the
  // new timeline. The two times differ in their fraction of a ns, so the age
  // in synchronized time is taken where both ages agree within 1 ns, which
  // keeps an arrival right at a cycle start in its own cycle. One cluster
  // cycle is borrowed per core cycle.
  word_t age_gap;

  assign age_gap = age_q - continuous_age_q + 1'b1;

  always_ff @(posedge clk_i) begin
    unique case (state_q)
      PLACE_IDLE: begin
        now_q                <= timebus_i.now.ns[WORD_W-1:0];
        arrival_q            <= ns_i;
        continuous_now_q     <= timebus_i.continuous_ns[WORD_W-1:0];
        continuous_arrival_q <= continuous_ns_i;
        num_q                <= timebus_i.cycle_num;
        ns_q                 <= timebus_i.cycle_ns;
        len_q                <= timebus_i.cycle_len_ns;
      end
      PLACE_AGE: begin
        age_q            <= now_q - arrival_q;
        continuous_age_q <= continuous_now_q - continuous_arrival_q;
      end
      PLACE_CHOOSE: begin
        if (age_gap > 32'd2) begin
          age_q <= continuous_age_q;
        end
      end
      PLACE_OFFSET: begin
        offset_q <= span_t'(ns_q) - span_t'(age_q);
        if (len_q == '0) begin
          offset_q <= '0;
          num_q    <= '0;
        end
      end
      PLACE_BORROW: begin
        if (!done) begin
          offset_q <= offset_q + span_t'(len_q);
          num_q    <= num_q - 1'b1;
        end
      end
      default: ;
    endcase
  end

  assign done_o      = done;
  assign cycle_num_o = num_q;
  assign cycle_ns_o  = hg_cycle_ns_t'(offset_q);

  `HG_ASSERT_IMPLIES(a_request_held, clk_i, rst_ni, state_q != PLACE_IDLE, request_i)
  `HG_ASSERT_IMPLIES(a_placed_in_cycle, clk_i, rst_ni, done && len_q != '0,
                     offset_q < span_t'(len_q))

endmodule
