module hg_policer
  import hg_pkg::*;
#(
  parameter int unsigned STREAMS = HG_STREAMS
) (
  input  logic                               clk_i,
  input  logic                               rst_ni,
  output logic                               init_done_o,

  input  hg_timebus_t                        timebus_i,
  input  hg_rate_cfg_t [1:0][HG_PORTS-1:0]   be_rate_i,

  input  logic [HG_PORTS-1:0]                eof_valid_i,
  output logic [HG_PORTS-1:0]                eof_ready_o,
  input  hg_eof_rec_t [HG_PORTS-1:0]         eof_i,

  output logic                               desc_wr_valid_o,
  output hg_cell_t                           desc_wr_handle_o,
  output hg_desc_t                           desc_wr_o,
  output logic                               free_valid_o,
  input  logic                               free_ready_i,
  output hg_free_t                           free_o,

  output logic                               enq_valid_o,
  output hg_enq_t                            enq_o,
  output logic                               tt_enq_valid_o,
  output hg_tt_enq_t                         tt_enq_o,
  input  logic                               tt_enq_rsp_valid_i,
  input  logic [HG_MAC_PORTS-1:0]            tt_enq_refused_i,

  output logic                               in_event_valid_o,
  input  logic                               in_event_ready_i,
  output hg_in_event_t                       in_event_o,
  output logic                               stream_event_valid_o,
  input  logic                               stream_event_ready_i,
  output hg_stream_event_t                   stream_event_o
);

endmodule
