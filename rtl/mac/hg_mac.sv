module hg_mac
  import hg_pkg::*;
#(
  parameter int unsigned RX_FIFO_DEPTH = 64,
  parameter int unsigned TX_FIFO_DEPTH = 64
) (
  input  logic        clk_core_i,
  input  logic        rst_core_ni,
  input  logic        clk_rx_i,
  input  logic        rst_rx_ni,
  input  logic        clk_tx_i,
  input  logic        rst_tx_ni,

  input  logic [63:0] xgmii_rxd_i,
  input  logic [7:0]  xgmii_rxc_i,
  output logic [63:0] xgmii_txd_o,
  output logic [7:0]  xgmii_txc_o,

  input  hg_count_t   tx_count_i,
  output hg_count_t   rx_count_gray_o,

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
  output logic        tx_late_o
);

endmodule
