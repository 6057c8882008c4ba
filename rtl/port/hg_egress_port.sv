module hg_egress_port
  import hg_pkg::*;
#(
  parameter hg_port_t PORT = '0,
  parameter bit       IS_HOST = 1'b0
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,

  input  hg_timebus_t          timebus_i,
  input  hg_obs_t              tx_obs_i,

  input  logic                 fetch_valid_i,
  output logic                 fetch_ready_o,
  input  hg_fetch_t            fetch_i,

  output logic                 desc_rd_valid_o,
  input  logic                 desc_rd_ready_i,
  output hg_cell_t             desc_rd_handle_o,
  input  logic                 desc_rd_rsp_valid_i,
  input  hg_desc_t             desc_rd_rsp_i,

  output logic                 link_rd_valid_o,
  input  logic                 link_rd_ready_i,
  output hg_cell_t             link_rd_cell_o,
  input  logic                 link_rd_rsp_valid_i,
  input  hg_cell_t             link_rd_next_i,
  input  logic                 link_rd_broken_i,

  output logic                 data_rd_valid_o,
  input  logic                 data_rd_ready_i,
  output hg_beat_addr_t        data_rd_addr_o,
  input  logic                 data_rd_rsp_valid_i,
  input  logic [HG_BEAT_W-1:0] data_rd_data_i,
  input  logic                 data_rd_error_i,

  output logic                 release_valid_o,
  input  logic                 release_ready_i,
  output hg_release_t          release_o,

  output logic                 tx_valid_o,
  input  logic                 tx_ready_i,
  output hg_tx_word_t          tx_word_o,
  output logic [15:0]          tx_user_o,
  input  logic                 tx_active_i,
  input  logic                 tx_late_i,

  output logic                 eg_event_valid_o,
  input  logic                 eg_event_ready_i,
  output hg_eg_event_t         eg_event_o
);

endmodule
