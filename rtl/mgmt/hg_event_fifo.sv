module hg_event_fifo #(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic             push_valid_i,
    output logic             push_ready_o,
    input  logic [WIDTH-1:0] push_data_i,

    output logic             pop_valid_o,
    input  logic             pop_ready_i,
    output logic [WIDTH-1:0] pop_data_o
);

  `include "hg_assert.svh"

  logic [DEPTH-1:0][WIDTH-1:0] slot_q;
  logic [INDEX_W-1:0] write_index_q;
  logic [INDEX_W-1:0] read_index_q;
  logic [INDEX_W:0] count_q;
  logic push;
  logic pop;

  assign push_ready_o = (count_q != (INDEX_W + 1)'(DEPTH));
  assign pop_valid_o = (count_q != '0);
  assign pop_data_o = slot_q[read_index_q];

  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;

  // pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_index_q <= '0;
      read_index_q  <= '0;
      count_q       <= '0;
    end else begin
      if (push) begin
        write_index_q <= (write_index_q == INDEX_W'(DEPTH - 1)) ? '0 : write_index_q + 1'b1;
      end
      if (pop) begin
        read_index_q <= (read_index_q == INDEX_W'(DEPTH - 1)) ? '0 : read_index_q + 1'b1;
      end
      count_q <= count_q + (INDEX_W + 1)'(push) - (INDEX_W + 1)'(pop);
    end
  end

  // storage
  always_ff @(posedge clk_i) begin
    if (push) begin
      slot_q[write_index_q] <= push_data_i;
    end
  end

  `HG_INVARIANT(a_fifo_count_bound, clk_i, rst_ni, count_q <= (INDEX_W + 1)'(DEPTH))
  `HG_ASSERT(a_fifo_no_overflow, clk_i, rst_ni,
             !(push_valid_i && push_ready_o && count_q == (INDEX_W + 1)'(DEPTH)))
  `HG_ASSERT(a_fifo_push_held, clk_i, rst_ni, push_valid_i && !push_ready_o |=> push_valid_i)
  `HG_ASSERT(a_fifo_push_stable, clk_i, rst_ni, push_valid_i && !push_ready_o |=> $stable
                                                (push_data_i))

endmodule
