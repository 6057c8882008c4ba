module hg_tb_top;
  timeunit 1ps; timeprecision 1fs;

  import hg_tb_pkg::*;

  localparam int unsigned Ports = 8;
  localparam realtime TxPeriod = 6400.0;

  logic                   clk_core;
  logic                   clk_tx;
  logic [Ports-1:0]       clk_rx;

  logic [Ports-1:0][63:0] xgmii_rxd;
  logic [Ports-1:0][ 7:0] xgmii_rxc;
  logic [Ports-1:0][63:0] xgmii_txd;
  logic [Ports-1:0][ 7:0] xgmii_txc;
  logic [Ports-1:0]       rst_rx_n;

  hg_tb_ctrl_if ctrl (
      .clk_core(clk_core),
      .clk_tx  (clk_tx)
  );
  hg_axil_if axil (.clk(clk_core));
  hg_axis_if host_in (.clk(clk_core));
  hg_axis_if host_out (.clk(clk_core));

  // clocks
  initial begin
    ctrl.core_period = core_period_from_plusargs();
    clk_core = 1'b0;
    forever begin
      #(ctrl.core_period / 2.0);
      clk_core = ~clk_core;
    end
  end

  initial begin
    clk_tx = 1'b0;
    #(1234.5);
    forever begin
      #(TxPeriod / 2.0);
      clk_tx = ~clk_tx;
    end
  end

  always_ff @(posedge clk_core) ctrl.core_cycles <= ctrl.core_cycles + 1;
  always_ff @(posedge clk_tx) ctrl.tx_cycles <= ctrl.tx_cycles + 1;
  // every reset falls before the first clock edge so that asynchronous resets see an edge
  initial begin
    ctrl.core_cycles = 0;
    ctrl.tx_cycles = 0;
    ctrl.rst_core_n = 1'b1;
    ctrl.rst_tx_n = 1'b1;
    ctrl.read_hold = '0;
    #(10.0);
    ctrl.rst_core_n = 1'b0;
    ctrl.rst_tx_n   = 1'b0;
  end

  for (genvar port = 0; port < Ports; port++) begin : g_port
    hg_xgmii_if rx_if (.clk(clk_rx[port]));
    hg_xgmii_if tx_if (.clk(clk_tx));

    // receive clocks start at spread phases and take their period from the test
    initial begin
      rx_if.period = TxPeriod;
      rx_if.rst_n = 1'b1;
      rx_if.d = {8{8'h07}};
      rx_if.c = 8'hff;
      tx_if.period = TxPeriod;
      tx_if.rst_n = 1'b1;
      clk_rx[port] = 1'b0;
      #(10.0);
      rx_if.rst_n = 1'b0;
      #(307.0 + 731.0 * port);
      forever begin
        #(rx_if.period / 2.0);
        clk_rx[port] = ~clk_rx[port];
      end
    end

    assign xgmii_rxd[port] = rx_if.d;
    assign xgmii_rxc[port] = rx_if.c;
    assign rst_rx_n[port] = rx_if.rst_n;
    assign tx_if.d = xgmii_txd[port];
    assign tx_if.c = xgmii_txc[port];

    initial begin
      rx_vif[port] = rx_if;
      tx_vif[port] = tx_if;
    end
  end

  logic irq;

  assign ctrl.irq = irq;

  hg_top dut (
      .clk_core_i       (clk_core),
      .rst_core_ni      (ctrl.rst_core_n),
      .clk_tx_i         (clk_tx),
      .rst_tx_ni        (ctrl.rst_tx_n),
      .clk_rx_i         (clk_rx),
      .rst_rx_ni        (rst_rx_n),
      .xgmii_rxd_i      (xgmii_rxd),
      .xgmii_rxc_i      (xgmii_rxc),
      .xgmii_txd_o      (xgmii_txd),
      .xgmii_txc_o      (xgmii_txc),
      .host_in_tvalid_i (host_in.tvalid),
      .host_in_tready_o (host_in.tready),
      .host_in_tdata_i  (host_in.tdata),
      .host_in_tkeep_i  (host_in.tkeep),
      .host_in_tlast_i  (host_in.tlast),
      .host_in_tuser_i  (host_in.tuser[15:0]),
      .host_out_tvalid_o(host_out.tvalid),
      .host_out_tready_i(host_out.tready),
      .host_out_tdata_o (host_out.tdata),
      .host_out_tkeep_o (host_out.tkeep),
      .host_out_tlast_o (host_out.tlast),
      .host_out_tuser_o (host_out.tuser),
      .s_axil_awaddr_i  (axil.awaddr),
      .s_axil_awprot_i  (3'b000),
      .s_axil_awvalid_i (axil.awvalid),
      .s_axil_awready_o (axil.awready),
      .s_axil_wdata_i   (axil.wdata),
      .s_axil_wstrb_i   (axil.wstrb),
      .s_axil_wvalid_i  (axil.wvalid),
      .s_axil_wready_o  (axil.wready),
      .s_axil_bresp_o   (axil.bresp),
      .s_axil_bvalid_o  (axil.bvalid),
      .s_axil_bready_i  (axil.bready),
      .s_axil_araddr_i  (axil.araddr),
      .s_axil_arprot_i  (3'b000),
      .s_axil_arvalid_i (axil.arvalid),
      .s_axil_arready_o (axil.arready),
      .s_axil_rdata_o   (axil.rdata),
      .s_axil_rresp_o   (axil.rresp),
      .s_axil_rvalid_o  (axil.rvalid),
      .s_axil_rready_i  (axil.rready),
      .irq_o            (irq)
  );

  // The buffer never sees the read requests of a held port, so the port
  // keeps its request waiting as if the other ports took every grant. The
  // force repeats the buffer manager's own gating and is released as soon as
  // no port is held, so other tests see the design's connection.
  always @(ctrl.read_hold) begin
    if (ctrl.read_hold != '0) begin
      force dut.u_buffer.u_read.data_rd_valid_i =
          dut.data_rd_valid & {Ports + 1{dut.u_buffer.init_done_q}} & ~ctrl.read_hold;
    end else begin
      release dut.u_buffer.u_read.data_rd_valid_i;
    end
  end

  hg_tb_backdoor u_backdoor (.ctrl(ctrl));

  initial begin
    ctrl_vif = ctrl;
    axil_vif = axil;
    host_in_vif = host_in;
    host_out_vif = host_out;
    #1;
    hg_test_runner::run();
  end
endmodule

// property checkers of the formal proofs, in every test
bind hg_buffer_manager hg_tb_buffer_check #(
    .CELLS(CELLS)
) u_tb_buffer_check (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .chain_valid_i  (chain_valid_o),
    .chain_i        (chain_o),
    .release_valid_i(release_valid_i),
    .release_ready_i(release_ready_o),
    .release_i      (release_i),
    .free_valid_i   (free_valid_i),
    .free_ready_i   (free_ready_o),
    .free_i         (free_i),
    .alloc_take_i   (alloc_take),
    .splice_valid_i (splice_valid),
    .splice_ready_i (splice_ready),
    .splice_i       (splice),
    .discard_valid_i(lost_taken),
    .discard_cells_i(lost_q.cells),
    .free_cells_i   (free_cells_o),
    .lost_cells_i   (lost_cells_o)
);

bind hg_top hg_tb_epoch_check u_tb_epoch_check (
    .clk_i  (clk_core_i),
    .rst_ni (rst_core_n),
    .epoch_i(epoch)
);

bind hg_classifier hg_tb_cuckoo_check u_tb_cuckoo_check (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .table_req_valid_i (table_req_valid_i),
    .table_req_ready_i (table_req_ready_o),
    .table_req_i       (table_req_i),
    .table_rsp_valid_i (table_rsp_valid_o),
    .table_rsp_i       (table_rsp_o),
    .lookup_read_i     (u_lookup.hash_valid_q),
    .lookup_key_i      (u_lookup.hash_q.key),
    .lookup_short_i    (u_lookup.hash_q.short_header),
    .lookup_rsp_valid_i(lookup_rsp_valid_o),
    .lookup_rsp_i      (lookup_rsp_o)
);

bind hg_dispatch hg_tb_guard_check u_tb_guard_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .fetch_valid_i (fetch_valid_o),
    .fetch_ready_i (fetch_ready_i),
    .fetch_i       (fetch_o),
    .running_i     (running),
    .pending_i     (pending),
    .pending_time_i(pending_time),
    .next_known_i  (next_known),
    .next_time_i   (next_time),
    .resolve_i     (resolve),
    .empty_i       (empty)
);

bind hg_top hg_tb_slot_check #(
    .STREAMS(STREAMS)
) u_tb_slot_check (
    .clk_i             (clk_core_i),
    .rst_ni            (rst_core_n),
    .tt_enq_i          (tt_enq),
    .tt_enq_rsp_valid_i(tt_enq_rsp_valid),
    .tt_enq_refused_i  (tt_enq_refused),
    .slot_req_valid_i  (slot_req_valid),
    .slot_req_i        (slot_req),
    .slot_rsp_valid_i  (slot_rsp_valid),
    .slot_rsp_i        (slot_rsp),
    .fetch_valid_i     (fetch_valid),
    .fetch_ready_i     (fetch_ready),
    .fetch_i           (fetch)
);
