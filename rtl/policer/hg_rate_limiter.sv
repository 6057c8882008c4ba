module hg_rate_limiter
  import hg_pkg::*;
(
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input hg_rate_cfg_t [1:0][HG_PORTS-1:0] rate_i,
    input logic                             active_bank_i,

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

  // only the buckets of the active bank refill
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= active_bank_i;
    end
  end

  // buckets, one per bank and ingress port
  logic   [1:0][HG_PORTS-1:0] enabled;
  level_t [1:0][HG_PORTS-1:0] level_q;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    for (genvar port = 0; port < HG_PORTS; port++) begin : g_port
      localparam logic BANK = (bank == 1);

      hg_rate_cfg_t                  rate_in;
      hg_rate_cfg_t                  rate_q;
      logic         [FRACTION_W-1:0] fraction_q;
      wide_t                         threshold_q;
      wide_t                         threshold_carry_q;
      logic         [  FRACTION_W:0] fraction_sum;
      logic                          carry;
      wide_t                         debit;
      wide_t                         whole;
      wide_t                         refilled;
      wide_t                         refilled_carry;
      wide_t                         topped;
      logic                          full;
      wide_t                         level_d;
      logic         [FRACTION_W-1:0] fraction_d;

      // A bucket whose bank is not active sees a rate of 0, so it keeps its
      // level and fraction and is still cut to a lowered burst. The gate is
      // folded into the operand inversion of the threshold subtraction.
      always_comb begin
        rate_in = rate_i[bank][port];
        if (active_q != BANK) begin
          rate_in.rate = '0;
        end
      end

      // The configuration is registered together with the thresholds derived
      // from it, so the bucket never sees one without the other. Reset leaves
      // a full bucket of the largest size, which the first configured cycle
      // cuts to burst.
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          rate_q            <= '{enable: 1'b1, rate: '0, burst: '1};
          threshold_q       <= wide_t'(level_t'('1));
          threshold_carry_q <= wide_t'(level_t'('1)) - wide_t'(1);
        end else begin
          rate_q <= rate_in;
          threshold_q <= wide_t'(rate_in.burst) - wide_t'(rate_in.rate[RATE_W-1:FRACTION_W]);
          threshold_carry_q <= wide_t'(rate_in.burst)
                             - wide_t'(rate_in.rate[RATE_W-1:FRACTION_W]) - wide_t'(1);
        end
      end

      always_comb begin
        debit = '0;
        if (debit_q && (debit_bank_q == BANK) && (debit_port_q == hg_port_t'(port))) begin
          debit = wide_t'(debit_length_q);
        end
      end

      // both outcomes of the fraction carry are formed side by side, so the
      // carry only selects between them
      assign fraction_sum   = {1'b0, fraction_q} + {1'b0, rate_q.rate[FRACTION_W-1:0]};
      assign carry          = fraction_sum[FRACTION_W];
      assign whole          = wide_t'(rate_q.rate[RATE_W-1:FRACTION_W]);
      assign refilled       = wide_t'(level_q[bank][port]) + whole - debit;
      assign refilled_carry = wide_t'(level_q[bank][port]) + whole + wide_t'(1) - debit;
      assign topped         = wide_t'(rate_q.burst) - debit;

      always_comb begin
        if (carry) begin
          full = wide_t'(level_q[bank][port]) >= threshold_carry_q;
        end else begin
          full = wide_t'(level_q[bank][port]) >= threshold_q;
        end
      end

      // a full bucket drops the fraction too, so it holds exactly burst bytes
      always_comb begin
        level_d    = carry ? refilled_carry : refilled;
        fraction_d = fraction_sum[FRACTION_W-1:0];
        if (full) begin
          level_d    = topped;
          fraction_d = '0;
        end
        if (level_d < 0) begin
          level_d    = '0;
          fraction_d = '0;
        end
        if (!rate_q.enable) begin
          level_d    = wide_t'(rate_q.burst);
          fraction_d = '0;
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          fraction_q          <= '0;
          level_q[bank][port] <= '1;
        end else begin
          fraction_q          <= fraction_d;
          level_q[bank][port] <= level_t'(level_d);
        end
      end

      assign enabled[bank][port] = rate_q.enable;

`ifndef SYNTHESIS
      level_t burst_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          burst_q <= '1;
        end else begin
          burst_q <= rate_q.burst;
        end
      end

      `HG_INVARIANT(level_capped, clk_i, rst_ni, level_q[bank][port] <= burst_q)
`endif
    end
  end

  assign query_pass_o    = !enabled[query_bank_i][query_port_i]
                        || (level_q[query_bank_i][query_port_i] >= level_t'(query_length_i));
  assign query_blocked_o = debit_q && debit_port_q == query_port_i && debit_bank_q == query_bank_i;

  `HG_ASSERT(debit_after_pass, clk_i, rst_ni, debit_valid_i |-> query_pass_o && !query_blocked_o)

endmodule
