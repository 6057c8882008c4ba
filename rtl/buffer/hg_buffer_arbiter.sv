module hg_buffer_arbiter #(
    parameter  int unsigned REQUESTS = 9,
    localparam int unsigned INDEX_W  = (REQUESTS > 1) ? $clog2(REQUESTS) : 1
) (
    input  logic                clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input  logic                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic [REQUESTS-1:0] request_i,
    output logic [REQUESTS-1:0] grant_o,
    output logic [ INDEX_W-1:0] grant_index_o,
    output logic                grant_any_o
);

  `include "hg_assert.svh"

  logic [INDEX_W-1:0] last_q;

  // the requester after the last winner goes first
  always_comb begin
    grant_o       = '0;
    grant_index_o = '0;
    grant_any_o   = 1'b0;
    for (int unsigned offset = REQUESTS; offset >= 1; offset--) begin
      logic [INDEX_W:0] candidate;
      candidate = {1'b0, last_q} + (INDEX_W + 1)'(offset);
      if (candidate >= (INDEX_W + 1)'(REQUESTS)) begin
        candidate -= (INDEX_W + 1)'(REQUESTS);
      end
      if (request_i[candidate[INDEX_W-1:0]]) begin
        grant_any_o   = 1'b1;
        grant_index_o = candidate[INDEX_W-1:0];
      end
    end
    if (grant_any_o) grant_o[grant_index_o] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= INDEX_W'(REQUESTS - 1);
    end else if (grant_any_o) begin
      last_q <= grant_index_o;
    end
  end

  `HG_INVARIANT(a_grant_requested, clk_i, rst_ni, (grant_o & ~request_i) == '0)
  `HG_INVARIANT(a_grant_onehot, clk_i, rst_ni, (grant_o & (grant_o - 1'b1)) == '0)

endmodule
