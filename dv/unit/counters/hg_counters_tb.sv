`timescale 1ns / 1ps

module hg_counters_tb;
  import hg_pkg::*;

  parameter int unsigned STREAMS = HG_STREAMS;

  localparam realtime CorePeriod = 1.739;
  localparam realtime LinePeriod = 6.4;
  localparam int unsigned PendingPeak = 255;
  localparam logic [1:0] BlockIngress = 2'd0;
  localparam logic [1:0] BlockEgress = 2'd1;

  // clocks, the receive clock 200 ppm fast
  logic clk_core;
  logic clk_rx;
  logic clk_tx;

  initial begin
    clk_core = 1'b0;
    forever #(CorePeriod / 2.0) clk_core = ~clk_core;
  end

  initial begin
    clk_tx = 1'b0;
    forever #(LinePeriod / 2.0) clk_tx = ~clk_tx;
  end

  initial begin
    clk_rx = 1'b0;
    #0.913;
    forever #(LinePeriod * (1.0 - 200e-6) / 2.0) clk_rx = ~clk_rx;
  end

  // resets through the synchronizers of the top level
  logic rst_core_pin_n;
  logic rst_rx_pin_n;
  logic rst_core_n;
  logic rst_rx_n;
  logic rst_tx_n;

  hg_reset_sync u_core_reset (
      .clk_i (clk_core),
      .rst_ni(rst_core_pin_n),
      .rst_no(rst_core_n)
  );

  hg_reset_sync u_rx_reset (
      .clk_i (clk_rx),
      .rst_ni(rst_rx_pin_n),
      .rst_no(rst_rx_n)
  );

  hg_reset_sync u_tx_reset (
      .clk_i (clk_tx),
      .rst_ni(rst_core_pin_n),
      .rst_no(rst_tx_n)
  );

  // one receiver, its drops fed to every port of the counters
  logic [63:0] rxd;
  logic [ 7:0] rxc;
  logic        rx_valid;
  hg_rx_word_t rx_word;
  logic        rx_active;
  logic        rx_dropped;
  hg_count_t   rx_count_gray;
  logic [63:0] txd;
  logic [ 7:0] txc;
  logic        tx_ready;
  logic        tx_active;
  logic        tx_late;
  logic        tx_sent;
  logic        tx_underrun;
  logic        tx_sync_late;

  hg_mac u_mac (
      .clk_core_i     (clk_core),
      .rst_core_ni    (rst_core_n),
      .clk_rx_i       (clk_rx),
      .rst_rx_ni      (rst_rx_n),
      .clk_tx_i       (clk_tx),
      .rst_tx_ni      (rst_tx_n),
      .xgmii_rxd_i    (rxd),
      .xgmii_rxc_i    (rxc),
      .xgmii_txd_o    (txd),
      .xgmii_txc_o    (txc),
      .tx_count_i     ('0),
      .rx_count_gray_o(rx_count_gray),
      .core_ready_i   (1'b0),
      .rx_valid_o     (rx_valid),
      .rx_ready_i     (1'b1),
      .rx_word_o      (rx_word),
      .rx_active_o    (rx_active),
      .tx_valid_i     (1'b0),
      .tx_ready_o     (tx_ready),
      .tx_word_i      ('0),
      .tx_active_o    (tx_active),
      .rx_dropped_o   (rx_dropped),
      .tx_late_o      (tx_late),
      .tx_sent_o      (tx_sent),
      .tx_underrun_o  (tx_underrun),
      .tx_sync_late_o (tx_sync_late)
  );

  logic                                sweep_done;
  logic                                in_event_ready;
  logic                                stream_event_ready;
  logic         [    HG_PORTS-1:0]     eg_event_ready;
  logic         [HG_MAC_PORTS-1:0]     dispatch_event_ready;
  logic         [    HG_PORTS-1:0]     discard_valid;
  hg_len_t      [    HG_PORTS-1:0]     discard_frames;
  logic                                select_valid;
  logic         [             1:0]     select_block;
  logic         [            11:0]     select_row;
  logic                                busy;
  logic         [            63:0]     frames;
  logic         [            63:0]     bytes;
  logic         [            63:0]     drops;
  hg_ns_t       [    HG_PORTS-1:0]     arrival;

  hg_counters #(
      .STREAMS(STREAMS)
  ) dut (
      .clk_i                 (clk_core),
      .rst_ni                (rst_core_n),
      .sweep_done_o          (sweep_done),
      .in_event_valid_i      (1'b0),
      .in_event_ready_o      (in_event_ready),
      .in_event_i            ('0),
      .stream_event_valid_i  (1'b0),
      .stream_event_ready_o  (stream_event_ready),
      .stream_event_i        ('0),
      .eg_event_valid_i      ('0),
      .eg_event_ready_o      (eg_event_ready),
      .eg_event_i            ('0),
      .dispatch_event_valid_i('0),
      .dispatch_event_ready_o(dispatch_event_ready),
      .dispatch_event_i      ('0),
      .mac_rx_dropped_i      ({HG_MAC_PORTS{rx_dropped}}),
      .queue_discard_valid_i (discard_valid),
      .queue_discard_frames_i(discard_frames),
      .select_valid_i        (select_valid),
      .select_block_i        (select_block),
      .select_row_i          (select_row),
      .busy_o                (busy),
      .frames_o              (frames),
      .bytes_o               (bytes),
      .drops_o               (drops),
      .arrival_o             (arrival)
  );

  // drops seen by the counters and the largest count held
  int unsigned dropped_count;
  int unsigned pending_peak;

  always @(posedge clk_core) begin
    if (rst_core_n && rx_dropped) dropped_count++;
    if (32'(dut.rx_pending_q[0]) > pending_peak) pending_peak = 32'(dut.rx_pending_q[0]);
  end

  // A start with a bad SFD and a terminate in the next word, so a drop every
  // two receive words, the fastest the receiver can drop.
  logic streaming;

  always @(negedge clk_rx) begin
    if (streaming && !(rxc[0] && rxd[7:0] == 8'hFB)) begin
      rxd <= 64'hD4555555_555555FB;
      rxc <= 8'h01;
    end else begin
      rxd <= {{7{8'h07}}, 8'hFD};
      rxc <= 8'hFF;
    end
  end

  int unsigned passed;
  int unsigned failed;

  task automatic check(string name, logic [63:0] seen, logic [63:0] expected);
    if (seen == expected) begin
      passed++;
      $display("PASS %s: %0d", name, seen);
    end else begin
      failed++;
      $display("FAIL %s: %0d, expected %0d", name, seen, expected);
    end
  endtask

  task automatic read_row(logic [1:0] block, int row, output logic [63:0] value);
    @(negedge clk_core);
    select_valid = 1'b1;
    select_block = block;
    select_row   = 12'(row);
    @(negedge clk_core);
    select_valid = 1'b0;
    while (busy) @(negedge clk_core);
    value = frames;
  endtask

  initial begin
    int unsigned seed;
    logic [63:0] value;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    passed         = 0;
    failed         = 0;
    dropped_count  = 0;
    pending_peak   = 0;
    streaming      = 1'b0;
    select_valid   = 1'b0;
    select_block   = '0;
    select_row     = '0;
    discard_valid  = '0;
    discard_frames = '0;
    rxd            = {8{8'h07}};
    rxc            = '1;
    rst_core_pin_n = 1'b0;
    rst_rx_pin_n   = 1'b0;
    repeat (4) @(posedge clk_rx);
    rst_rx_pin_n = 1'b1;
    repeat (8) @(posedge clk_rx);

    // drops through the whole initialization
    streaming = 1'b1;
    repeat (20) @(posedge clk_rx);
    rst_core_pin_n = 1'b1;
    wait (sweep_done);
    repeat (200) @(posedge clk_core);
    streaming = 1'b0;
    repeat (100) @(posedge clk_rx);
    $display("%0d drops, largest count held %0d", dropped_count, pending_peak);
    if (pending_peak <= PendingPeak) begin
      failed++;
      $display("FAIL pending_peak: %0d, expected above %0d", pending_peak, PendingPeak);
    end
    for (int port = 0; port < HG_MAC_PORTS; port++) begin
      read_row(BlockIngress, 16 * port + int'(HG_IN_RX_DROPPED), value);
      check($sformatf("rx_dropped port %0d", port), value, 64'(dropped_count));
    end

    // the largest discard of every port in one cycle
    @(negedge clk_core);
    discard_valid  = '1;
    discard_frames = {HG_PORTS{hg_len_t'(HG_CELLS)}};
    @(negedge clk_core);
    discard_valid = '0;
    repeat (40) @(posedge clk_core);
    for (int port = 0; port < HG_PORTS; port++) begin
      read_row(BlockEgress, 16 * port + int'(HG_EG_QUEUE_DISCARD), value);
      check($sformatf("queue_discard port %0d", port), value, 64'(HG_CELLS));
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "counters unit test failed");
    $finish;
  end

endmodule
