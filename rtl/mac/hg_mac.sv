module hg_mac
  import hg_pkg::*;
#(
    parameter int unsigned RX_FIFO_DEPTH = 64,
    parameter int unsigned TX_FIFO_DEPTH = 64
) (
    input logic clk_core_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_core_ni,
    input logic clk_rx_i,
    input logic rst_rx_ni,
    input logic clk_tx_i,
    input logic rst_tx_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic [63:0] xgmii_rxd_i,
    input  logic [ 7:0] xgmii_rxc_i,
    output logic [63:0] xgmii_txd_o,
    output logic [ 7:0] xgmii_txc_o,

    input  hg_count_t tx_count_i,
    output hg_count_t rx_count_gray_o,

    input  logic        core_ready_i,
    output logic        rx_valid_o,
    input  logic        rx_ready_i,
    output hg_rx_word_t rx_word_o,
    output logic        rx_active_o,
    input  logic        tx_valid_i,
    output logic        tx_ready_o,
    input  hg_tx_word_t tx_word_i,
    output logic        tx_active_o,
    output logic        rx_dropped_o,
    output logic        tx_late_o,
    output logic        tx_sent_o,
    output logic        tx_underrun_o,
    output logic        tx_sync_late_o
);

  `include "hg_assert.svh"

  localparam int unsigned RX_LEVEL_W = $clog2(RX_FIFO_DEPTH) + 1;
  localparam int unsigned TX_LEVEL_W = $clog2(TX_FIFO_DEPTH) + 1;

  // receive
  hg_count_t   rx_count;
  logic        rx_core_ready;
  logic        rx_fifo_active;
  logic        rx_push_valid;
  logic        rx_push_ready;
  hg_rx_word_t rx_push_word;
  logic        rx_dropped;

  hg_cycle_counter u_rx_counter (
      .clk_i       (clk_rx_i),
      .rst_ni      (rst_rx_ni),
      .count_o     (rx_count),
      .count_gray_o(rx_count_gray_o)
  );

  hg_sync_cell #(
      .WIDTH (1),
      .STAGES(2)
  ) u_core_ready_sync (
      .clk_i (clk_rx_i),
      .rst_ni(rst_rx_ni),
      .data_i(core_ready_i),
      .data_o(rx_core_ready)
  );

  hg_mac_rx u_rx (
      .clk_i        (clk_rx_i),
      .rst_ni       (rst_rx_ni),
      .xgmii_rxd_i  (xgmii_rxd_i),
      .xgmii_rxc_i  (xgmii_rxc_i),
      .count_i      (rx_count),
      .fifo_active_i(rx_fifo_active),
      .core_ready_i (rx_core_ready),
      .word_valid_o (rx_push_valid),
      .word_ready_i (rx_push_ready),
      .word_o       (rx_push_word),
      .dropped_o    (rx_dropped)
  );

  logic [RX_LEVEL_W-1:0] rx_level;
  logic [RX_LEVEL_W-1:0] rx_marks;

  hg_async_fifo #(
      .WIDTH     ($bits(hg_rx_word_t)),
      .DEPTH     (RX_FIFO_DEPTH),
      .MARK_COUNT(1'b0)
  ) u_rx_fifo (
      .clk_wr_i   (clk_rx_i),
      .rst_wr_ni  (rst_rx_ni),
      .wr_valid_i (rx_push_valid),
      .wr_ready_o (rx_push_ready),
      .wr_data_i  (rx_push_word),
      .wr_mark_i  (1'b0),
      .wr_active_o(rx_fifo_active),
      .clk_rd_i   (clk_core_i),
      .rst_rd_ni  (rst_core_ni),
      .rd_valid_o (rx_valid_o),
      .rd_ready_i (rx_ready_i),
      .rd_data_o  (rx_word_o),
      .rd_active_o(rx_active_o),
      .rd_level_o (rx_level),
      .rd_marks_o (rx_marks)
  );

  hg_pulse_sync u_rx_dropped_sync (
      .clk_src_i (clk_rx_i),
      .rst_src_ni(rst_rx_ni),
      .pulse_i   (rx_dropped),
      .clk_dst_i (clk_core_i),
      .rst_dst_ni(rst_core_ni),
      .pulse_o   (rx_dropped_o)
  );

  // transmit
  logic                         tx_fifo_active;
  logic                         tx_pop_valid;
  logic                         tx_pop_ready;
  hg_tx_word_t                  tx_pop_word;
  logic        [TX_LEVEL_W-1:0] tx_level;
  logic        [TX_LEVEL_W-1:0] tx_marks;
  logic                         tx_late;
  logic                         tx_sent;
  logic                         tx_underrun;
  logic                         tx_sync_late;

  hg_async_fifo #(
      .WIDTH     ($bits(hg_tx_word_t)),
      .DEPTH     (TX_FIFO_DEPTH),
      .MARK_COUNT(1'b1)
  ) u_tx_fifo (
      .clk_wr_i   (clk_core_i),
      .rst_wr_ni  (rst_core_ni),
      .wr_valid_i (tx_valid_i),
      .wr_ready_o (tx_ready_o),
      .wr_data_i  (tx_word_i),
      .wr_mark_i  (tx_word_i.eof),
      .wr_active_o(tx_active_o),
      .clk_rd_i   (clk_tx_i),
      .rst_rd_ni  (rst_tx_ni),
      .rd_valid_o (tx_pop_valid),
      .rd_ready_i (tx_pop_ready),
      .rd_data_o  (tx_pop_word),
      .rd_active_o(tx_fifo_active),
      .rd_level_o (tx_level),
      .rd_marks_o (tx_marks)
  );

  hg_mac_tx #(
      .LEVEL_W(TX_LEVEL_W)
  ) u_tx (
      .clk_i        (clk_tx_i),
      .rst_ni       (rst_tx_ni),
      .count_i      (tx_count_i),
      .fifo_active_i(tx_fifo_active),
      .word_valid_i (tx_pop_valid),
      .word_ready_o (tx_pop_ready),
      .word_i       (tx_pop_word),
      .level_i      (tx_level),
      .marks_i      (tx_marks),
      .xgmii_txd_o  (xgmii_txd_o),
      .xgmii_txc_o  (xgmii_txc_o),
      .late_o       (tx_late),
      .sent_o       (tx_sent),
      .underrun_o   (tx_underrun),
      .sync_late_o  (tx_sync_late)
  );

  hg_pulse_sync u_tx_late_sync (
      .clk_src_i (clk_tx_i),
      .rst_src_ni(rst_tx_ni),
      .pulse_i   (tx_late),
      .clk_dst_i (clk_core_i),
      .rst_dst_ni(rst_core_ni),
      .pulse_o   (tx_late_o)
  );

  hg_pulse_sync u_tx_sent_sync (
      .clk_src_i (clk_tx_i),
      .rst_src_ni(rst_tx_ni),
      .pulse_i   (tx_sent),
      .clk_dst_i (clk_core_i),
      .rst_dst_ni(rst_core_ni),
      .pulse_o   (tx_sent_o)
  );

  hg_pulse_sync u_tx_underrun_sync (
      .clk_src_i (clk_tx_i),
      .rst_src_ni(rst_tx_ni),
      .pulse_i   (tx_underrun),
      .clk_dst_i (clk_core_i),
      .rst_dst_ni(rst_core_ni),
      .pulse_o   (tx_underrun_o)
  );

  hg_pulse_sync u_tx_sync_late_sync (
      .clk_src_i (clk_tx_i),
      .rst_src_ni(rst_tx_ni),
      .pulse_i   (tx_sync_late),
      .clk_dst_i (clk_core_i),
      .rst_dst_ni(rst_core_ni),
      .pulse_o   (tx_sync_late_o)
  );

  // the receive fifo needs neither its level nor marks
  logic unused_rx_fill;
  assign unused_rx_fill = ^{rx_level, rx_marks};

  // checks
  `HG_ASSERT(a_rx_hold, clk_core_i, rst_core_ni,
             rx_valid_o && !rx_ready_i |=> rx_valid_o || !rx_active_o)
  `HG_ASSERT(a_rx_stable, clk_core_i, rst_core_ni,
             rx_valid_o && !rx_ready_i |=> !rx_valid_o || $stable(rx_word_o))
  `HG_ASSERT(a_tx_push_active, clk_core_i, rst_core_ni, tx_valid_i && tx_ready_o |-> tx_active_o)

endmodule
