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

  // The requester after the last winner goes first. The requests after it
  // are placed below all requests in one vector and the lowest of that vector
  // wins, so the pick is a set of OR trees with no index arithmetic.
  logic [REQUESTS-1:0] after_last;
  logic [2*REQUESTS-1:0] ordered;
  logic [2*REQUESTS-1:0] first;

  always_comb begin
    for (int unsigned index = 0; index < REQUESTS; index++) begin
      after_last[index] = INDEX_W'(index) > last_q;
    end
  end

  assign ordered = {request_i, request_i & after_last};

  always_comb begin
    for (int unsigned position = 0; position < 2 * REQUESTS; position++) begin
      logic [2*REQUESTS-1:0] below;
      below = (2 * REQUESTS)'((1 << position) - 1);
      first[position] = ordered[position] && (ordered & below) == '0;
    end
  end

  assign grant_o     = first[REQUESTS-1:0] | first[2*REQUESTS-1:REQUESTS];
  assign grant_any_o = |request_i;

  always_comb begin
    grant_index_o = '0;
    for (int unsigned index = 0; index < REQUESTS; index++) begin
      grant_index_o |= grant_o[index] ? INDEX_W'(index) : '0;
    end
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
