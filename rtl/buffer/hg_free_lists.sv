module hg_free_lists
  import hg_pkg::*;
#(
    parameter int unsigned CELLS = HG_CELLS,
    parameter int unsigned LISTS = 4,
    parameter int unsigned PREFETCH = 8,
    localparam int unsigned LIST_W = $clog2(LISTS)
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic init_done_i,

    output logic                  pop_rd_valid_o,
    input  logic                  pop_rd_ready_i,
    output hg_cell_t              pop_rd_cell_o,
    output logic     [LIST_W-1:0] pop_rd_list_o,
    input  logic                  pop_rsp_valid_i,
    input  logic     [LIST_W-1:0] pop_rsp_list_i,
    input  hg_cell_t              pop_rsp_cell_i,
    input  hg_cell_t              pop_rsp_next_i,
    input  logic                  pop_rsp_broken_i,

    input  logic           splice_valid_i,
    output logic           splice_ready_o,
    input  hg_cell_t       splice_head_i,
    input  hg_cell_t       splice_tail_i,
    input  hg_cell_count_t splice_cells_i,
    input  logic           link_wr_free_i,
    output logic           splice_wr_o,
    output hg_cell_t       splice_wr_cell_o,
    output hg_cell_t       splice_wr_next_o,

    output logic     [$clog2(PREFETCH):0] alloc_count_o,
    output hg_cell_t                      alloc_cell_o,
    input  logic                          alloc_take_i,

    input  logic [HG_CELL_W:0] lost_add_i,
    output logic [HG_CELL_W:0] free_cells_o,
    output logic [HG_CELL_W:0] lost_cells_o
);

  `include "hg_assert.svh"

  localparam int unsigned COUNT_W = HG_CELL_W + 1;
  localparam int unsigned PTR_W = $clog2(PREFETCH);
  localparam int unsigned LIST_CELLS = CELLS / LISTS;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [LIST_W-1:0] list_t;
  typedef logic [PTR_W:0] fifo_count_t;

  hg_cell_t    [   LISTS-1:0] head_q;
  hg_cell_t    [   LISTS-1:0] tail_q;
  count_t      [   LISTS-1:0] count_q;
  logic        [   LISTS-1:0] pending_q;
  list_t                      pop_next_q;
  list_t                      smallest_q;
  count_t                     free_total_q;
  count_t                     lost_q;
  count_t                     out_q;

  hg_cell_t    [PREFETCH-1:0] fifo_q;
  logic        [   PTR_W-1:0] fifo_read_q;
  logic        [   PTR_W-1:0] fifo_write_q;
  fifo_count_t                fifo_count_q;

  // pop selection, rotating from the list after the last one popped
  logic                       pop_found;
  list_t                      pop_list;
  fifo_count_t                pending_total;
  logic                       pop_fire;

  always_comb begin
    pop_found = 1'b0;
    pop_list  = pop_next_q;
    for (int unsigned offset = 0; offset < LISTS; offset++) begin
      list_t candidate;
      candidate = pop_next_q + list_t'(offset);
      if (!pop_found && count_q[candidate] != '0 && !pending_q[candidate]) begin
        pop_found = 1'b1;
        pop_list  = candidate;
      end
    end

    pending_total = '0;
    for (int unsigned list = 0; list < LISTS; list++) begin
      pending_total += fifo_count_t'(pending_q[list]);
    end
  end

  assign pop_rd_valid_o = init_done_i && pop_found
                       && (fifo_count_q + pending_total < fifo_count_t'(PREFETCH));
  assign pop_rd_cell_o = head_q[pop_list];
  assign pop_rd_list_o = pop_list;
  assign pop_fire = pop_rd_valid_o && pop_rd_ready_i;

  // splice target, the smallest list when it is eligible. A list with a pop
  // in flight is skipped because the pop may be reading the tail link that
  // the splice rewrites. An empty list takes head and tail without a write.
  logic  [LISTS-1:0] eligible;
  logic              splice_found;
  list_t             splice_list;
  logic              splice_fire;
  logic              splice_to_empty;

  always_comb begin
    for (int unsigned list = 0; list < LISTS; list++) begin
      eligible[list] = !pending_q[list] && !(pop_fire && pop_list == list_t'(list));
    end

    splice_found = 1'b0;
    splice_list  = smallest_q;
    for (int unsigned offset = 0; offset < LISTS; offset++) begin
      list_t candidate;
      candidate = smallest_q + list_t'(offset);
      if (!splice_found && eligible[candidate]) begin
        splice_found = 1'b1;
        splice_list  = candidate;
      end
    end
  end

  assign splice_ready_o   = init_done_i && link_wr_free_i && splice_found;
  assign splice_fire      = splice_valid_i && splice_ready_o;
  assign splice_to_empty  = count_q[splice_list] == '0;
  assign splice_wr_o      = splice_fire && !splice_to_empty;
  assign splice_wr_cell_o = tail_q[splice_list];
  assign splice_wr_next_o = splice_head_i;

  // smallest list for the next splice
  list_t low_pair;
  list_t high_pair;
  list_t smallest_d;

  always_comb begin
    low_pair   = (count_q[1] < count_q[0]) ? list_t'(1) : list_t'(0);
    high_pair  = (count_q[3] < count_q[2]) ? list_t'(3) : list_t'(2);
    smallest_d = (count_q[high_pair] < count_q[low_pair]) ? high_pair : low_pair;
  end

  // list registers
  count_t lost_now;

  assign lost_now = (pop_rsp_valid_i && pop_rsp_broken_i) ? count_q[pop_rsp_list_i] : '0;

  // A multicast frame discarded in two queues is reported lost twice. Adds are
  // cut to the cells outside the lists that are not lost yet (out_q), and a
  // splice that returns more than that takes the surplus back from lost_q.
  logic               lost_add_cut;
  count_t             lost_added;
  logic   [COUNT_W:0] splice_surplus;
  logic               splice_over;
  count_t             lost_taken_back;
  count_t             splice_cells;

  assign splice_cells = splice_fire ? count_t'(splice_cells_i) : '0;
  assign lost_add_cut = lost_add_i > out_q;
  assign lost_added = lost_add_cut ? out_q : lost_add_i;
  assign splice_surplus  = {1'b0, count_t'(splice_cells_i)} - {1'b0, out_q}
                         - (COUNT_W + 1)'(alloc_take_i);
  assign splice_over = splice_fire && !splice_surplus[COUNT_W];
  assign lost_taken_back = splice_over ? splice_surplus[COUNT_W-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned list = 0; list < LISTS; list++) begin
        head_q[list]  <= hg_cell_t'(list);
        tail_q[list]  <= hg_cell_t'(CELLS - LISTS + list);
        count_q[list] <= count_t'(LIST_CELLS);
      end
      pending_q    <= '0;
      pop_next_q   <= '0;
      smallest_q   <= '0;
      free_total_q <= count_t'(CELLS);
      lost_q       <= '0;
      out_q        <= '0;
    end else begin
      if (pop_fire) begin
        count_q[pop_list]   <= count_q[pop_list] - 1'b1;
        pending_q[pop_list] <= 1'b1;
        pop_next_q          <= pop_list + 1'b1;
      end

      if (pop_rsp_valid_i) begin
        pending_q[pop_rsp_list_i] <= 1'b0;
        if (pop_rsp_broken_i) begin
          count_q[pop_rsp_list_i] <= '0;
        end else begin
          head_q[pop_rsp_list_i] <= pop_rsp_next_i;
        end
      end

      if (splice_fire) begin
        tail_q[splice_list] <= splice_tail_i;
        if (splice_to_empty) begin
          head_q[splice_list]  <= splice_head_i;
          count_q[splice_list] <= count_t'(splice_cells_i);
        end else begin
          count_q[splice_list] <= count_q[splice_list] + count_t'(splice_cells_i);
        end
      end

      smallest_q <= smallest_d;
      lost_q <= lost_q + lost_now + lost_added - lost_taken_back;
      free_total_q <= free_total_q - lost_now - count_t'(alloc_take_i) + splice_cells;
      out_q <= out_q + count_t'(alloc_take_i) - splice_cells + lost_taken_back - lost_added;
    end
  end

  // prefetch FIFO
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_read_q  <= '0;
      fifo_write_q <= '0;
      fifo_count_q <= '0;
    end else begin
      if (pop_rsp_valid_i) begin
        fifo_write_q <= fifo_write_q + 1'b1;
      end
      if (alloc_take_i) begin
        fifo_read_q <= fifo_read_q + 1'b1;
      end
      fifo_count_q <= fifo_count_q + fifo_count_t'(pop_rsp_valid_i) - fifo_count_t'(alloc_take_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop_rsp_valid_i) begin
      fifo_q[fifo_write_q] <= pop_rsp_cell_i;
    end
  end

  assign alloc_count_o = fifo_count_q;
  assign alloc_cell_o  = fifo_q[fifo_read_q];
  assign free_cells_o  = free_total_q;
  assign lost_cells_o  = lost_q;

  // checks
  count_t listed_total;

  always_comb begin
    listed_total = count_t'(fifo_count_q) + count_t'(pending_total);
    for (int unsigned list = 0; list < LISTS; list++) begin
      listed_total += count_q[list];
    end
  end

  `HG_INVARIANT(a_free_total_matches_lists, clk_i, rst_ni, free_total_q == listed_total)
  `HG_INVARIANT(a_free_lost_out, clk_i, rst_ni,
                32'(free_total_q) + 32'(lost_q) + 32'(out_q) == CELLS)
  `HG_ASSERT(a_lost_add_apart, clk_i, rst_ni, !(splice_fire && lost_add_i != '0))
  `HG_INVARIANT(a_prefetch_bounded, clk_i, rst_ni,
                fifo_count_q + pending_total <= fifo_count_t'(PREFETCH))
  `HG_INVARIANT(a_no_take_from_empty, clk_i, rst_ni, !alloc_take_i || fifo_count_q != '0)
  `HG_INVARIANT(a_response_expected, clk_i, rst_ni, !pop_rsp_valid_i || pending_q[pop_rsp_list_i])
  `HG_INVARIANT(a_no_splice_over_pop, clk_i, rst_ni, !splice_fire || !pending_q[splice_list])
  `HG_ASSERT(a_splice_not_empty, clk_i, rst_ni, !splice_valid_i || splice_cells_i != '0)
  `HG_ASSERT_NEXT(a_splice_stable, clk_i, rst_ni, splice_valid_i && !splice_ready_o, splice_valid_i)
  `HG_COVER(c_splice_to_empty, clk_i, rst_ni, splice_fire && splice_to_empty)

endmodule
