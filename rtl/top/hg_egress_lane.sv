module hg_egress_lane
  import hg_pkg::*;
#(
    parameter hg_port_t    PORT             = '0,
    parameter bit          IS_HOST          = 1'b0,
    parameter int unsigned DISPATCH_ENTRIES = HG_DISPATCH_ENTRIES
) (
    input logic clk_i,
    input logic rst_ni,

    input hg_timebus_t                timebus_i,
    input hg_obs_t                    tx_obs_i,
    input logic           [1:0][15:0] drr_quantum_i,
    input hg_epoch_t                  epoch_i,
    input hg_table_info_t [1:0]       table_info_i,

    input  logic          entry_req_valid_i,
    output logic          entry_req_ready_o,
    input  hg_entry_req_t entry_req_i,
    output logic          entry_rsp_valid_o,
    output hg_entry_t     entry_rsp_o,

    input  logic       scrub_valid_i,
    output logic       scrub_ready_o,
    input  hg_stream_t scrub_stream_i,

    input  hg_qhead_t [HG_QUEUES-1:0] qhead_i,
    output logic                      deq_valid_o,
    output hg_queue_t                 deq_queue_o,

    output logic         slot_req_valid_o,
    output hg_slot_req_t slot_req_o,
    input  logic         slot_rsp_valid_i,
    input  hg_slot_rsp_t slot_rsp_i,

    output logic         dispatch_event_valid_o,
    input  logic         dispatch_event_ready_i,
    output hg_eg_event_t dispatch_event_o,

    // the fetch between dispatcher and egress port, for the checkers
    output logic      fetch_valid_o,
    output logic      fetch_ready_o,
    output hg_fetch_t fetch_o,

    output logic     desc_rd_valid_o,
    input  logic     desc_rd_ready_i,
    output hg_cell_t desc_rd_handle_o,
    input  logic     desc_rd_rsp_valid_i,
    input  hg_desc_t desc_rd_rsp_i,

    output logic     link_rd_valid_o,
    input  logic     link_rd_ready_i,
    output hg_cell_t link_rd_cell_o,
    input  logic     link_rd_rsp_valid_i,
    input  hg_cell_t link_rd_next_i,
    input  logic     link_rd_broken_i,

    output logic                          data_rd_valid_o,
    input  logic                          data_rd_ready_i,
    output hg_beat_addr_t                 data_rd_addr_o,
    input  logic                          data_rd_rsp_valid_i,
    input  logic          [HG_BEAT_W-1:0] data_rd_data_i,
    input  logic                          data_rd_error_i,

    output logic        release_valid_o,
    input  logic        release_ready_i,
    output hg_release_t release_o,

    output logic               tx_valid_o,
    input  logic               tx_ready_i,
    output hg_tx_word_t        tx_word_o,
    output logic        [15:0] tx_user_o,
    input  logic               tx_active_i,
    input  logic               tx_late_i,
    input  logic               tx_sent_i,
    input  logic               tx_underrun_i,
    input  logic               tx_sync_late_i,

    output logic         eg_event_valid_o,
    input  logic         eg_event_ready_i,
    output hg_eg_event_t eg_event_o
);

  `include "hg_assert.svh"

  logic      fetch_valid;
  logic      fetch_ready;
  hg_fetch_t fetch;

  hg_dispatch #(
      .PORT            (PORT),
      .HAS_TT          (!IS_HOST),
      .DISPATCH_ENTRIES(DISPATCH_ENTRIES)
  ) u_dispatch (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .timebus_i        (timebus_i),
      .drr_quantum_i    (drr_quantum_i),
      .qhead_i          (qhead_i),
      .deq_valid_o      (deq_valid_o),
      .deq_queue_o      (deq_queue_o),
      .fetch_valid_o    (fetch_valid),
      .fetch_ready_i    (fetch_ready),
      .fetch_o          (fetch),
      .slot_req_valid_o (slot_req_valid_o),
      .slot_req_o       (slot_req_o),
      .slot_rsp_valid_i (slot_rsp_valid_i),
      .slot_rsp_i       (slot_rsp_i),
      .epoch_i          (epoch_i),
      .table_info_i     (table_info_i),
      .entry_req_valid_i(entry_req_valid_i),
      .entry_req_ready_o(entry_req_ready_o),
      .entry_req_i      (entry_req_i),
      .entry_rsp_valid_o(entry_rsp_valid_o),
      .entry_rsp_o      (entry_rsp_o),
      .scrub_valid_i    (scrub_valid_i),
      .scrub_ready_o    (scrub_ready_o),
      .scrub_stream_i   (scrub_stream_i),
      .event_valid_o    (dispatch_event_valid_o),
      .event_ready_i    (dispatch_event_ready_i),
      .event_o          (dispatch_event_o)
  );

  hg_egress_port #(
      .PORT   (PORT),
      .IS_HOST(IS_HOST)
  ) u_egress (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .tx_obs_i           (tx_obs_i),
      .fetch_valid_i      (fetch_valid),
      .fetch_ready_o      (fetch_ready),
      .fetch_i            (fetch),
      .desc_rd_valid_o    (desc_rd_valid_o),
      .desc_rd_ready_i    (desc_rd_ready_i),
      .desc_rd_handle_o   (desc_rd_handle_o),
      .desc_rd_rsp_valid_i(desc_rd_rsp_valid_i),
      .desc_rd_rsp_i      (desc_rd_rsp_i),
      .link_rd_valid_o    (link_rd_valid_o),
      .link_rd_ready_i    (link_rd_ready_i),
      .link_rd_cell_o     (link_rd_cell_o),
      .link_rd_rsp_valid_i(link_rd_rsp_valid_i),
      .link_rd_next_i     (link_rd_next_i),
      .link_rd_broken_i   (link_rd_broken_i),
      .data_rd_valid_o    (data_rd_valid_o),
      .data_rd_ready_i    (data_rd_ready_i),
      .data_rd_addr_o     (data_rd_addr_o),
      .data_rd_rsp_valid_i(data_rd_rsp_valid_i),
      .data_rd_data_i     (data_rd_data_i),
      .data_rd_error_i    (data_rd_error_i),
      .release_valid_o    (release_valid_o),
      .release_ready_i    (release_ready_i),
      .release_o          (release_o),
      .tx_valid_o         (tx_valid_o),
      .tx_ready_i         (tx_ready_i),
      .tx_word_o          (tx_word_o),
      .tx_user_o          (tx_user_o),
      .tx_active_i        (tx_active_i),
      .tx_late_i          (tx_late_i),
      .tx_sent_i          (tx_sent_i),
      .tx_underrun_i      (tx_underrun_i),
      .tx_sync_late_i     (tx_sync_late_i),
      .eg_event_valid_o   (eg_event_valid_o),
      .eg_event_ready_i   (eg_event_ready_i),
      .eg_event_o         (eg_event_o)
  );

  assign fetch_valid_o = fetch_valid;
  assign fetch_ready_o = fetch_ready;
  assign fetch_o       = fetch;

  // the backlog of the egress port counts on one accept at most every other cycle
  `HG_ASSERT(a_fetch_spaced, clk_i, rst_ni, fetch_valid && fetch_ready |=> !fetch_ready)

endmodule
