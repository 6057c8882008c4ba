module hg_host_port
  import hg_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic        init_done_i,

  input  logic        s_tvalid_i,
  output logic        s_tready_o,
  input  logic [63:0] s_tdata_i,
  input  logic [7:0]  s_tkeep_i,
  input  logic        s_tlast_i,
  input  logic [15:0] s_tuser_i,

  output logic        in_valid_o,
  input  logic        in_ready_i,
  output hg_rx_word_t in_word_o,

  output logic        m_tvalid_o,
  input  logic        m_tready_i,
  output logic [63:0] m_tdata_o,
  output logic [7:0]  m_tkeep_o,
  output logic        m_tlast_o,
  output logic [16:0] m_tuser_o,

  input  logic        out_valid_i,
  output logic        out_ready_o,
  input  hg_tx_word_t out_word_i,
  input  logic [15:0] out_user_i
);

endmodule
