module hg_counter_arbiter #(
    parameter  int unsigned REQUESTS = 4,
    localparam int unsigned INDEX_W  = (REQUESTS > 1) ? $clog2(REQUESTS) : 1
) (
    input  logic                clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input  logic                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                enable_i,
    input  logic [REQUESTS-1:0] request_i,
    output logic [REQUESTS-1:0] grant_o,
    output logic                grant_valid_o
);

  `include "hg_assert.svh"

  // requests above the last grant win first
  logic [REQUESTS-1:0] above_q;
  logic [REQUESTS-1:0] masked;
  logic [REQUESTS-1:0] candidates;
  logic [ INDEX_W-1:0] grant_index;

  assign masked     = request_i & above_q;
  assign candidates = (masked != '0) ? masked : request_i;

  always_comb begin
    grant_o     = '0;
    grant_index = '0;
    for (int index = REQUESTS - 1; index >= 0; index--) begin
      if (candidates[index]) begin
        grant_o        = '0;
        grant_o[index] = 1'b1;
        grant_index    = INDEX_W'(index);
      end
    end
    if (!enable_i) begin
      grant_o = '0;
    end
  end

  assign grant_valid_o = enable_i && (request_i != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '0;
    end else if (grant_valid_o) begin
      for (int index = 0; index < REQUESTS; index++) begin
        above_q[index] <= (INDEX_W'(index) > grant_index);
      end
    end
  end

  `HG_INVARIANT(a_arb_onehot, clk_i, rst_ni, $onehot0(grant_o))
  `HG_INVARIANT(a_arb_granted, clk_i, rst_ni, (grant_o & ~request_i) == '0)

endmodule
