module hg_buffer_release
  import hg_pkg::*;
#(
    parameter int unsigned CELLS = HG_CELLS,
    parameter int unsigned RELEASE_DEPTH = 4,
    parameter int unsigned FREE_DEPTH = 4
) (
    input logic     clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic     init_done_i,
    input logic     init_wr_i,
    input hg_cell_t init_cell_i,

    input  logic        [HG_PORTS-1:0] release_valid_i,
    output logic        [HG_PORTS-1:0] release_ready_o,
    input  hg_release_t [HG_PORTS-1:0] release_i,

    input  logic     free_valid_i,
    output logic     free_ready_o,
    input  hg_free_t free_i,

    output logic     splice_valid_o,
    input  logic     splice_ready_i,
    output hg_free_t splice_o
);

  `include "hg_assert.svh"

  localparam int unsigned CELL_AW = $clog2(CELLS);
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned RELEASE_PTR_W = $clog2(RELEASE_DEPTH);
  localparam int unsigned FREE_PTR_W = $clog2(FREE_DEPTH);

  typedef logic [COUNT_W-1:0] refcount_t;

  typedef struct packed {
    logic        valid;
    hg_release_t request;
  } stage_t;

  stage_t                       stage1_q;
  stage_t                       stage2_q;

  // completed chains and admission drops wait here for a splice
  hg_free_t [RELEASE_DEPTH-1:0] release_fifo_q;
  logic     [RELEASE_PTR_W-1:0] release_read_q;
  logic     [RELEASE_PTR_W-1:0] release_write_q;
  logic     [  RELEASE_PTR_W:0] release_count_q;
  hg_free_t [   FREE_DEPTH-1:0] free_fifo_q;
  logic     [   FREE_PTR_W-1:0] free_read_q;
  logic     [   FREE_PTR_W-1:0] free_write_q;
  logic     [     FREE_PTR_W:0] free_count_q;

  // a release is taken only when every request in flight can still complete
  logic                         release_room;
  logic     [     HG_PORTS-1:0] grant;
  hg_port_t                     grant_port;
  logic                         grant_any;

  assign release_room = init_done_i
                     && (release_count_q + (RELEASE_PTR_W + 1)'(stage1_q.valid)
                         + (RELEASE_PTR_W + 1)'(stage2_q.valid)
                         < (RELEASE_PTR_W + 1)'(RELEASE_DEPTH));

  hg_buffer_arbiter #(
      .REQUESTS(HG_PORTS)
  ) u_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (release_valid_i & {HG_PORTS{release_room}}),
      .grant_o      (grant),
      .grant_index_o(grant_port),
      .grant_any_o  (grant_any)
  );

  assign release_ready_o = grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_q <= '0;
      stage2_q <= '0;
    end else begin
      stage1_q.valid   <= grant_any;
      stage1_q.request <= release_i[grant_port];
      stage2_q         <= stage1_q;
    end
  end

  // reference counts, with the last write forwarded because the RAM read for
  // the next request was made in the same cycle as that write
  refcount_t stored_count;
  logic      forward_q;
  hg_cell_t  forward_handle_q;
  refcount_t forward_count_q;
  refcount_t current_count;
  refcount_t counted;
  logic      complete;
  refcount_t written_count;

  assign current_count = (forward_q && forward_handle_q == stage2_q.request.handle)
                       ? forward_count_q : stored_count;
  assign counted = current_count + 1'b1;
  assign complete = stage2_q.valid && counted == refcount_t'(stage2_q.request.destinations);
  assign written_count = complete ? '0 : counted;

  hg_ram_1r1w #(
      .DEPTH(CELLS),
      .WIDTH(COUNT_W)
  ) u_refcount_ram (
      .clk_i    (clk_i),
      .wr_en_i  (init_wr_i || stage2_q.valid),
      .wr_addr_i(init_wr_i ? init_cell_i[CELL_AW-1:0] : stage2_q.request.handle[CELL_AW-1:0]),
      .wr_data_i(init_wr_i ? '0 : written_count),
      .rd_en_i  (stage1_q.valid),
      .rd_addr_i(stage1_q.request.handle[CELL_AW-1:0]),
      .rd_data_o(stored_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_q        <= 1'b0;
      forward_handle_q <= '0;
      forward_count_q  <= '0;
    end else begin
      forward_q        <= stage2_q.valid;
      forward_handle_q <= stage2_q.request.handle;
      forward_count_q  <= written_count;
    end
  end

  // splice queues, served alternately
  logic     release_pop;
  logic     free_pop;
  logic     free_push;
  logic     prefer_free_q;
  hg_free_t completed;

  assign completed.head    = stage2_q.request.handle;
  assign completed.tail    = stage2_q.request.tail;
  assign completed.cells   = stage2_q.request.cells;
  assign completed.in_port = stage2_q.request.in_port;
  assign completed.tclass  = stage2_q.request.tclass;

  assign free_ready_o = init_done_i && free_count_q < (FREE_PTR_W + 1)'(FREE_DEPTH);
  assign free_push    = free_valid_i && free_ready_o;

  always_comb begin
    release_pop = 1'b0;
    free_pop    = 1'b0;
    if (free_count_q != '0 && (prefer_free_q || release_count_q == '0)) begin
      free_pop = splice_ready_i;
    end else if (release_count_q != '0) begin
      release_pop = splice_ready_i;
    end
  end

  assign splice_valid_o = release_count_q != '0 || free_count_q != '0;
  assign splice_o       = (free_count_q != '0 && (prefer_free_q || release_count_q == '0))
                        ? free_fifo_q[free_read_q] : release_fifo_q[release_read_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_read_q  <= '0;
      release_write_q <= '0;
      release_count_q <= '0;
      free_read_q     <= '0;
      free_write_q    <= '0;
      free_count_q    <= '0;
      prefer_free_q   <= 1'b0;
    end else begin
      release_read_q <= release_read_q + RELEASE_PTR_W'(release_pop);
      release_write_q <= release_write_q + RELEASE_PTR_W'(complete);
      release_count_q <= release_count_q + (RELEASE_PTR_W + 1)'(complete)
                       - (RELEASE_PTR_W + 1)'(release_pop);
      free_read_q <= free_read_q + FREE_PTR_W'(free_pop);
      free_write_q <= free_write_q + FREE_PTR_W'(free_push);
      free_count_q <= free_count_q + (FREE_PTR_W + 1)'(free_push) - (FREE_PTR_W + 1)'(free_pop);
      if (release_pop) prefer_free_q <= 1'b1;
      if (free_pop) prefer_free_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (complete) release_fifo_q[release_write_q] <= completed;
    if (free_push) free_fifo_q[free_write_q] <= free_i;
  end

  `HG_INVARIANT(a_release_fifo_bounded, clk_i, rst_ni,
                release_count_q <= (RELEASE_PTR_W + 1)'(RELEASE_DEPTH))
  `HG_INVARIANT(a_free_fifo_bounded, clk_i, rst_ni, free_count_q <= (FREE_PTR_W + 1)'(FREE_DEPTH))
  `HG_INVARIANT(a_count_below_destinations, clk_i, rst_ni,
                !stage2_q.valid || current_count < refcount_t'(stage2_q.request.destinations))
  `HG_ASSERT(
      a_destinations_legal, clk_i, rst_ni,
      !stage2_q.valid || (stage2_q.request.destinations != '0 && 32'(stage2_q.request.destinations) <= HG_PORTS))
  `HG_ASSERT_NEXT(a_free_held, clk_i, rst_ni, free_valid_i && !free_ready_o, free_valid_i)
  `HG_ASSERT(a_free_not_empty, clk_i, rst_ni, !free_valid_i || free_i.cells != '0)

endmodule
