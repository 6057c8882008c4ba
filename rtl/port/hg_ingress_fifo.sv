module hg_ingress_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic             push_i,
    input  logic [WIDTH-1:0] data_i,
    input  logic             pop_i,
    output logic [WIDTH-1:0] data_o,
    output logic             empty_o
);

  `include "hg_assert.svh"

  localparam int unsigned INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [  WIDTH-1:0] entries_q[DEPTH];
  logic [INDEX_W-1:0] read_q;
  logic [INDEX_W-1:0] write_q;
  logic [COUNT_W-1:0] count_q;
  logic               full;

  function automatic logic [INDEX_W-1:0] next_index(logic [INDEX_W-1:0] index);
    return (32'(index) == DEPTH - 1) ? '0 : index + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q  <= '0;
      write_q <= '0;
      count_q <= '0;
    end else begin
      if (push_i) begin
        write_q <= next_index(write_q);
      end
      if (pop_i) begin
        read_q <= next_index(read_q);
      end
      count_q <= count_q + COUNT_W'(push_i) - COUNT_W'(pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      entries_q[write_q] <= data_i;
    end
  end

  assign data_o  = entries_q[read_q];
  assign empty_o = count_q == '0;
  assign full    = 32'(count_q) == DEPTH;

  `HG_ASSERT(a_no_overflow, clk_i, rst_ni, push_i |-> !full || pop_i)
  `HG_ASSERT(a_no_underflow, clk_i, rst_ni, pop_i |-> !empty_o)

endmodule
