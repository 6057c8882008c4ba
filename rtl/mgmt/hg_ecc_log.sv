module hg_ecc_log
  import hg_pkg::*;
#(
    parameter hg_ram_id_e RAM = HG_RAM_DATA,
    parameter int unsigned SOURCES = 12
) (
    input logic                        clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic                        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic          [SOURCES-1:0] event_valid_i,
    input hg_ecc_event_t [SOURCES-1:0] event_i,
    input logic                        clear_i,

    output logic        correctable_o,
    output logic        uncorrectable_o,
    output logic [31:0] correctable_count_o,
    output logic [31:0] uncorrectable_count_o,
    output logic [31:0] first_o,
    output logic [31:0] last_o
);

  `include "hg_assert.svh"

  localparam int unsigned TALLY_W = $clog2(SOURCES + 1);

  // events of this ram, lowest source first
  logic [SOURCES-1:0] match;
  logic [TALLY_W-1:0] correctable_tally;
  logic [TALLY_W-1:0] uncorrectable_tally;
  logic [       31:0] first_word;
  logic [       31:0] last_word;

  always_comb begin
    correctable_tally   = '0;
    uncorrectable_tally = '0;
    first_word          = '0;
    last_word           = '0;
    for (int source = 0; source < SOURCES; source++) begin
      match[source] = event_valid_i[source] && (event_i[source].ram == RAM);
      if (match[source]) begin
        if (event_i[source].uncorrectable) begin
          uncorrectable_tally = uncorrectable_tally + 1'b1;
        end else begin
          correctable_tally = correctable_tally + 1'b1;
        end
        last_word = {
          1'b1,
          event_i[source].uncorrectable,
          4'd0,
          event_i[source].syndrome,
          event_i[source].address
        };
      end
    end
    for (int source = SOURCES - 1; source >= 0; source--) begin
      if (match[source]) begin
        first_word = {
          1'b1,
          event_i[source].uncorrectable,
          4'd0,
          event_i[source].syndrome,
          event_i[source].address
        };
      end
    end
  end

  logic               any_q;
  logic [TALLY_W-1:0] correctable_tally_q;
  logic [TALLY_W-1:0] uncorrectable_tally_q;
  logic [       31:0] first_word_q;
  logic [       31:0] last_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      any_q                 <= 1'b0;
      correctable_tally_q   <= '0;
      uncorrectable_tally_q <= '0;
      first_word_q          <= '0;
      last_word_q           <= '0;
    end else begin
      any_q                 <= (match != '0);
      correctable_tally_q   <= correctable_tally;
      uncorrectable_tally_q <= uncorrectable_tally;
      first_word_q          <= first_word;
      last_word_q           <= last_word;
    end
  end

  // log update, counts saturate
  logic [31:0] correctable_count_q;
  logic [31:0] uncorrectable_count_q;
  logic [31:0] first_q;
  logic [31:0] last_q;
  logic [32:0] correctable_sum;
  logic [32:0] uncorrectable_sum;
  logic [31:0] correctable_base;
  logic [31:0] uncorrectable_base;
  logic        first_valid;

  assign correctable_base   = clear_i ? '0 : correctable_count_q;
  assign uncorrectable_base = clear_i ? '0 : uncorrectable_count_q;
  assign correctable_sum    = {1'b0, correctable_base} + 33'(correctable_tally_q);
  assign uncorrectable_sum  = {1'b0, uncorrectable_base} + 33'(uncorrectable_tally_q);
  assign first_valid        = first_q[31] && !clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      correctable_count_q   <= '0;
      uncorrectable_count_q <= '0;
      first_q               <= '0;
      last_q                <= '0;
    end else begin
      correctable_count_q   <= correctable_sum[32] ? '1 : correctable_sum[31:0];
      uncorrectable_count_q <= uncorrectable_sum[32] ? '1 : uncorrectable_sum[31:0];
      if (any_q) begin
        last_q <= last_word_q;
        if (!first_valid) begin
          first_q <= first_word_q;
        end
      end else if (clear_i) begin
        first_q <= '0;
        last_q  <= '0;
      end
    end
  end

  assign correctable_o         = any_q && (correctable_tally_q != '0);
  assign uncorrectable_o       = any_q && (uncorrectable_tally_q != '0);
  assign correctable_count_o   = correctable_count_q;
  assign uncorrectable_count_o = uncorrectable_count_q;
  assign first_o               = first_q;
  assign last_o                = last_q;

  `HG_INVARIANT(a_ecc_tally_any, clk_i, rst_ni,
                any_q == ((correctable_tally_q + uncorrectable_tally_q) != '0))
  `HG_INVARIANT(a_ecc_first_before_last, clk_i, rst_ni, first_q[31] == last_q[31])

endmodule
