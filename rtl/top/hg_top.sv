module hg_top
  import hg_pkg::*;
#(
  parameter int unsigned MAC_PORTS = HG_MAC_PORTS,
  parameter int unsigned CELLS = HG_CELLS,
  parameter int unsigned STREAMS = HG_STREAMS,
  parameter int unsigned BUCKETS = HG_BUCKETS,
  parameter int unsigned DISPATCH_ENTRIES = HG_DISPATCH_ENTRIES
) (
  input  logic                           clk_core_i,
  input  logic                           rst_core_ni,
  input  logic                           clk_tx_i,
  input  logic                           rst_tx_ni,
  input  logic [MAC_PORTS-1:0]           clk_rx_i,
  input  logic [MAC_PORTS-1:0]           rst_rx_ni,

  input  logic [MAC_PORTS-1:0][63:0]     xgmii_rxd_i,
  input  logic [MAC_PORTS-1:0][7:0]      xgmii_rxc_i,
  output logic [MAC_PORTS-1:0][63:0]     xgmii_txd_o,
  output logic [MAC_PORTS-1:0][7:0]      xgmii_txc_o,

  input  logic                           host_in_tvalid_i,
  output logic                           host_in_tready_o,
  input  logic [63:0]                    host_in_tdata_i,
  input  logic [7:0]                     host_in_tkeep_i,
  input  logic                           host_in_tlast_i,
  input  logic [15:0]                    host_in_tuser_i,

  output logic                           host_out_tvalid_o,
  input  logic                           host_out_tready_i,
  output logic [63:0]                    host_out_tdata_o,
  output logic [7:0]                     host_out_tkeep_o,
  output logic                           host_out_tlast_o,
  output logic [16:0]                    host_out_tuser_o,

  input  logic [15:0]                    s_axil_awaddr_i,
  input  logic [2:0]                     s_axil_awprot_i,
  input  logic                           s_axil_awvalid_i,
  output logic                           s_axil_awready_o,
  input  logic [31:0]                    s_axil_wdata_i,
  input  logic [3:0]                     s_axil_wstrb_i,
  input  logic                           s_axil_wvalid_i,
  output logic                           s_axil_wready_o,
  output logic [1:0]                     s_axil_bresp_o,
  output logic                           s_axil_bvalid_o,
  input  logic                           s_axil_bready_i,
  input  logic [15:0]                    s_axil_araddr_i,
  input  logic [2:0]                     s_axil_arprot_i,
  input  logic                           s_axil_arvalid_i,
  output logic                           s_axil_arready_o,
  output logic [31:0]                    s_axil_rdata_o,
  output logic [1:0]                     s_axil_rresp_o,
  output logic                           s_axil_rvalid_o,
  input  logic                           s_axil_rready_i,

  output logic                           irq_o
);

  `include "hg_assert.svh"

  // resets
  logic                    rst_core_n;
  logic                    rst_tx_n;
  logic [MAC_PORTS-1:0]    rst_rx_n;

  hg_reset_sync u_core_reset (
    .clk_i  (clk_core_i),
    .rst_ni (rst_core_ni),
    .rst_no (rst_core_n)
  );

  hg_reset_sync u_tx_reset (
    .clk_i  (clk_tx_i),
    .rst_ni (rst_tx_ni),
    .rst_no (rst_tx_n)
  );

  for (genvar port = 0; port < MAC_PORTS; port++) begin : g_rx_reset
    hg_reset_sync u_rx_reset (
      .clk_i  (clk_rx_i[port]),
      .rst_ni (rst_rx_ni[port]),
      .rst_no (rst_rx_n[port])
    );
  end

  // initialization
  logic    classifier_done;
  logic    buffer_done;
  logic    queue_done;
  logic    policer_done;
  logic    reconfig_done;
  logic    mgmt_done;
  logic    units_done_q;
  logic    core_ready;

  always_ff @(posedge clk_core_i or negedge rst_core_n) begin
    if (!rst_core_n) begin
      units_done_q <= 1'b0;
    end else begin
      units_done_q <= classifier_done && buffer_done && queue_done && policer_done
                      && reconfig_done;
    end
  end

  assign core_ready = mgmt_done;

  // configuration; the bank fields are copies of the reconfiguration
  // controller's state, so the top reads every other field
  /* verilator lint_off UNUSEDSIGNAL */
  hg_cfg_t cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  // schedule epochs and dispatch tables from the reconfiguration controller
  hg_epoch_t [HG_PORTS-1:0]                       epoch;
  logic                                           active_bank;
  hg_table_info_t [1:0][HG_MAC_PORTS-1:0]         table_info;
  logic [HG_MAC_PORTS-1:0]                        entry_req_valid;
  logic [HG_MAC_PORTS-1:0]                        entry_req_ready;
  hg_entry_req_t [HG_MAC_PORTS-1:0]               entry_req;
  logic [HG_MAC_PORTS-1:0]                        entry_rsp_valid;
  hg_entry_t [HG_MAC_PORTS-1:0]                   entry_rsp;
  logic                                           step_hold;
  logic [1:0]                                     stream_rd_valid;
  logic [1:0]                                     stream_rd_grant;
  hg_stream_rd_t [1:0]                            stream_rd;
  logic [1:0]                                     stream_rd_rsp_valid;
  hg_stream_rec_t                                 stream_rd_rsp;

  // tx cycle count shared by the transmitters
  hg_count_t tx_count;
  hg_count_t tx_count_gray;

  hg_cycle_counter u_tx_counter (
    .clk_i        (clk_tx_i),
    .rst_ni       (rst_tx_n),
    .count_o      (tx_count),
    .count_gray_o (tx_count_gray)
  );

  // MACs and the host port feed the ingress ports with one word format
  logic [HG_PORTS-1:0]           in_valid;
  logic [HG_PORTS-1:0]           in_ready;
  hg_rx_word_t [HG_PORTS-1:0]    in_word;
  logic [HG_PORTS-1:0]           in_active;
  hg_ingress_pkg::hg_host_stamp_t host_stamp;
  hg_timebus_t                   timebus;

  logic [HG_PORTS-1:0]           tx_valid;
  logic [HG_PORTS-1:0]           tx_ready;
  hg_tx_word_t [HG_PORTS-1:0]    tx_word;
  logic [HG_PORTS-1:0][15:0]     tx_user;
  logic [HG_PORTS-1:0]           tx_active;
  logic [HG_PORTS-1:0]           tx_late;
  logic [HG_PORTS-1:0]           tx_sent;
  logic [HG_PORTS-1:0]           tx_underrun;
  logic [HG_PORTS-1:0]           tx_sync_late;

  hg_count_t [HG_MAC_PORTS-1:0]  rx_count_gray;
  logic [HG_MAC_PORTS-1:0]       rx_active;
  logic [HG_MAC_PORTS-1:0]       rx_dropped;

  for (genvar port = 0; port < HG_MAC_PORTS; port++) begin : g_mac
    if (port < MAC_PORTS) begin : g_used
      hg_mac u_mac (
        .clk_core_i      (clk_core_i),
        .rst_core_ni     (rst_core_n),
        .clk_rx_i        (clk_rx_i[port]),
        .rst_rx_ni       (rst_rx_n[port]),
        .clk_tx_i        (clk_tx_i),
        .rst_tx_ni       (rst_tx_n),
        .xgmii_rxd_i     (xgmii_rxd_i[port]),
        .xgmii_rxc_i     (xgmii_rxc_i[port]),
        .xgmii_txd_o     (xgmii_txd_o[port]),
        .xgmii_txc_o     (xgmii_txc_o[port]),
        .tx_count_i      (tx_count),
        .rx_count_gray_o (rx_count_gray[port]),
        .core_ready_i    (core_ready),
        .rx_valid_o      (in_valid[port]),
        .rx_ready_i      (in_ready[port]),
        .rx_word_o       (in_word[port]),
        .rx_active_o     (in_active[port]),
        .tx_valid_i      (tx_valid[port]),
        .tx_ready_o      (tx_ready[port]),
        .tx_word_i       (tx_word[port]),
        .tx_active_o     (tx_active[port]),
        .rx_dropped_o    (rx_dropped[port]),
        .tx_late_o       (tx_late[port]),
        .tx_sent_o       (tx_sent[port]),
        .tx_underrun_o   (tx_underrun[port]),
        .tx_sync_late_o  (tx_sync_late[port])
      );
      assign rx_active[port] = in_active[port];
    end else begin : g_unused
      assign rx_count_gray[port] = '0;
      assign rx_active[port]     = 1'b0;
      assign rx_dropped[port]    = 1'b0;
      assign in_valid[port]      = 1'b0;
      assign in_word[port]       = '0;
      assign in_active[port]     = 1'b0;
      assign tx_ready[port]      = 1'b0;
      assign tx_active[port]     = 1'b0;
      assign tx_late[port]       = 1'b0;
      assign tx_sent[port]       = 1'b0;
      assign tx_underrun[port]   = 1'b0;
      assign tx_sync_late[port]  = 1'b0;
    end
  end

  hg_host_port u_host_port (
    .clk_i       (clk_core_i),
    .rst_ni      (rst_core_n),
    .init_done_i (core_ready),
    .timebus_i   (timebus),
    .s_tvalid_i  (host_in_tvalid_i),
    .s_tready_o  (host_in_tready_o),
    .s_tdata_i   (host_in_tdata_i),
    .s_tkeep_i   (host_in_tkeep_i),
    .s_tlast_i   (host_in_tlast_i),
    .s_tuser_i   (host_in_tuser_i),
    .in_valid_o  (in_valid[HG_HOST_PORT]),
    .in_ready_i  (in_ready[HG_HOST_PORT]),
    .in_word_o   (in_word[HG_HOST_PORT]),
    .in_stamp_o  (host_stamp),
    .m_tvalid_o  (host_out_tvalid_o),
    .m_tready_i  (host_out_tready_i),
    .m_tdata_o   (host_out_tdata_o),
    .m_tkeep_o   (host_out_tkeep_o),
    .m_tlast_o   (host_out_tlast_o),
    .m_tuser_o   (host_out_tuser_o),
    .out_valid_i (tx_valid[HG_HOST_PORT]),
    .out_ready_o (tx_ready[HG_HOST_PORT]),
    .out_word_i  (tx_word[HG_HOST_PORT]),
    .out_user_i  (tx_user[HG_HOST_PORT])
  );

  assign in_active[HG_HOST_PORT] = core_ready;
  assign tx_active[HG_HOST_PORT] = core_ready;
  assign tx_late[HG_HOST_PORT]   = 1'b0;
  assign tx_sent[HG_HOST_PORT]   = 1'b0;
  assign tx_underrun[HG_HOST_PORT] = 1'b0;
  assign tx_sync_late[HG_HOST_PORT] = 1'b0;

  // time base
  hg_obs_t [HG_MAC_PORTS-1:0]  rx_obs;
  hg_obs_t                     tx_obs;
  logic                        time_set_valid;
  hg_ns_t                      time_set_ns;
  logic                        tx_domain_active;

  assign tx_domain_active = |tx_active[MAC_PORTS-1:0];

  // synchronization outputs to the time base
  logic                             sync_step_valid;
  hg_ns_t                           sync_step_ns;
  logic [63:0]                      sync_increment;
  logic                             sync_synced;
  logic           [HG_PORTS-1:0]    sync_frame_valid;
  logic           [HG_PORTS-1:0]    sync_frame_ready;
  hg_sync_frame_t [HG_PORTS-1:0]    sync_frame;

  hg_time_base u_time_base (
    .clk_i           (clk_core_i),
    .rst_ni          (rst_core_n),
    .cycle_len_ns_i  (cfg.cycle_len_ns),
    .increment_i     (sync_increment),
    .synced_i        (sync_synced),
    .step_valid_i    (sync_step_valid),
    .step_ns_i       (sync_step_ns),
    .set_valid_i     (time_set_valid),
    .set_ns_i        (time_set_ns),
    .step_hold_i     (step_hold),
    .rx_count_gray_i (rx_count_gray),
    .rx_active_i     (rx_active),
    .tx_count_gray_i (tx_count_gray),
    .tx_active_i     (tx_domain_active),
    .timebus_o       (timebus),
    .rx_obs_o        (rx_obs),
    .tx_obs_o        (tx_obs)
  );

  // ingress ports
  logic [HG_PORTS-1:0]            lookup_valid;
  logic [HG_PORTS-1:0]            lookup_ready;
  hg_lookup_req_t [HG_PORTS-1:0]  lookup_req;
  logic [HG_PORTS-1:0]            lookup_rsp_valid;
  hg_lookup_rsp_t                 lookup_rsp;

  logic [HG_PORTS-1:0]            beat_valid;
  logic [HG_PORTS-1:0]            beat_ready;
  hg_beat_wr_t [HG_PORTS-1:0]     beat;
  logic [HG_PORTS-1:0]            chain_valid;
  hg_chain_t                      chain;

  logic [HG_PORTS-1:0]            eof_valid;
  logic [HG_PORTS-1:0]            eof_ready;
  hg_eof_rec_t [HG_PORTS-1:0]     eof;

  for (genvar port = 0; port < HG_PORTS; port++) begin : g_ingress
    if (port < MAC_PORTS || port == HG_HOST_PORT) begin : g_used
      hg_ingress_port #(
        .PORT    (hg_port_t'(port)),
        .IS_HOST (port == HG_HOST_PORT)
      ) u_ingress (
        .clk_i              (clk_core_i),
        .rst_ni             (rst_core_n),
        .init_done_i        (core_ready),
        .timebus_i          (timebus),
        .rx_obs_i           (rx_obs[port % HG_MAC_PORTS]),
        .default_vid_i      (cfg.default_vid[port]),
        .epoch_i            (epoch[port]),
        .in_valid_i         (in_valid[port]),
        .in_ready_o         (in_ready[port]),
        .in_word_i          (in_word[port]),
        .host_stamp_i       (port == HG_HOST_PORT ? host_stamp : '0),
        .in_active_i        (in_active[port]),
        .lookup_valid_o     (lookup_valid[port]),
        .lookup_ready_i     (lookup_ready[port]),
        .lookup_req_o       (lookup_req[port]),
        .lookup_rsp_valid_i (lookup_rsp_valid[port]),
        .lookup_rsp_i       (lookup_rsp),
        .beat_valid_o       (beat_valid[port]),
        .beat_ready_i       (beat_ready[port]),
        .beat_o             (beat[port]),
        .chain_valid_i      (chain_valid[port]),
        .chain_i            (chain),
        .eof_valid_o        (eof_valid[port]),
        .eof_ready_i        (eof_ready[port]),
        .eof_o              (eof[port]),
        .sync_valid_o       (sync_frame_valid[port]),
        .sync_ready_i       (sync_frame_ready[port]),
        .sync_frame_o       (sync_frame[port])
      );
    end else begin : g_unused
      assign in_ready[port]     = 1'b0;
      assign lookup_valid[port] = 1'b0;
      assign lookup_req[port]   = '0;
      assign beat_valid[port]   = 1'b0;
      assign beat[port]         = '0;
      assign eof_valid[port]    = 1'b0;
      assign eof[port]          = '0;
      assign sync_frame_valid[port] = 1'b0;
      assign sync_frame[port]       = '0;
    end
  end

  // classifier
  logic          table_req_valid;
  logic          table_req_ready;
  hg_table_req_t table_req;
  logic          table_rsp_valid;
  hg_table_rsp_t table_rsp;

  hg_classifier #(
    .BUCKETS (BUCKETS),
    .STREAMS (STREAMS)
  ) u_classifier (
    .clk_i              (clk_core_i),
    .rst_ni             (rst_core_n),
    .init_done_o        (classifier_done),
    .lookup_valid_i     (lookup_valid),
    .lookup_ready_o     (lookup_ready),
    .lookup_req_i       (lookup_req),
    .lookup_rsp_valid_o (lookup_rsp_valid),
    .lookup_rsp_o       (lookup_rsp),
    .table_req_valid_i  (table_req_valid),
    .table_req_ready_o  (table_req_ready),
    .table_req_i        (table_req),
    .table_rsp_valid_o  (table_rsp_valid),
    .table_rsp_o        (table_rsp),
    .stream_rd_valid_i     (stream_rd_valid),
    .stream_rd_grant_o     (stream_rd_grant),
    .stream_rd_i           (stream_rd),
    .stream_rd_rsp_valid_o (stream_rd_rsp_valid),
    .stream_rd_rsp_o       (stream_rd_rsp)
  );

  // admission
  logic                           desc_wr_valid;
  hg_cell_t                       desc_wr_handle;
  hg_desc_t                       desc_wr;
  logic                           free_valid;
  logic                           free_ready;
  hg_free_t                       free_request;
  logic                           enq_valid;
  hg_enq_t                        enq;
  logic                           tt_enq_valid;
  hg_tt_enq_t                     tt_enq;
  logic                           tt_enq_rsp_valid;
  logic [HG_MAC_PORTS-1:0]        tt_enq_refused;
  logic                           in_event_valid;
  logic                           in_event_ready;
  hg_in_event_t                   in_event;
  logic                           stream_event_valid;
  logic                           stream_event_ready;
  hg_stream_event_t               stream_event;

  hg_policer #(
    .STREAMS (STREAMS)
  ) u_policer (
    .clk_i                (clk_core_i),
    .rst_ni               (rst_core_n),
    .init_done_o          (policer_done),
    .timebus_i            (timebus),
    .be_rate_i            (cfg.be_rate),
    .active_bank_i        (active_bank),
    .eof_valid_i          (eof_valid),
    .eof_ready_o          (eof_ready),
    .eof_i                (eof),
    .desc_wr_valid_o      (desc_wr_valid),
    .desc_wr_handle_o     (desc_wr_handle),
    .desc_wr_o            (desc_wr),
    .free_valid_o         (free_valid),
    .free_ready_i         (free_ready),
    .free_o               (free_request),
    .enq_valid_o          (enq_valid),
    .enq_o                (enq),
    .tt_enq_valid_o       (tt_enq_valid),
    .tt_enq_o             (tt_enq),
    .tt_enq_rsp_valid_i   (tt_enq_rsp_valid),
    .tt_enq_refused_i     (tt_enq_refused),
    .in_event_valid_o     (in_event_valid),
    .in_event_ready_i     (in_event_ready),
    .in_event_o           (in_event),
    .stream_event_valid_o (stream_event_valid),
    .stream_event_ready_i (stream_event_ready),
    .stream_event_o       (stream_event)
  );

  // buffer
  logic [HG_PORTS-1:0]            desc_rd_valid;
  logic [HG_PORTS-1:0]            desc_rd_ready;
  hg_cell_t [HG_PORTS-1:0]        desc_rd_handle;
  logic [HG_PORTS-1:0]            desc_rd_rsp_valid;
  hg_desc_t                       desc_rd_rsp;
  logic [HG_PORTS-1:0]            link_rd_valid;
  logic [HG_PORTS-1:0]            link_rd_ready;
  hg_cell_t [HG_PORTS-1:0]        link_rd_cell;
  logic [HG_PORTS-1:0]            link_rd_rsp_valid;
  hg_cell_t                       link_rd_next;
  logic                           link_rd_broken;
  logic [HG_PORTS-1:0]            data_rd_valid;
  logic [HG_PORTS-1:0]            data_rd_ready;
  hg_beat_addr_t [HG_PORTS-1:0]   data_rd_addr;
  logic [HG_PORTS-1:0]            data_rd_rsp_valid;
  logic [HG_BEAT_W-1:0]           data_rd_data;
  logic                           data_rd_error;
  logic [HG_PORTS-1:0]            release_valid;
  logic [HG_PORTS-1:0]            release_ready;
  hg_release_t [HG_PORTS-1:0]     release_request;
  logic [2:0]                     bm_ecc_valid;
  hg_ecc_event_t [2:0]            bm_ecc_event;
  logic [2:0]                     bm_inject_arm;
  logic [2:0]                     bm_inject_done;
  logic                           inject_double;
  logic [HG_CELL_W:0]             free_cells;
  logic [HG_CELL_W:0]             lost_cells;
  logic                           lost_charge_valid;
  logic                           lost_charge_ready;
  hg_lost_charge_t                lost_charge;

  hg_buffer_manager #(
    .CELLS (CELLS)
  ) u_buffer (
    .clk_i               (clk_core_i),
    .rst_ni              (rst_core_n),
    .init_done_o         (buffer_done),
    .share_i             (cfg.share),
    .beat_valid_i        (beat_valid),
    .beat_ready_o        (beat_ready),
    .beat_i              (beat),
    .chain_valid_o       (chain_valid),
    .chain_o             (chain),
    .desc_wr_valid_i     (desc_wr_valid),
    .desc_wr_handle_i    (desc_wr_handle),
    .desc_wr_i           (desc_wr),
    .free_valid_i        (free_valid),
    .free_ready_o        (free_ready),
    .free_i              (free_request),
    .desc_rd_valid_i     (desc_rd_valid),
    .desc_rd_ready_o     (desc_rd_ready),
    .desc_rd_handle_i    (desc_rd_handle),
    .desc_rd_rsp_valid_o (desc_rd_rsp_valid),
    .desc_rd_rsp_o       (desc_rd_rsp),
    .link_rd_valid_i     (link_rd_valid),
    .link_rd_ready_o     (link_rd_ready),
    .link_rd_cell_i      (link_rd_cell),
    .link_rd_rsp_valid_o (link_rd_rsp_valid),
    .link_rd_next_o      (link_rd_next),
    .link_rd_broken_o    (link_rd_broken),
    .data_rd_valid_i     (data_rd_valid),
    .data_rd_ready_o     (data_rd_ready),
    .data_rd_addr_i      (data_rd_addr),
    .data_rd_rsp_valid_o (data_rd_rsp_valid),
    .data_rd_data_o      (data_rd_data),
    .data_rd_error_o     (data_rd_error),
    .release_valid_i     (release_valid),
    .release_ready_o     (release_ready),
    .release_i           (release_request),
    .ecc_valid_o         (bm_ecc_valid),
    .ecc_event_o         (bm_ecc_event),
    .inject_arm_i        (bm_inject_arm),
    .inject_double_i     (inject_double),
    .inject_done_o       (bm_inject_done),
    .lost_valid_i        (lost_charge_valid),
    .lost_ready_o        (lost_charge_ready),
    .lost_i              (lost_charge),
    .free_cells_o        (free_cells),
    .lost_cells_o        (lost_cells)
  );

  // queues
  hg_qhead_t [HG_PORTS-1:0][HG_QUEUES-1:0] qhead;
  logic [HG_PORTS-1:0]                     deq_valid;
  hg_queue_t [HG_PORTS-1:0]                deq_queue;
  logic [HG_MAC_PORTS-1:0]                 slot_req_valid;
  hg_slot_req_t [HG_MAC_PORTS-1:0]         slot_req;
  logic [HG_MAC_PORTS-1:0]                 slot_rsp_valid;
  hg_slot_rsp_t [HG_MAC_PORTS-1:0]         slot_rsp;
  logic [HG_PORTS-1:0]                     queue_discard_valid;
  hg_len_t [HG_PORTS-1:0]                  queue_discard_frames;
  logic [HG_PORTS-1:0]                     qm_ecc_valid;
  hg_ecc_event_t [HG_PORTS-1:0]            qm_ecc_event;
  logic                                    qm_inject_arm;
  logic                                    qm_inject_done;

  hg_queue_manager #(
    .CELLS   (CELLS),
    .STREAMS (STREAMS)
  ) u_queues (
    .clk_i              (clk_core_i),
    .rst_ni             (rst_core_n),
    .init_done_o        (queue_done),
    .enq_valid_i        (enq_valid),
    .enq_i              (enq),
    .tt_enq_valid_i     (tt_enq_valid),
    .tt_enq_i           (tt_enq),
    .tt_enq_rsp_valid_o (tt_enq_rsp_valid),
    .tt_enq_refused_o   (tt_enq_refused),
    .qhead_o            (qhead),
    .deq_valid_i        (deq_valid),
    .deq_queue_i        (deq_queue),
    .slot_req_valid_i   (slot_req_valid),
    .slot_req_i         (slot_req),
    .slot_rsp_valid_o   (slot_rsp_valid),
    .slot_rsp_o         (slot_rsp),
    .discard_valid_o    (queue_discard_valid),
    .discard_frames_o   (queue_discard_frames),
    .ecc_valid_o        (qm_ecc_valid),
    .ecc_event_o        (qm_ecc_event),
    .lost_valid_o       (lost_charge_valid),
    .lost_ready_i       (lost_charge_ready),
    .lost_o             (lost_charge),
    .inject_arm_i       (qm_inject_arm),
    .inject_double_i    (inject_double),
    .inject_done_o      (qm_inject_done)
  );

  // egress lanes; the fetch inside each lane is brought out for the testbench checkers
  /* verilator lint_off UNUSEDSIGNAL */
  logic [HG_PORTS-1:0]          fetch_valid;
  logic [HG_PORTS-1:0]          fetch_ready;
  hg_fetch_t [HG_PORTS-1:0]     fetch;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [HG_PORTS-1:0]          eg_event_valid;
  logic [HG_PORTS-1:0]          eg_event_ready;
  hg_eg_event_t [HG_PORTS-1:0]  eg_event;

  // dispatcher counter events
  logic [HG_MAC_PORTS-1:0]         dispatch_event_valid;
  logic [HG_MAC_PORTS-1:0]         dispatch_event_ready;
  hg_eg_event_t [HG_MAC_PORTS-1:0] dispatch_event;

  // scrubber, requester 1 of the stream table read port
  logic [HG_MAC_PORTS-1:0] scrub_valid;
  logic [HG_MAC_PORTS-1:0] scrub_ready;
  hg_stream_t              scrub_stream;

  hg_scrubber #(
    .STREAMS (STREAMS)
  ) u_scrubber (
    .clk_i            (clk_core_i),
    .rst_ni           (rst_core_n),
    .init_done_i      (core_ready),
    .epoch_i          (epoch[HG_HOST_PORT]),
    .read_req_o       (stream_rd_valid[1]),
    .read_gnt_i       (stream_rd_grant[1]),
    .read_o           (stream_rd[1]),
    .read_rsp_valid_i (stream_rd_rsp_valid[1]),
    .read_rsp_i       (stream_rd_rsp),
    .scrub_valid_o    (scrub_valid),
    .scrub_ready_i    (scrub_ready),
    .scrub_stream_o   (scrub_stream)
  );

  for (genvar port = 0; port < HG_PORTS; port++) begin : g_egress
    if (port < MAC_PORTS || port == HG_HOST_PORT) begin : g_used
      localparam bit HOST = (port == HG_HOST_PORT);
      localparam int unsigned MAC = port % HG_MAC_PORTS;

      // the host lane has no schedule, so its schedule outputs go nowhere
      /* verilator lint_off UNUSEDSIGNAL */
      logic         slot_req_valid_lane;
      hg_slot_req_t slot_req_lane;
      logic         entry_req_ready_lane;
      logic         entry_rsp_valid_lane;
      hg_entry_t    entry_rsp_lane;
      logic         scrub_ready_lane;
      logic         event_valid_lane;
      hg_eg_event_t event_lane;
      /* verilator lint_on UNUSEDSIGNAL */

      if (!HOST) begin : g_schedule
        assign slot_req_valid[MAC]       = slot_req_valid_lane;
        assign slot_req[MAC]             = slot_req_lane;
        assign entry_req_ready[MAC]      = entry_req_ready_lane;
        assign entry_rsp_valid[MAC]      = entry_rsp_valid_lane;
        assign entry_rsp[MAC]            = entry_rsp_lane;
        assign scrub_ready[MAC]          = scrub_ready_lane;
        assign dispatch_event_valid[MAC] = event_valid_lane;
        assign dispatch_event[MAC]       = event_lane;
      end

      hg_egress_lane #(
        .PORT             (hg_port_t'(port)),
        .IS_HOST          (HOST),
        .DISPATCH_ENTRIES (DISPATCH_ENTRIES)
      ) u_lane (
        .clk_i                  (clk_core_i),
        .rst_ni                 (rst_core_n),
        .timebus_i              (timebus),
        .tx_obs_i               (tx_obs),
        .drr_quantum_i          (cfg.drr_quantum[port]),
        .epoch_i                (epoch[port]),
        .table_info_i           ({table_info[1][MAC], table_info[0][MAC]}),
        .entry_req_valid_i      (!HOST && entry_req_valid[MAC]),
        .entry_req_ready_o      (entry_req_ready_lane),
        .entry_req_i            (entry_req[MAC]),
        .entry_rsp_valid_o      (entry_rsp_valid_lane),
        .entry_rsp_o            (entry_rsp_lane),
        .scrub_valid_i          (!HOST && scrub_valid[MAC]),
        .scrub_ready_o          (scrub_ready_lane),
        .scrub_stream_i         (scrub_stream),
        .qhead_i                (qhead[port]),
        .deq_valid_o            (deq_valid[port]),
        .deq_queue_o            (deq_queue[port]),
        .slot_req_valid_o       (slot_req_valid_lane),
        .slot_req_o             (slot_req_lane),
        .slot_rsp_valid_i       (!HOST && slot_rsp_valid[MAC]),
        .slot_rsp_i             (HOST ? '0 : slot_rsp[MAC]),
        .dispatch_event_valid_o (event_valid_lane),
        .dispatch_event_ready_i (HOST || dispatch_event_ready[MAC]),
        .dispatch_event_o       (event_lane),
        .fetch_valid_o          (fetch_valid[port]),
        .fetch_ready_o          (fetch_ready[port]),
        .fetch_o                (fetch[port]),
        .desc_rd_valid_o        (desc_rd_valid[port]),
        .desc_rd_ready_i        (desc_rd_ready[port]),
        .desc_rd_handle_o       (desc_rd_handle[port]),
        .desc_rd_rsp_valid_i    (desc_rd_rsp_valid[port]),
        .desc_rd_rsp_i          (desc_rd_rsp),
        .link_rd_valid_o        (link_rd_valid[port]),
        .link_rd_ready_i        (link_rd_ready[port]),
        .link_rd_cell_o         (link_rd_cell[port]),
        .link_rd_rsp_valid_i    (link_rd_rsp_valid[port]),
        .link_rd_next_i         (link_rd_next),
        .link_rd_broken_i       (link_rd_broken),
        .data_rd_valid_o        (data_rd_valid[port]),
        .data_rd_ready_i        (data_rd_ready[port]),
        .data_rd_addr_o         (data_rd_addr[port]),
        .data_rd_rsp_valid_i    (data_rd_rsp_valid[port]),
        .data_rd_data_i         (data_rd_data),
        .data_rd_error_i        (data_rd_error),
        .release_valid_o        (release_valid[port]),
        .release_ready_i        (release_ready[port]),
        .release_o              (release_request[port]),
        .tx_valid_o             (tx_valid[port]),
        .tx_ready_i             (tx_ready[port]),
        .tx_word_o              (tx_word[port]),
        .tx_user_o              (tx_user[port]),
        .tx_active_i            (tx_active[port]),
        .tx_late_i              (tx_late[port]),
        .tx_sent_i              (tx_sent[port]),
        .tx_underrun_i          (tx_underrun[port]),
        .tx_sync_late_i         (tx_sync_late[port]),
        .eg_event_valid_o       (eg_event_valid[port]),
        .eg_event_ready_i       (eg_event_ready[port]),
        .eg_event_o             (eg_event[port])
      );
    end else begin : g_unused
      assign slot_req_valid[port % HG_MAC_PORTS] = 1'b0;
      assign slot_req[port % HG_MAC_PORTS]       = '0;
      assign entry_req_ready[port % HG_MAC_PORTS] = 1'b0;
      assign entry_rsp_valid[port % HG_MAC_PORTS] = 1'b0;
      assign entry_rsp[port % HG_MAC_PORTS]       = '0;
      assign scrub_ready[port % HG_MAC_PORTS]     = 1'b1;
      assign dispatch_event_valid[port % HG_MAC_PORTS] = 1'b0;
      assign dispatch_event[port % HG_MAC_PORTS]       = '0;
      assign deq_valid[port]                     = 1'b0;
      assign deq_queue[port]                     = '0;
      assign fetch_valid[port]                   = 1'b0;
      assign fetch[port]                         = '0;
      assign desc_rd_valid[port]                 = 1'b0;
      assign desc_rd_handle[port]                = '0;
      assign link_rd_valid[port]                 = 1'b0;
      assign link_rd_cell[port]                  = '0;
      assign data_rd_valid[port]                 = 1'b0;
      assign data_rd_addr[port]                  = '0;
      assign release_valid[port]                 = 1'b0;
      assign release_request[port]               = '0;
      assign tx_valid[port]                      = 1'b0;
      assign tx_word[port]                       = '0;
      assign tx_user[port]                       = '0;
      assign eg_event_valid[port]                = 1'b0;
      assign eg_event[port]                      = '0;
    end
  end

  // bank state and schedule registers
  logic        control_valid;
  logic        control_active_bank;
  logic        control_started;
  logic        schedule_started;
  logic [1:0]  bank_writable;
  logic [1:0]  bank_written;
  logic [1:0]  bank_writing;
  logic        write_refused;

  // schedule and sync register blocks
  logic        sched_req_valid;
  logic        sched_req_ready;
  hg_reg_req_t sched_req;
  logic        sched_rsp_valid;
  hg_reg_rsp_t sched_rsp;
  logic        validate_done;
  logic        commit_activated;
  logic        commit_refused;
  logic        sync_req_valid;
  logic        sync_req_ready;
  hg_reg_req_t sync_req;
  logic        sync_rsp_valid;
  hg_reg_rsp_t sync_rsp;
  logic        sync_state;
  logic        sync_write_refused;
  logic        any_write_refused;

  hg_reconfig #(
    .MAC_PORTS        (MAC_PORTS),
    .STREAMS          (STREAMS),
    .DISPATCH_ENTRIES (DISPATCH_ENTRIES),
    .EPOCH_COPIES     (HG_PORTS)
  ) u_reconfig (
    .clk_i                 (clk_core_i),
    .rst_ni                (rst_core_n),
    .init_done_o           (reconfig_done),
    .timebus_i             (timebus),
    .step_hold_o           (step_hold),
    .control_valid_i       (control_valid),
    .control_active_bank_i (control_active_bank),
    .control_started_i     (control_started),
    .active_bank_o         (active_bank),
    .schedule_started_o    (schedule_started),
    .bank_writable_o       (bank_writable),
    .bank_written_i        (bank_written),
    .bank_writing_i        (bank_writing),
    .write_refused_o       (write_refused),
    .req_valid_i           (sched_req_valid),
    .req_ready_o           (sched_req_ready),
    .req_i                 (sched_req),
    .rsp_valid_o           (sched_rsp_valid),
    .rsp_o                 (sched_rsp),
    .validate_done_o       (validate_done),
    .commit_activated_o    (commit_activated),
    .commit_refused_o      (commit_refused),
    .epoch_o               (epoch),
    .table_info_o          (table_info),
    .entry_req_valid_o     (entry_req_valid),
    .entry_req_ready_i     (entry_req_ready),
    .entry_req_o           (entry_req),
    .entry_rsp_valid_i     (entry_rsp_valid),
    .entry_rsp_i           (entry_rsp),
    .stream_rd_valid_o     (stream_rd_valid[0]),
    .stream_rd_grant_i     (stream_rd_grant[0]),
    .stream_rd_o           (stream_rd[0]),
    .stream_rd_rsp_valid_i (stream_rd_rsp_valid[0]),
    .stream_rd_rsp_i       (stream_rd_rsp)
  );

  // synchronization, with its own register block
  hg_sync u_sync (
    .clk_i            (clk_core_i),
    .rst_ni           (rst_core_n),
    .enable_i         (cfg.sync_enable),
    .base_increment_i (cfg.increment),
    .timebus_i        (timebus),
    .frame_valid_i    (sync_frame_valid),
    .frame_ready_o    (sync_frame_ready),
    .frame_i          (sync_frame),
    .reg_req_valid_i  (sync_req_valid),
    .reg_req_ready_o  (sync_req_ready),
    .reg_req_i        (sync_req),
    .reg_rsp_valid_o  (sync_rsp_valid),
    .reg_rsp_o        (sync_rsp),
    .state_irq_o      (sync_state),
    .write_refused_o  (sync_write_refused),
    .step_valid_o     (sync_step_valid),
    .step_ns_o        (sync_step_ns),
    .increment_o      (sync_increment),
    .synced_o         (sync_synced)
  );

  // management
  assign any_write_refused = write_refused || sync_write_refused;

  hg_mgmt #(
    .STREAMS (STREAMS)
  ) u_mgmt (
    .clk_i                  (clk_core_i),
    .rst_ni                 (rst_core_n),
    .units_done_i           (units_done_q),
    .init_done_o            (mgmt_done),
    .s_axil_awaddr_i        (s_axil_awaddr_i),
    .s_axil_awprot_i        (s_axil_awprot_i),
    .s_axil_awvalid_i       (s_axil_awvalid_i),
    .s_axil_awready_o       (s_axil_awready_o),
    .s_axil_wdata_i         (s_axil_wdata_i),
    .s_axil_wstrb_i         (s_axil_wstrb_i),
    .s_axil_wvalid_i        (s_axil_wvalid_i),
    .s_axil_wready_o        (s_axil_wready_o),
    .s_axil_bresp_o         (s_axil_bresp_o),
    .s_axil_bvalid_o        (s_axil_bvalid_o),
    .s_axil_bready_i        (s_axil_bready_i),
    .s_axil_araddr_i        (s_axil_araddr_i),
    .s_axil_arprot_i        (s_axil_arprot_i),
    .s_axil_arvalid_i       (s_axil_arvalid_i),
    .s_axil_arready_o       (s_axil_arready_o),
    .s_axil_rdata_o         (s_axil_rdata_o),
    .s_axil_rresp_o         (s_axil_rresp_o),
    .s_axil_rvalid_o        (s_axil_rvalid_o),
    .s_axil_rready_i        (s_axil_rready_i),
    .irq_o                  (irq_o),
    .cfg_o                  (cfg),
    .table_req_valid_o      (table_req_valid),
    .table_req_ready_i      (table_req_ready),
    .table_req_o            (table_req),
    .table_rsp_valid_i      (table_rsp_valid),
    .table_rsp_i            (table_rsp),
    .timebus_i              (timebus),
    .time_set_valid_o       (time_set_valid),
    .time_set_ns_o          (time_set_ns),
    .control_valid_o        (control_valid),
    .control_active_bank_o  (control_active_bank),
    .control_started_o      (control_started),
    .active_bank_i          (active_bank),
    .schedule_started_i     (schedule_started),
    .bank_writable_i        (bank_writable),
    .bank_written_o         (bank_written),
    .bank_writing_o         (bank_writing),
    .sched_req_valid_o      (sched_req_valid),
    .sched_req_ready_i      (sched_req_ready),
    .sched_req_o            (sched_req),
    .sched_rsp_valid_i      (sched_rsp_valid),
    .sched_rsp_i            (sched_rsp),
    .sync_req_valid_o       (sync_req_valid),
    .sync_req_ready_i       (sync_req_ready),
    .sync_req_o             (sync_req),
    .sync_rsp_valid_i       (sync_rsp_valid),
    .sync_rsp_i             (sync_rsp),
    .sched_write_refused_i  (any_write_refused),
    .validate_done_i        (validate_done),
    .commit_activated_i     (commit_activated),
    .commit_refused_i       (commit_refused),
    .sync_state_i           (sync_state),
    .in_event_valid_i       (in_event_valid),
    .in_event_ready_o       (in_event_ready),
    .in_event_i             (in_event),
    .stream_event_valid_i   (stream_event_valid),
    .stream_event_ready_o   (stream_event_ready),
    .stream_event_i         (stream_event),
    .eg_event_valid_i       (eg_event_valid),
    .eg_event_ready_o       (eg_event_ready),
    .eg_event_i             (eg_event),
    .dispatch_event_valid_i (dispatch_event_valid),
    .dispatch_event_ready_o (dispatch_event_ready),
    .dispatch_event_i       (dispatch_event),
    .mac_rx_dropped_i       (rx_dropped),
    .queue_discard_valid_i  (queue_discard_valid),
    .queue_discard_frames_i (queue_discard_frames),
    .bm_ecc_valid_i         (bm_ecc_valid),
    .bm_ecc_event_i         (bm_ecc_event),
    .qm_ecc_valid_i         (qm_ecc_valid),
    .qm_ecc_event_i         (qm_ecc_event),
    .bm_inject_arm_o        (bm_inject_arm),
    .qm_inject_arm_o        (qm_inject_arm),
    .inject_double_o        (inject_double),
    .bm_inject_done_i       (bm_inject_done),
    .qm_inject_done_i       (qm_inject_done),
    .free_cells_i           (free_cells),
    .lost_cells_i           (lost_cells)
  );

endmodule
