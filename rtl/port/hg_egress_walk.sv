module hg_egress_walk
  import hg_pkg::*;
  import hg_egress_pkg::*;
#(
    parameter int unsigned CELL_SLOTS = 4
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  hg_egress_ptr_t alloc_i,
    output hg_egress_ctx_t walk_o,
    input  logic           skip_i,
    input  hg_cell_t       handle_i,
    input  hg_cell_count_t links_i,

    output logic     link_rd_valid_o,
    input  logic     link_rd_ready_i,
    output hg_cell_t link_rd_cell_o,
    input  logic     link_rd_rsp_valid_i,
    input  hg_cell_t link_rd_next_i,
    input  logic     link_rd_broken_i,

    input  logic            cell_pop_i,
    output hg_egress_cell_t cell_o,
    output logic            cell_empty_o
);

  `include "hg_assert.svh"

  localparam int unsigned SLOT_W = $clog2(CELL_SLOTS);

  // chain walk, one link read in flight
  hg_egress_ptr_t             walk_q;
  logic                       walk_busy_q;
  logic                       walk_busy_d;
  hg_cell_count_t             walk_left_q;
  hg_cell_count_t             walk_left_d;
  hg_cell_t                   walk_cell_q;
  hg_cell_t                   walk_cell_d;
  logic                       link_req_q;
  logic                       link_req_d;
  logic                       link_wait_q;
  logic                       link_wait_d;
  logic                       walk_advance;

  logic                       cell_push;
  hg_egress_cell_t            cell_in;
  logic                       cell_full;
  logic            [SLOT_W:0] cell_count;
  logic                       cell_room;

  assign walk_o = walk_q[HG_EGRESS_CTX_W-1:0];
  assign cell_room = cell_count < (SLOT_W + 1)'(CELL_SLOTS);

  // the walker pushes nothing while its read waits, so this stays high once raised
  assign link_rd_valid_o = link_req_q && cell_room;
  assign link_rd_cell_o = walk_cell_q;

  always_comb begin
    walk_busy_d  = walk_busy_q;
    walk_left_d  = walk_left_q;
    walk_cell_d  = walk_cell_q;
    link_req_d   = link_req_q;
    link_wait_d  = link_wait_q;
    walk_advance = 1'b0;
    cell_push    = 1'b0;
    cell_in      = '0;

    if (link_rd_valid_o && link_rd_ready_i) begin
      link_req_d  = 1'b0;
      link_wait_d = 1'b1;
    end

    if (link_rd_rsp_valid_i) begin
      link_wait_d    = 1'b0;
      cell_push      = 1'b1;
      cell_in.addr   = link_rd_next_i;
      cell_in.broken = link_rd_broken_i;
      if (link_rd_broken_i || walk_left_q == hg_cell_count_t'(1)) begin
        walk_busy_d  = 1'b0;
        walk_advance = 1'b1;
      end else begin
        walk_left_d = walk_left_q - 1'b1;
        walk_cell_d = link_rd_next_i;
        link_req_d  = 1'b1;
      end
    end else if (!walk_busy_q && walk_q != alloc_i) begin
      if (skip_i) begin
        walk_advance = 1'b1;
      end else if (cell_room) begin
        cell_push    = 1'b1;
        cell_in.addr = handle_i;
        if (links_i == '0) begin
          walk_advance = 1'b1;
        end else begin
          walk_busy_d = 1'b1;
          walk_left_d = links_i;
          walk_cell_d = handle_i;
          link_req_d  = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q      <= '0;
      walk_busy_q <= 1'b0;
      walk_left_q <= '0;
      walk_cell_q <= '0;
      link_req_q  <= 1'b0;
      link_wait_q <= 1'b0;
    end else begin
      walk_busy_q <= walk_busy_d;
      walk_left_q <= walk_left_d;
      walk_cell_q <= walk_cell_d;
      link_req_q  <= link_req_d;
      link_wait_q <= link_wait_d;
      if (walk_advance) walk_q <= walk_q + 1'b1;
    end
  end

  hg_egress_fifo #(
      .T    (hg_egress_cell_t),
      .DEPTH(CELL_SLOTS)
  ) u_cells (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (cell_push),
      .data_i (cell_in),
      .pop_i  (cell_pop_i),
      .data_o (cell_o),
      .empty_o(cell_empty_o),
      .full_o (cell_full),
      .count_o(cell_count)
  );

  `HG_ASSERT(a_link_held, clk_i, rst_ni,
             link_rd_valid_o && !link_rd_ready_i |=> link_rd_valid_o && $stable(link_rd_cell_o))
  `HG_INVARIANT(a_link_rsp_expected, clk_i, rst_ni, !link_rd_rsp_valid_i || link_wait_q)
  `HG_INVARIANT(a_cell_credit, clk_i, rst_ni, !link_rd_rsp_valid_i || !cell_full)
  `HG_INVARIANT(a_walk_behind_alloc, clk_i, rst_ni, !walk_busy_q || walk_q != alloc_i)

endmodule
