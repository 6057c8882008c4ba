module hg_mgmt
  import hg_pkg::*;
#(
  parameter int unsigned STREAMS = HG_STREAMS
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  logic                                units_done_i,
  output logic                                init_done_o,

  input  logic [15:0]                         s_axil_awaddr_i,
  input  logic [2:0]                          s_axil_awprot_i,
  input  logic                                s_axil_awvalid_i,
  output logic                                s_axil_awready_o,
  input  logic [31:0]                         s_axil_wdata_i,
  input  logic [3:0]                          s_axil_wstrb_i,
  input  logic                                s_axil_wvalid_i,
  output logic                                s_axil_wready_o,
  output logic [1:0]                          s_axil_bresp_o,
  output logic                                s_axil_bvalid_o,
  input  logic                                s_axil_bready_i,
  input  logic [15:0]                         s_axil_araddr_i,
  input  logic [2:0]                          s_axil_arprot_i,
  input  logic                                s_axil_arvalid_i,
  output logic                                s_axil_arready_o,
  output logic [31:0]                         s_axil_rdata_o,
  output logic [1:0]                          s_axil_rresp_o,
  output logic                                s_axil_rvalid_o,
  input  logic                                s_axil_rready_i,
  output logic                                irq_o,

  output hg_cfg_t                             cfg_o,

  output logic                                table_req_valid_o,
  input  logic                                table_req_ready_i,
  output hg_table_req_t                       table_req_o,
  input  logic                                table_rsp_valid_i,
  input  hg_table_rsp_t                       table_rsp_i,

  input  hg_timebus_t                         timebus_i,
  output logic                                time_set_valid_o,
  output hg_ns_t                              time_set_ns_o,

  input  logic                                in_event_valid_i,
  output logic                                in_event_ready_o,
  input  hg_in_event_t                        in_event_i,
  input  logic                                stream_event_valid_i,
  output logic                                stream_event_ready_o,
  input  hg_stream_event_t                    stream_event_i,
  input  logic [HG_PORTS-1:0]                 eg_event_valid_i,
  output logic [HG_PORTS-1:0]                 eg_event_ready_o,
  input  hg_eg_event_t [HG_PORTS-1:0]         eg_event_i,
  input  logic [HG_MAC_PORTS-1:0]             mac_rx_dropped_i,
  input  logic [HG_PORTS-1:0]                 queue_discard_valid_i,
  input  hg_len_t [HG_PORTS-1:0]              queue_discard_frames_i,

  input  logic [2:0]                          bm_ecc_valid_i,
  input  hg_ecc_event_t [2:0]                 bm_ecc_event_i,
  input  logic [HG_PORTS-1:0]                 qm_ecc_valid_i,
  input  hg_ecc_event_t [HG_PORTS-1:0]        qm_ecc_event_i,
  output logic [2:0]                          bm_inject_arm_o,
  output logic                                qm_inject_arm_o,
  output logic                                inject_double_o,
  input  logic [2:0]                          bm_inject_done_i,
  input  logic                                qm_inject_done_i,

  input  logic [HG_CELL_W:0]                  free_cells_i,
  input  logic [HG_CELL_W:0]                  lost_cells_i
);

endmodule
