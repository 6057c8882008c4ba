module hg_ingress_port
  import hg_pkg::*;
#(
  parameter hg_port_t    PORT = '0,
  parameter bit          IS_HOST = 1'b0,
  parameter int unsigned STAGING_BEATS = 16
) (
  input  logic           clk_i,
  input  logic           rst_ni,

  input  logic           init_done_i,
  input  hg_timebus_t    timebus_i,
  input  hg_obs_t        rx_obs_i,
  input  hg_vid_t        default_vid_i,
  input  logic           epoch_i,

  input  logic           in_valid_i,
  output logic           in_ready_o,
  input  hg_rx_word_t    in_word_i,
  input  logic           in_active_i,

  output logic           lookup_valid_o,
  input  logic           lookup_ready_i,
  output hg_lookup_req_t lookup_req_o,
  input  logic           lookup_rsp_valid_i,
  input  hg_lookup_rsp_t lookup_rsp_i,

  output logic           beat_valid_o,
  input  logic           beat_ready_i,
  output hg_beat_wr_t    beat_o,
  input  logic           chain_valid_i,
  input  hg_chain_t      chain_i,

  output logic           eof_valid_o,
  input  logic           eof_ready_i,
  output hg_eof_rec_t    eof_o
);

endmodule
