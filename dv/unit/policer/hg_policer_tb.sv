module hg_policer_tb;
  import hg_pkg::*;

  parameter int unsigned STREAMS = HG_STREAMS;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // device under test
  logic                                              init_done;
  hg_timebus_t                                       timebus;
  hg_rate_cfg_t     [             1:0][HG_PORTS-1:0] be_rate;
  logic                                              active_bank;
  logic             [    HG_PORTS-1:0]               eof_valid;
  logic             [    HG_PORTS-1:0]               eof_ready;
  hg_eof_rec_t      [    HG_PORTS-1:0]               eof;
  logic                                              desc_wr_valid;
  hg_cell_t                                          desc_wr_handle;
  hg_desc_t                                          desc_wr;
  logic                                              free_valid;
  logic                                              free_ready;
  hg_free_t                                          free_request;
  logic                                              enq_valid;
  hg_enq_t                                           enq;
  logic                                              tt_enq_valid;
  hg_tt_enq_t                                        tt_enq;
  logic                                              tt_enq_rsp_valid;
  logic             [HG_MAC_PORTS-1:0]               tt_enq_refused;
  logic                                              in_event_valid;
  logic                                              in_event_ready;
  hg_in_event_t                                      in_event;
  logic                                              stream_event_valid;
  logic                                              stream_event_ready;
  hg_stream_event_t                                  stream_event;

  hg_policer #(
      .STREAMS(STREAMS)
  ) dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .init_done_o         (init_done),
      .timebus_i           (timebus),
      .be_rate_i           (be_rate),
      .active_bank_i       (active_bank),
      .eof_valid_i         (eof_valid),
      .eof_ready_o         (eof_ready),
      .eof_i               (eof),
      .desc_wr_valid_o     (desc_wr_valid),
      .desc_wr_handle_o    (desc_wr_handle),
      .desc_wr_o           (desc_wr),
      .free_valid_o        (free_valid),
      .free_ready_i        (free_ready),
      .free_o              (free_request),
      .enq_valid_o         (enq_valid),
      .enq_o               (enq),
      .tt_enq_valid_o      (tt_enq_valid),
      .tt_enq_o            (tt_enq),
      .tt_enq_rsp_valid_i  (tt_enq_rsp_valid),
      .tt_enq_refused_i    (tt_enq_refused),
      .in_event_valid_o    (in_event_valid),
      .in_event_ready_i    (in_event_ready),
      .in_event_o          (in_event),
      .stream_event_valid_o(stream_event_valid),
      .stream_event_ready_i(stream_event_ready),
      .stream_event_o      (stream_event)
  );

  `include "hg_policer_tb_model.svh"
  `include "hg_policer_tb_tests.svh"

endmodule
