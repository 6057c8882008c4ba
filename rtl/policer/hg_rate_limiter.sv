module hg_rate_limiter
  import hg_pkg::*;
(
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input hg_rate_cfg_t [1:0][HG_PORTS-1:0] rate_i,

    input  hg_port_t query_port_i,
    input  logic     query_bank_i,
    input  hg_len_t  query_length_i,
    output logic     query_pass_o,
    output logic     query_blocked_o,

    input logic     debit_valid_i,
    input hg_port_t debit_port_i,
    input logic     debit_bank_i,
    input hg_len_t  debit_length_i
);

  `include "hg_assert.svh"

  localparam int unsigned LEVEL_W = 24;
  localparam int unsigned FRACTION_W = 16;
  localparam int unsigned RATE_W = 24;
  localparam int unsigned WHOLE_W = RATE_W - FRACTION_W;

  typedef logic [LEVEL_W-1:0] level_t;
  typedef logic signed [LEVEL_W+1:0] wide_t;

  // the debit lands one cycle after the check, so a check of the same bucket
  // in that cycle waits for it
  logic     debit_q;
  hg_port_t debit_port_q;
  logic     debit_bank_q;
  hg_len_t  debit_length_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      debit_q <= 1'b0;
    end else begin
      debit_q <= debit_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    debit_port_q   <= debit_port_i;
    debit_bank_q   <= debit_bank_i;
    debit_length_q <= debit_length_i;
  end

  // buckets, one per bank and ingress port
  level_t [1:0][HG_PORTS-1:0] level_q;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    for (genvar port = 0; port < HG_PORTS; port++) begin : g_port
      hg_rate_cfg_t                  rate;
      logic         [FRACTION_W-1:0] fraction_q;
      logic                          carry_q;
      logic         [     WHOLE_W:0] refill_q;
      wide_t                         threshold_q;
      logic         [  FRACTION_W:0] fraction_sum;
      wide_t                         debit;
      wide_t                         refilled;
      wide_t                         topped;
      wide_t                         level_d;
      logic                          full;

      assign rate = rate_i[bank][port];
      assign fraction_sum = {1'b0, fraction_q} + {1'b0, rate.rate[FRACTION_W-1:0]};

      localparam logic BANK = (bank == 1);

      always_comb begin
        debit = '0;
        if (debit_q && (debit_bank_q == BANK) && (debit_port_q == hg_port_t'(port))) begin
          debit = wide_t'(debit_length_q);
        end
      end

      // refill and cap are formed in parallel against a threshold computed a
      // cycle ahead, which keeps the update to one adder deep
      assign full     = wide_t'(level_q[bank][port]) >= threshold_q;
      assign refilled = wide_t'(level_q[bank][port]) + wide_t'(refill_q) - debit;
      assign topped   = wide_t'(rate.burst) - debit;

      always_comb begin
        level_d = full ? topped : refilled;
        if (level_d < 0) begin
          level_d = '0;
        end
        if (!rate.enable) begin
          level_d = wide_t'(rate.burst);
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          fraction_q          <= '0;
          carry_q             <= 1'b0;
          refill_q            <= '0;
          threshold_q         <= '0;
          level_q[bank][port] <= '1;
        end else begin
          fraction_q <= fraction_sum[FRACTION_W-1:0];
          carry_q <= fraction_sum[FRACTION_W];
          refill_q <= {1'b0, rate.rate[RATE_W-1:FRACTION_W]} + (WHOLE_W + 1)'(carry_q);
          threshold_q         <= wide_t'(rate.burst) - wide_t'(rate.rate[RATE_W-1:FRACTION_W])
                               - wide_t'(carry_q);
          level_q[bank][port] <= level_t'(level_d);
        end
      end

`ifndef SYNTHESIS
      level_t burst_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          burst_q <= '1;
        end else begin
          burst_q <= rate.burst;
        end
      end

      `HG_INVARIANT(level_capped, clk_i, rst_ni, level_q[bank][port] <= burst_q)
`endif
    end
  end

  assign query_pass_o    = !rate_i[query_bank_i][query_port_i].enable
                        || (level_q[query_bank_i][query_port_i] >= level_t'(query_length_i));
  assign query_blocked_o = debit_q && debit_port_q == query_port_i && debit_bank_q == query_bank_i;

  `HG_ASSERT(debit_after_pass, clk_i, rst_ni, debit_valid_i |-> query_pass_o && !query_blocked_o)

endmodule
