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

  // Wide queues go into a register file. Below this size the two extra output
  // registers of the RAM form cost more than the flops they save.
  localparam int unsigned RAM_MIN_BITS = 1024;
  localparam bit USE_RAM = DEPTH * WIDTH >= RAM_MIN_BITS;

  logic [INDEX_W-1:0] read_q;
  logic [INDEX_W-1:0] read_d;
  logic [INDEX_W-1:0] write_q;
  logic [COUNT_W-1:0] count_q;
  logic               full;

  function automatic logic [INDEX_W-1:0] next_index(logic [INDEX_W-1:0] index);
    return (32'(index) == DEPTH - 1) ? '0 : index + 1'b1;
  endfunction

  assign read_d = pop_i ? next_index(read_q) : read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q  <= '0;
      write_q <= '0;
      count_q <= '0;
    end else begin
      if (push_i) begin
        write_q <= next_index(write_q);
      end
      read_q  <= read_d;
      count_q <= count_q + COUNT_W'(push_i) - COUNT_W'(pop_i);
    end
  end

  if (USE_RAM) begin : g_ram
    // The head is read a cycle ahead, from the index it will have. A word
    // pushed into that slot is not read in the same cycle but shown from a
    // bypass register, and the RAM reads it in the next cycle.
    logic             bypass;
    logic             bypass_q;
    logic [WIDTH-1:0] bypass_data_q;
    logic [WIDTH-1:0] read_word;

    assign bypass = push_i && (write_q == read_d);

    hg_ram_2clk #(
        .DEPTH        (DEPTH),
        .WIDTH        (WIDTH),
        .MAX_FLOP_BITS(0)
    ) u_entries (
        .clk_wr_i (clk_i),
        .wr_en_i  (push_i),
        .wr_addr_i(write_q),
        .wr_data_i(data_i),
        .clk_rd_i (clk_i),
        .rd_en_i  (!bypass),
        .rd_addr_i(read_d),
        .rd_data_o(read_word)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bypass_q <= 1'b0;
      end else begin
        bypass_q <= bypass;
      end
    end

    always_ff @(posedge clk_i) begin
      if (bypass) begin
        bypass_data_q <= data_i;
      end
    end

    assign data_o = bypass_q ? bypass_data_q : read_word;
  end else begin : g_flops
    logic [WIDTH-1:0] entries_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (push_i) begin
        entries_q[write_q] <= data_i;
      end
    end

    assign data_o = entries_q[read_q];
  end

  assign empty_o = count_q == '0;
  assign full    = 32'(count_q) == DEPTH;

  `HG_ASSERT(a_no_overflow, clk_i, rst_ni, push_i |-> !full || pop_i)
  `HG_ASSERT(a_no_underflow, clk_i, rst_ni, pop_i |-> !empty_o)

endmodule
