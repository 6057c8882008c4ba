module hg_buffer_tb;
  import hg_pkg::*;

  localparam int unsigned CELLS = 128;
  localparam int unsigned PERIOD = 10;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  // device under test
  logic                                          init_done;
  hg_share_cfg_t [ HG_PORTS-1:0][HG_CLASSES-1:0] share;
  logic          [ HG_PORTS-1:0]                 beat_valid;
  logic          [ HG_PORTS-1:0]                 beat_ready;
  hg_beat_wr_t   [ HG_PORTS-1:0]                 beat;
  logic          [ HG_PORTS-1:0]                 chain_valid;
  hg_chain_t                                     chain;
  logic                                          desc_wr_valid;
  hg_cell_t                                      desc_wr_handle;
  hg_desc_t                                      desc_wr;
  logic                                          free_valid;
  logic                                          free_ready;
  hg_free_t                                      free_request;
  logic          [ HG_PORTS-1:0]                 desc_rd_valid;
  logic          [ HG_PORTS-1:0]                 desc_rd_ready;
  hg_cell_t      [ HG_PORTS-1:0]                 desc_rd_handle;
  logic          [ HG_PORTS-1:0]                 desc_rd_rsp_valid;
  hg_desc_t                                      desc_rd_rsp;
  logic          [ HG_PORTS-1:0]                 link_rd_valid;
  logic          [ HG_PORTS-1:0]                 link_rd_ready;
  hg_cell_t      [ HG_PORTS-1:0]                 link_rd_cell;
  logic          [ HG_PORTS-1:0]                 link_rd_rsp_valid;
  hg_cell_t                                      link_rd_next;
  logic                                          link_rd_broken;
  logic          [ HG_PORTS-1:0]                 data_rd_valid;
  logic          [ HG_PORTS-1:0]                 data_rd_ready;
  hg_beat_addr_t [ HG_PORTS-1:0]                 data_rd_addr;
  logic          [ HG_PORTS-1:0]                 data_rd_rsp_valid;
  logic          [HG_BEAT_W-1:0]                 data_rd_data;
  logic                                          data_rd_error;
  logic          [ HG_PORTS-1:0]                 release_valid;
  logic          [ HG_PORTS-1:0]                 release_ready;
  hg_release_t   [ HG_PORTS-1:0]                 release_request;
  logic          [          2:0]                 ecc_valid;
  hg_ecc_event_t [          2:0]                 ecc_event;
  logic          [          2:0]                 inject_arm;
  logic                                          inject_double;
  logic          [          2:0]                 inject_done;
  logic                                          lost_valid;
  logic                                          lost_ready;
  hg_lost_charge_t                               lost_charge;
  logic          [  HG_CELL_W:0]                 free_cells;
  logic          [  HG_CELL_W:0]                 lost_cells;

  hg_buffer_manager #(
      .CELLS(CELLS)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .init_done_o        (init_done),
      .share_i            (share),
      .beat_valid_i       (beat_valid),
      .beat_ready_o       (beat_ready),
      .beat_i             (beat),
      .chain_valid_o      (chain_valid),
      .chain_o            (chain),
      .desc_wr_valid_i    (desc_wr_valid),
      .desc_wr_handle_i   (desc_wr_handle),
      .desc_wr_i          (desc_wr),
      .free_valid_i       (free_valid),
      .free_ready_o       (free_ready),
      .free_i             (free_request),
      .desc_rd_valid_i    (desc_rd_valid),
      .desc_rd_ready_o    (desc_rd_ready),
      .desc_rd_handle_i   (desc_rd_handle),
      .desc_rd_rsp_valid_o(desc_rd_rsp_valid),
      .desc_rd_rsp_o      (desc_rd_rsp),
      .link_rd_valid_i    (link_rd_valid),
      .link_rd_ready_o    (link_rd_ready),
      .link_rd_cell_i     (link_rd_cell),
      .link_rd_rsp_valid_o(link_rd_rsp_valid),
      .link_rd_next_o     (link_rd_next),
      .link_rd_broken_o   (link_rd_broken),
      .data_rd_valid_i    (data_rd_valid),
      .data_rd_ready_o    (data_rd_ready),
      .data_rd_addr_i     (data_rd_addr),
      .data_rd_rsp_valid_o(data_rd_rsp_valid),
      .data_rd_data_o     (data_rd_data),
      .data_rd_error_o    (data_rd_error),
      .release_valid_i    (release_valid),
      .release_ready_o    (release_ready),
      .release_i          (release_request),
      .ecc_valid_o        (ecc_valid),
      .ecc_event_o        (ecc_event),
      .inject_arm_i       (inject_arm),
      .inject_double_i    (inject_double),
      .inject_done_o      (inject_done),
      .lost_valid_i       (lost_valid),
      .lost_ready_o       (lost_ready),
      .lost_i             (lost_charge),
      .free_cells_o       (free_cells),
      .lost_cells_o       (lost_cells)
  );

  `include "hg_buffer_tb_model.svh"
  `include "hg_buffer_tb_tests.svh"

endmodule
