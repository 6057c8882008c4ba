module hg_egress_fifo #(
    parameter  type         T          = logic,
    parameter  int unsigned DEPTH      = 4,
    parameter  bit          RESET_DATA = 1'b1,
    localparam int unsigned PTR_W      = $clog2(DEPTH)
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic           push_i,
    input  T               data_i,
    input  logic           pop_i,
    output T               data_o,
    output logic           empty_o,
    output logic           full_o,
    output logic [PTR_W:0] count_o
);

  `include "hg_assert.svh"

T [DEPTH-1:0] slot_q;
  logic [PTR_W:0] write_q;
  logic [PTR_W:0] read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      read_q  <= '0;
    end else begin
      if (push_i) write_q <= write_q + 1'b1;
      if (pop_i) read_q <= read_q + 1'b1;
    end
  end

  if (RESET_DATA) begin : g_reset_data
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_q <= '0;
      end else if (push_i) begin
        slot_q[write_q[PTR_W-1:0]] <= data_i;
      end
    end
  end else begin : g_plain_data
    always_ff @(posedge clk_i) begin
      if (push_i) slot_q[write_q[PTR_W-1:0]] <= data_i;
    end
  end

  assign count_o = write_q - read_q;
  assign empty_o = write_q == read_q;
  assign full_o  = count_o == (PTR_W + 1)'(DEPTH);
  assign data_o  = slot_q[read_q[PTR_W-1:0]];

  `HG_INVARIANT(a_no_overflow, clk_i, rst_ni, !(push_i && full_o))
  `HG_INVARIANT(a_no_underflow, clk_i, rst_ni, !(pop_i && empty_o))
  `HG_INVARIANT(a_count_bound, clk_i, rst_ni, count_o <= (PTR_W + 1)'(DEPTH))

endmodule
