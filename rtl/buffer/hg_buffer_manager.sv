module hg_buffer_manager
  import hg_pkg::*;
#(
  parameter int unsigned CELLS = HG_CELLS
) (
  input  logic                                   clk_i,
  input  logic                                   rst_ni,
  output logic                                   init_done_o,

  input  hg_share_cfg_t [HG_PORTS-1:0][HG_CLASSES-1:0] share_i,

  input  logic [HG_PORTS-1:0]                    beat_valid_i,
  output logic [HG_PORTS-1:0]                    beat_ready_o,
  input  hg_beat_wr_t [HG_PORTS-1:0]             beat_i,
  output logic [HG_PORTS-1:0]                    chain_valid_o,
  output hg_chain_t                              chain_o,

  input  logic                                   desc_wr_valid_i,
  input  hg_cell_t                               desc_wr_handle_i,
  input  hg_desc_t                               desc_wr_i,
  input  logic                                   free_valid_i,
  output logic                                   free_ready_o,
  input  hg_free_t                               free_i,

  input  logic [HG_PORTS-1:0]                    desc_rd_valid_i,
  output logic [HG_PORTS-1:0]                    desc_rd_ready_o,
  input  hg_cell_t [HG_PORTS-1:0]                desc_rd_handle_i,
  output logic [HG_PORTS-1:0]                    desc_rd_rsp_valid_o,
  output hg_desc_t                               desc_rd_rsp_o,

  input  logic [HG_PORTS-1:0]                    link_rd_valid_i,
  output logic [HG_PORTS-1:0]                    link_rd_ready_o,
  input  hg_cell_t [HG_PORTS-1:0]                link_rd_cell_i,
  output logic [HG_PORTS-1:0]                    link_rd_rsp_valid_o,
  output hg_cell_t                               link_rd_next_o,
  output logic                                   link_rd_broken_o,

  input  logic [HG_PORTS-1:0]                    data_rd_valid_i,
  output logic [HG_PORTS-1:0]                    data_rd_ready_o,
  input  hg_beat_addr_t [HG_PORTS-1:0]           data_rd_addr_i,
  output logic [HG_PORTS-1:0]                    data_rd_rsp_valid_o,
  output logic [HG_BEAT_W-1:0]                   data_rd_data_o,
  output logic                                   data_rd_error_o,

  input  logic [HG_PORTS-1:0]                    release_valid_i,
  output logic [HG_PORTS-1:0]                    release_ready_o,
  input  hg_release_t [HG_PORTS-1:0]             release_i,

  output logic [2:0]                             ecc_valid_o,
  output hg_ecc_event_t [2:0]                    ecc_event_o,
  input  logic [2:0]                             inject_arm_i,
  input  logic                                   inject_double_i,
  output logic [2:0]                             inject_done_o,

  output logic [HG_CELL_W:0]                     free_cells_o,
  output logic [HG_CELL_W:0]                     lost_cells_o
);

endmodule
