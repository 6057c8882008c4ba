module hg_egress_backlog
  import hg_pkg::*;
  import hg_egress_pkg::*;
#(
    parameter bit IS_HOST = 1'b0,
    parameter int unsigned OUTSTANDING = 16,
    localparam int unsigned BACKLOG_W = 18,
    localparam int unsigned FRAME_OVERHEAD = IS_HOST ? 0 : HG_PREAMBLE_BYTES + HG_FCS_BYTES + HG_MAX_GAP_BYTES
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic           accept_i,
    input hg_egress_ctx_t accept_ctx_i,
    input logic           accept_counted_i,
    input hg_len_t        accept_length_i,

    input hg_egress_ctx_t out_ctx_i,
    input logic           out_launch_i,
    input hg_count_t      out_launch_count_i,
    input hg_len_t        out_length_i,
    input logic           first_load_i,
    input logic           frame_event_i,
    input hg_count_t      now_count_i,

    input logic    tx_live_i,
    input logic    tx_push_i,
    input logic    tx_cut_i,
    input logic    tx_eof_i,
    input hg_len_t tx_length_i,
    input logic    tx_ended_i,

    output logic [BACKLOG_W-1:0] backlog_o
);

  `include "hg_assert.svh"

  // a frame is handed to the transmitter estimate once the transmitter can start it
  localparam int unsigned START_WORDS = 16;

  // Backlog, in bytes still to leave the port ahead of a new frame, counted
  // from accept until the transmitter can start a frame. A MAC frame costs
  // its preamble, FCS and largest gap on top of its length.
  logic      [HG_EGRESS_FRAMES-1:0] counted_q;
  logic                             tx_counted_q;
  logic                             tx_launch_q;
  hg_count_t                        tx_launch_count_q;
  logic      [                 4:0] push_words_q;
  logic                             handoff;
  logic                             push_sub_valid;
  logic                             end_sub_valid;
  logic      [       BACKLOG_W-1:0] accept_bytes;
  logic      [       BACKLOG_W-1:0] push_bytes;
  logic      [       BACKLOG_W-1:0] end_bytes;
  logic      [       BACKLOG_W-1:0] held_q;
  logic      [       BACKLOG_W-1:0] backlog_q;
  logic      [       BACKLOG_W-1:0] wire_ahead;
  logic                             accept_counted_q;
  hg_len_t                          accept_length_q;

  function automatic logic [BACKLOG_W-1:0] frame_bytes(hg_len_t length);
    return BACKLOG_W'(length) + BACKLOG_W'(FRAME_OVERHEAD);
  endfunction

  assign handoff = tx_push_i && tx_counted_q && (tx_eof_i || push_words_q >= 5'(START_WORDS - 1));
  assign push_sub_valid = tx_counted_q && (handoff || !tx_live_i);
  assign end_sub_valid = frame_event_i && counted_q[out_ctx_i];
  assign accept_bytes = accept_counted_q ? frame_bytes(accept_length_q) : '0;
  assign push_bytes = push_sub_valid ? frame_bytes(tx_length_i) : '0;
  assign end_bytes = end_sub_valid ? frame_bytes(out_length_i) : '0;

  always_ff @(posedge clk_i) begin
    if (first_load_i) tx_launch_count_q <= out_launch_count_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counted_q        <= '0;
      tx_counted_q     <= 1'b0;
      tx_launch_q      <= 1'b0;
      push_words_q     <= '0;
      accept_counted_q <= 1'b0;
      accept_length_q  <= '0;
      held_q           <= '0;
      backlog_q        <= '0;
    end else begin
      // the count moves with the first word into the transmit register
      if (push_sub_valid) tx_counted_q <= 1'b0;
      if (first_load_i) begin
        tx_counted_q         <= counted_q[out_ctx_i];
        tx_launch_q          <= out_launch_i;
        counted_q[out_ctx_i] <= 1'b0;
      end
      if (frame_event_i) counted_q[out_ctx_i] <= 1'b0;
      if (accept_i) counted_q[accept_ctx_i] <= accept_counted_i;

      if ((tx_push_i && tx_eof_i) || tx_cut_i) begin
        push_words_q <= '0;
      end else if (tx_push_i && push_words_q != 5'(START_WORDS)) begin
        push_words_q <= push_words_q + 1'b1;
      end

      // The accepted frame is registered before it reaches held_q, to keep the
      // dispatcher's selection off the held_q adder. backlog_q adds it
      // directly, so the backlog still settles two cycles after an accept.
      accept_counted_q <= accept_i && accept_counted_i;
      if (accept_i) accept_length_q <= accept_length_i;
      held_q    <= held_q + accept_bytes - push_bytes - end_bytes;
      backlog_q <= held_q + accept_bytes + wire_ahead;
    end
  end

  assign backlog_o = backlog_q;

  if (IS_HOST) begin : g_no_wire
    logic unused_wire;

    assign wire_ahead  = '0;
    assign unused_wire = tx_launch_q ^ tx_ended_i ^ (^tx_launch_count_q) ^ (^now_count_i);
  end else begin : g_wire
    hg_egress_wire #(
        .SLOTS    (2 * OUTSTANDING),
        .BACKLOG_W(BACKLOG_W),
        .OVERHEAD (FRAME_OVERHEAD)
    ) u_wire (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .live_i        (tx_live_i),
        .handoff_i     (handoff),
        .length_i      (tx_length_i),
        .launch_i      (tx_launch_q),
        .launch_count_i(tx_launch_count_q),
        .now_count_i   (now_count_i),
        .sent_i        (tx_ended_i),
        .ahead_o       (wire_ahead)
    );
  end

  // a frame in the transmit register may have given its context back already
  `HG_INVARIANT(a_held_bound, clk_i, rst_ni,
                32'(held_q) <= (HG_EGRESS_FRAMES + 1) * (HG_MAX_FRAME + FRAME_OVERHEAD))
  `HG_INVARIANT(a_held_no_underflow, clk_i, rst_ni, 32'(push_bytes) + 32'(end_bytes) <= 32'(held_q))

endmodule
