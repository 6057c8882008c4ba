module hg_egress_outstanding
  import hg_pkg::*;
#(
    parameter  int unsigned FRAMES        = 16,
    parameter  int unsigned SETTLE_CYCLES = 8,
    localparam int unsigned COUNT_W       = $clog2(FRAMES) + 1
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic tx_active_i,
    input  logic tx_sent_i,
    input  logic tx_underrun_i,
    input  logic tx_sync_late_i,
    output logic live_o,

    input  logic                      push_i,
    input  logic                      push_wait_i,
    input  hg_eg_kind_e               push_kind_i,
    input  hg_len_t                   push_length_i,
    output logic        [COUNT_W-1:0] count_o,

    output logic        event_valid_o,
    input  logic        event_ready_i,
    output hg_eg_kind_e event_kind_o,
    output hg_len_t     event_length_o
);

  `include "hg_assert.svh"

  typedef struct packed {
    logic        wait_sent;
    hg_eg_kind_e kind;
    hg_len_t     length;
  } hg_egress_end_t;

  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  // frame ends in frame order, some of them waiting for the transmitter
  hg_egress_end_t               push_entry;
  hg_egress_end_t               head;
  logic                         empty;
  logic                         full;
  logic                         pop;
  logic           [COUNT_W-1:0] waiting_q;

  assign push_entry.wait_sent = push_wait_i;
  assign push_entry.kind      = push_kind_i;
  assign push_entry.length    = push_length_i;

  hg_egress_fifo #(
      .T    (hg_egress_end_t),
      .DEPTH(FRAMES)
  ) u_ends (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push_i),
      .data_i (push_entry),
      .pop_i  (pop),
      .data_o (head),
      .empty_o(empty),
      .full_o (full),
      .count_o(count_o)
  );

  // Reports arrive in frame order. A frame that runs dry on the wire, or a
  // late sync frame, reports in place of sent while its end is still on its
  // way to the transmitter, so one report can come before the end it belongs
  // to.
  typedef enum logic [1:0] {
    REPORT_SENT,
    REPORT_UNDERRUN,
    REPORT_SYNC_LATE
  } report_e;

  logic                  report;
  report_e               report_in;
  report_e               report_head;
  logic                  report_empty;
  logic                  report_full;
  logic    [COUNT_W-1:0] reports;
  logic                  reported;
  logic                  pop_waiting;

  assign report   = tx_sent_i || tx_underrun_i || tx_sync_late_i;
  assign reported = !report_empty;

  always_comb begin
    report_in = REPORT_SENT;
    if (tx_underrun_i) begin
      report_in = REPORT_UNDERRUN;
    end else if (tx_sync_late_i) begin
      report_in = REPORT_SYNC_LATE;
    end
  end

  hg_egress_fifo #(
      .T    (report_e),
      .DEPTH(FRAMES)
  ) u_reports (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (report),
      .data_i (report_in),
      .pop_i  (pop_waiting && reported),
      .data_o (report_head),
      .empty_o(report_empty),
      .full_o (report_full),
      .count_o(reports)
  );

  // After the transmit FIFO goes inactive, the frames not yet reported were
  // cut or never started. The flush waits SETTLE_CYCLES first because a
  // report made just before the reset crosses more slowly than the FIFO link.
  // The port takes no frame until no frame waits any more.
  logic                recover_q;
  logic [SETTLE_W-1:0] settle_q;
  logic                flush;

  assign flush = recover_q && settle_q == '0 && !reported;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recover_q <= 1'b1;
      settle_q  <= SETTLE_W'(SETTLE_CYCLES);
    end else begin
      if (!tx_active_i && !recover_q) begin
        recover_q <= 1'b1;
        settle_q  <= SETTLE_W'(SETTLE_CYCLES);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end else if (recover_q && tx_active_i && waiting_q == '0) begin
        recover_q <= 1'b0;
      end
    end
  end

  assign live_o = tx_active_i && !recover_q;

  // events
  assign event_valid_o = !empty && (!head.wait_sent || reported || flush);

  always_comb begin
    event_kind_o = head.kind;
    if (head.wait_sent && !reported) begin
      event_kind_o = HG_EG_RESET_DROP;
    end else if (head.wait_sent && report_head == REPORT_UNDERRUN) begin
      event_kind_o = HG_EG_UNDERRUN;
    end else if (head.wait_sent && report_head == REPORT_SYNC_LATE) begin
      event_kind_o = HG_EG_SYNC_LATE;
    end
  end

  assign event_length_o = head.length;
  assign pop = event_valid_o && event_ready_i;
  assign pop_waiting = pop && head.wait_sent;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
    end else begin
      waiting_q <= waiting_q + COUNT_W'(push_i && push_wait_i) - COUNT_W'(pop_waiting);
    end
  end

  `HG_INVARIANT(a_no_overflow, clk_i, rst_ni, !(push_i && full))
  `HG_INVARIANT(a_waiting_bound, clk_i, rst_ni, waiting_q <= count_o)
  `HG_INVARIANT(a_report_expected, clk_i, rst_ni, 32'(reports) <= 32'(waiting_q) + 1)
  `HG_INVARIANT(a_no_report_unpushed, clk_i, rst_ni, !report || reports <= waiting_q)
  `HG_INVARIANT(a_one_report, clk_i, rst_ni,
                32'(tx_sent_i) + 32'(tx_underrun_i) + 32'(tx_sync_late_i) <= 1)
  `HG_INVARIANT(a_report_room, clk_i, rst_ni, !report || !report_full)
  `HG_INVARIANT(a_no_wait_while_down, clk_i, rst_ni, !(push_i && push_wait_i) || !recover_q)

endmodule
