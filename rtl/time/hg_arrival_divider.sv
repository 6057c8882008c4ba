module hg_arrival_divider
  import hg_pkg::*;
(
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic         start_i,
    input hg_ns_t       dividend_i,
    input hg_cycle_ns_t divisor_i,

    output logic          done_o,
    output hg_cycle_num_t quotient_o,
    output hg_cycle_ns_t  remainder_o
);

  `include "hg_assert.svh"

  // The first step takes the top dividend bit alone, while the odd multiples
  // of the divisor are formed, and every later step takes three bits. A step
  // is one 33-bit subtract per multiple and a select.
  localparam int unsigned DIGIT_W = 3;
  localparam int unsigned MULTIPLES = 2 ** DIGIT_W;
  localparam int unsigned STEPS = 1 + (HG_NS_W - 1) / DIGIT_W;
  localparam int unsigned STEP_W = $clog2(STEPS);
  localparam int unsigned TRIAL_W = HG_CYCLE_NS_W + DIGIT_W;

  typedef logic [TRIAL_W-1:0] trial_t;

  // control
  logic              busy_q;
  logic              done_q;
  logic [STEP_W-1:0] steps_q;
  logic              first;

  assign first = steps_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      done_q  <= 1'b0;
      steps_q <= '0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        busy_q  <= 1'b1;
        steps_q <= '0;
      end else if (busy_q) begin
        steps_q <= steps_q + 1'b1;
        if (steps_q == STEP_W'(STEPS - 1)) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  // The dividend bits still to be taken sit above the quotient bits found so
  // far, and the register ends up holding the whole quotient.
  hg_ns_t       bits_q;
  hg_cycle_ns_t divisor_q;
  hg_cycle_ns_t remainder_q;
  trial_t       times_3_q;
  trial_t       times_5_q;
  trial_t       times_7_q;

  // multiples of the divisor
  trial_t       divisor;
  trial_t       multiple    [MULTIPLES];

  assign divisor = trial_t'(divisor_q);

  always_comb begin
    multiple[0] = '0;
    multiple[1] = divisor;
    multiple[2] = divisor << 1;
    multiple[3] = times_3_q;
    multiple[4] = divisor << 2;
    multiple[5] = times_5_q;
    multiple[6] = times_3_q << 1;
    multiple[7] = times_7_q;
  end

  // digit step
  trial_t                     trial;
  logic         [  TRIAL_W:0] difference[MULTIPLES];
  logic         [MULTIPLES:0] fits;
  logic         [DIGIT_W-1:0] digit;
  hg_cycle_ns_t               reduced;

  assign trial = {remainder_q, bits_q[HG_NS_W-1-:DIGIT_W]};

  always_comb begin
    fits[0]         = 1'b1;
    fits[MULTIPLES] = 1'b0;
    for (int k = 0; k < int'(MULTIPLES); k++) begin
      difference[k] = {1'b0, trial} - {1'b0, multiple[k]};
      if (k > 0) begin
        fits[k] = !difference[k][TRIAL_W];
      end
    end
  end

  // the multiples that fit run from 0 up, and the last of them is the digit
  always_comb begin
    digit   = '0;
    reduced = '0;
    for (int k = 0; k < int'(MULTIPLES); k++) begin
      if (fits[k] && !fits[k+1]) begin
        digit |= DIGIT_W'(k);
        reduced |= difference[k][HG_CYCLE_NS_W-1:0];
      end
    end
  end

  // first step, on the top bit
  logic top_bit;
  logic top_fits;

  assign top_bit  = bits_q[HG_NS_W-1];
  assign top_fits = hg_cycle_ns_t'(top_bit) >= divisor_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      bits_q      <= dividend_i;
      divisor_q   <= divisor_i;
      remainder_q <= '0;
    end else if (busy_q && first) begin
      bits_q      <= {bits_q[HG_NS_W-2:0], top_fits};
      remainder_q <= top_fits ? '0 : hg_cycle_ns_t'(top_bit);
      times_3_q   <= divisor + (divisor << 1);
      times_5_q   <= divisor + (divisor << 2);
      times_7_q   <= (divisor << 3) - divisor;
    end else if (busy_q) begin
      bits_q      <= {bits_q[HG_NS_W-1-DIGIT_W:0], digit};
      remainder_q <= reduced;
    end
  end

  assign done_o      = done_q;
  assign quotient_o  = bits_q[HG_CYCLE_NUM_W-1:0];
  assign remainder_o = remainder_q;

  // checks
  if ((HG_NS_W - 1) % DIGIT_W != 0) begin : g_bad_digits
    $error("the dividend must be one bit and whole digits");
  end

  // Only the low quotient word is kept, so the result is checked modulo 2^32:
  // quotient x divisor + remainder gives the low dividend word.
  logic [HG_CYCLE_NUM_W-1:0] dividend_low_q;
  logic [HG_CYCLE_NUM_W-1:0] rebuilt;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      dividend_low_q <= dividend_i[HG_CYCLE_NUM_W-1:0];
    end
  end

  assign rebuilt = HG_CYCLE_NUM_W'(quotient_o * HG_CYCLE_NUM_W'(divisor_q))
                   + HG_CYCLE_NUM_W'(remainder_q);

  `HG_ASSERT(a_divisor_nonzero, clk_i, rst_ni, start_i |-> divisor_i != '0)
  `HG_ASSERT(a_start_idle, clk_i, rst_ni, start_i |-> !busy_q)
  `HG_INVARIANT(a_remainder_below_divisor, clk_i, rst_ni, !busy_q || remainder_q < divisor_q)
  `HG_INVARIANT(a_remainder_final, clk_i, rst_ni, !done_q || remainder_q < divisor_q)
  `HG_INVARIANT(a_quotient_rebuilds, clk_i, rst_ni, !done_q || rebuilt == dividend_low_q)

endmodule
