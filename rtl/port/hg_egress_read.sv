module hg_egress_read
  import hg_pkg::*;
  import hg_egress_pkg::*;
#(
    parameter int unsigned BEATS = 4
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  hg_egress_ptr_t            alloc_i,
    output hg_egress_ctx_t            read_o,
    output logic                      issued_o,
    input  logic                      skip_i,
    input  hg_egress_beat_idx_t       last_beat_i,
    input  logic                [1:0] tail_words_i,
    input  logic                [2:0] tail_bytes_i,

    input  logic            cell_empty_i,
    input  hg_egress_cell_t cell_i,
    output logic            cell_pop_o,

    output logic                          data_rd_valid_o,
    input  logic                          data_rd_ready_i,
    output hg_beat_addr_t                 data_rd_addr_o,
    input  logic                          data_rd_rsp_valid_i,
    input  logic          [HG_BEAT_W-1:0] data_rd_data_i,
    input  logic                          data_rd_error_i,

    output logic               pending_empty_o,
    output hg_egress_pending_t pending_o,

    input  logic            tag_pop_i,
    output hg_egress_tag_t  tag_o,
    output logic            tag_empty_o,
    input  logic            beat_pop_i,
    output hg_egress_beat_t beat_o,
    output logic            beat_empty_o
);

  `include "hg_assert.svh"

  localparam int unsigned SLOT_W = $clog2(BEATS);

  hg_egress_ptr_t                 read_q;
  hg_egress_beat_idx_t            read_beat_q;
  logic                           read_frame;
  logic                           read_last;
  logic                           read_issue;
  logic                           read_abort;
  logic                           read_skip;
  logic                           read_done;

  logic                           tag_push;
  hg_egress_tag_t                 tag_in;
  logic                           tag_full;
  logic                [SLOT_W:0] tag_count;

  hg_egress_pending_t             pending_in;
  logic                           pending_full;
  logic                [SLOT_W:0] pending_count;

  hg_egress_beat_t                beat_in;
  logic                           beat_full;
  logic                [SLOT_W:0] beat_count;

  assign read_o            = read_q[HG_EGRESS_CTX_W-1:0];
  assign issued_o          = read_done;

  assign read_frame        = read_q != alloc_i && !skip_i;
  assign read_skip         = read_q != alloc_i && skip_i;
  assign read_last         = read_beat_q == last_beat_i;

  // a tag slot is taken when a read is issued, so every response has a place
  assign data_rd_valid_o   = read_frame && !cell_empty_i && !cell_i.broken && !tag_full;
  assign data_rd_addr_o    = {cell_i.addr, read_beat_q[0]};
  assign read_issue        = data_rd_valid_o && data_rd_ready_i;
  assign read_abort        = read_frame && !cell_empty_i && cell_i.broken && !tag_full;
  assign read_done         = (read_issue && read_last) || read_abort;

  assign cell_pop_o        = (read_issue && (read_beat_q[0] || read_last)) || read_abort;

  assign tag_push          = read_issue || read_abort;
  assign tag_in.first      = read_beat_q == '0;
  assign tag_in.second     = read_beat_q == HG_EGRESS_BEAT_W'(1);
  assign tag_in.last       = read_last || read_abort;
  assign tag_in.broken     = read_abort;
  assign tag_in.words      = read_last ? tail_words_i : 2'd3;
  assign tag_in.last_bytes = tail_bytes_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q      <= '0;
      read_beat_q <= '0;
    end else begin
      if (read_skip) begin
        read_q <= read_q + 1'b1;
      end else if (read_done) begin
        read_q      <= read_q + 1'b1;
        read_beat_q <= '0;
      end else if (read_issue) begin
        read_beat_q <= read_beat_q + 1'b1;
      end
    end
  end

  hg_egress_fifo #(
      .T    (hg_egress_tag_t),
      .DEPTH(BEATS)
  ) u_tags (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (tag_push),
      .data_i (tag_in),
      .pop_i  (tag_pop_i),
      .data_o (tag_o),
      .empty_o(tag_empty_o),
      .full_o (tag_full),
      .count_o(tag_count)
  );

  // frame and beat of every read still in flight
  assign pending_in.frame  = read_q[HG_EGRESS_CTX_W-1:0];
  assign pending_in.first  = tag_in.first;
  assign pending_in.second = tag_in.second;

  hg_egress_fifo #(
      .T    (hg_egress_pending_t),
      .DEPTH(BEATS)
  ) u_pending (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (read_issue),
      .data_i (pending_in),
      .pop_i  (data_rd_rsp_valid_i),
      .data_o (pending_o),
      .empty_o(pending_empty_o),
      .full_o (pending_full),
      .count_o(pending_count)
  );

  assign beat_in.error = data_rd_error_i;
  assign beat_in.data  = data_rd_data_i;

  hg_egress_fifo #(
      .T         (hg_egress_beat_t),
      .DEPTH     (BEATS),
      .RESET_DATA(1'b0)
  ) u_beats (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (data_rd_rsp_valid_i),
      .data_i (beat_in),
      .pop_i  (beat_pop_i),
      .data_o (beat_o),
      .empty_o(beat_empty_o),
      .full_o (beat_full),
      .count_o(beat_count)
  );

  `HG_ASSERT(a_data_held, clk_i, rst_ni,
             data_rd_valid_o && !data_rd_ready_i |=> data_rd_valid_o && $stable(data_rd_addr_o))
  `HG_INVARIANT(a_data_rsp_expected, clk_i, rst_ni, !data_rd_rsp_valid_i || !pending_empty_o)
  `HG_INVARIANT(a_beat_credit, clk_i, rst_ni, beat_count <= tag_count)
  `HG_INVARIANT(a_beat_room, clk_i, rst_ni, !data_rd_rsp_valid_i || !beat_full)
  `HG_INVARIANT(a_pending_credit, clk_i, rst_ni, pending_count <= tag_count)
  `HG_INVARIANT(a_pending_room, clk_i, rst_ni, !read_issue || !pending_full)

endmodule
