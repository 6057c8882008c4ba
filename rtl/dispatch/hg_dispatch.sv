module hg_dispatch
  import hg_pkg::*;
#(
  parameter hg_port_t    PORT = '0,
  parameter bit          HAS_TT = 1'b1,
  parameter int unsigned DISPATCH_ENTRIES = HG_DISPATCH_ENTRIES
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,

  input  hg_timebus_t                 timebus_i,
  input  logic [1:0][15:0]            drr_quantum_i,

  input  hg_qhead_t [HG_QUEUES-1:0]   qhead_i,
  output logic                        deq_valid_o,
  output hg_queue_t                   deq_queue_o,

  output logic                        fetch_valid_o,
  input  logic                        fetch_ready_i,
  output hg_fetch_t                   fetch_o,

  output logic                        slot_req_valid_o,
  output hg_slot_req_t                slot_req_o,
  input  logic                        slot_rsp_valid_i,
  input  hg_slot_rsp_t                slot_rsp_i
);

endmodule
