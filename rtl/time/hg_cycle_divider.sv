module hg_cycle_divider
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

  localparam int unsigned STEP_W = $clog2(HG_NS_W + 1);

  logic                            busy_q;
  logic                            done_q;
  logic          [     STEP_W-1:0] steps_q;
  hg_ns_t                          dividend_q;
  hg_cycle_ns_t                    divisor_q;
  hg_cycle_ns_t                    remainder_q;
  hg_cycle_num_t                   quotient_q;
  logic          [HG_CYCLE_NS_W:0] trial;
  logic          [HG_CYCLE_NS_W:0] difference;
  logic                            fits;

  // one quotient bit per cycle, most significant first
  assign trial      = {remainder_q, dividend_q[HG_NS_W-1]};
  assign difference = trial - {1'b0, divisor_q};
  assign fits       = !difference[HG_CYCLE_NS_W];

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
        if (steps_q == STEP_W'(HG_NS_W - 1)) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      dividend_q  <= dividend_i;
      divisor_q   <= divisor_i;
      remainder_q <= '0;
      quotient_q  <= '0;
    end else if (busy_q) begin
      dividend_q  <= dividend_q << 1;
      remainder_q <= fits ? difference[HG_CYCLE_NS_W-1:0] : trial[HG_CYCLE_NS_W-1:0];
      quotient_q  <= {quotient_q[HG_CYCLE_NUM_W-2:0], fits};
    end
  end

  assign done_o      = done_q;
  assign quotient_o  = quotient_q;
  assign remainder_o = remainder_q;

  `HG_ASSERT(a_divisor_nonzero, clk_i, rst_ni, start_i |-> divisor_i != '0)
  `HG_INVARIANT(a_remainder_below_divisor, clk_i, rst_ni, !done_q || remainder_q < divisor_q)

endmodule
