module hg_queue_manager
  import hg_pkg::*;
#(
  parameter int unsigned CELLS = HG_CELLS,
  parameter int unsigned STREAMS = HG_STREAMS
) (
  input  logic                                     clk_i,
  input  logic                                     rst_ni,
  output logic                                     init_done_o,

  input  logic                                     enq_valid_i,
  input  hg_enq_t                                  enq_i,
  input  logic                                     tt_enq_valid_i,
  input  hg_tt_enq_t                               tt_enq_i,
  output logic                                     tt_enq_rsp_valid_o,
  output logic [HG_MAC_PORTS-1:0]                  tt_enq_refused_o,

  output hg_qhead_t [HG_PORTS-1:0][HG_QUEUES-1:0]  qhead_o,
  input  logic [HG_PORTS-1:0]                      deq_valid_i,
  input  hg_queue_t [HG_PORTS-1:0]                 deq_queue_i,

  input  logic [HG_MAC_PORTS-1:0]                  slot_req_valid_i,
  input  hg_slot_req_t [HG_MAC_PORTS-1:0]          slot_req_i,
  output logic [HG_MAC_PORTS-1:0]                  slot_rsp_valid_o,
  output hg_slot_rsp_t [HG_MAC_PORTS-1:0]          slot_rsp_o,

  output logic [HG_PORTS-1:0]                      discard_valid_o,
  output hg_len_t [HG_PORTS-1:0]                   discard_frames_o,

  output logic [HG_PORTS-1:0]                      ecc_valid_o,
  output hg_ecc_event_t [HG_PORTS-1:0]             ecc_event_o,
  input  logic                                     inject_arm_i,
  input  logic                                     inject_double_i,
  output logic                                     inject_done_o
);

endmodule
