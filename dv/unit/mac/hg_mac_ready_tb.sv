`timescale 1ns / 1ps

module hg_mac_ready_tb;
  import hg_pkg::*;

  localparam realtime CorePeriod = 1.739;
  localparam realtime LinePeriod = 6.4;
  localparam int unsigned FrameBytes = 64;
  localparam int Trials = 400;
  localparam int EdgeMax = 12;

  typedef enum int {
    LOST,
    DROPPED,
    HANDLED,
    SEEN_TWICE
  } outcome_e;

  // clocks, the receive clock up to 200 ppm off
  logic    clk_core;
  logic    clk_rx;
  logic    clk_tx;
  realtime rx_period;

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
    rx_period = LinePeriod;
    #0.913;
    forever #(rx_period / 2.0) clk_rx = ~clk_rx;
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

  // core ready, set at a core edge as the initialization flag is
  logic ready_request;
  logic ready_q;

  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= ready_request;
    end
  end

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

  hg_mac dut (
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
      .core_ready_i   (ready_q),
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

  // receive edges and the core edge that sets ready
  int      rx_edges;
  realtime rx_edge_time[int];
  realtime ready_time;

  always @(posedge clk_rx) begin
    rx_edges++;
    rx_edge_time[rx_edges] = $realtime;
  end

  always @(posedge ready_q) ready_time = $realtime;

  // xgmii lanes, idle when none are queued, sampled at the next rising edge
  logic [8:0] lanes[$];
  int         start_edge;

  always @(negedge clk_rx) begin
    for (int lane = 0; lane < 8; lane++) begin
      logic [8:0] next;
      next = lanes.size() > 0 ? lanes.pop_front() : {1'b1, 8'h07};
      if (next == {1'b1, 8'hFB}) start_edge = rx_edges + 1;
      rxc[lane]      = next[8];
      rxd[8*lane+:8] = next[7:0];
    end
  end

  function automatic void send(int lane);
    for (int i = 0; i < lane; i++) lanes.push_back({1'b1, 8'h07});
    lanes.push_back({1'b1, 8'hFB});
    for (int i = 0; i < 6; i++) lanes.push_back({1'b0, 8'h55});
    lanes.push_back({1'b0, 8'hD5});
    for (int i = 0; i < FrameBytes; i++) lanes.push_back({1'b0, 8'($urandom)});
    lanes.push_back({1'b1, 8'hFD});
    while (lanes.size() % 8 != 0) lanes.push_back({1'b1, 8'h07});
  endfunction

  // what became of the frame, seen on the core side
  int dropped_count;
  int started_count;

  always @(posedge clk_core) begin
    if (rst_core_n && rx_dropped) dropped_count++;
    if (rst_core_n && rx_valid && rx_word.sof) started_count++;
  end

  // receive edges after a time, up to and including the start edge
  function automatic int edges_after(realtime reference);
    int last_before = start_edge;
    while (last_before > 0 && rx_edge_time[last_before] > reference) last_before--;
    return start_edge - last_before;
  endfunction

  int unsigned passed;
  int unsigned failed;
  int          tally[string];

  task automatic settle(int cycles);
    lanes.delete();
    repeat (cycles) @(posedge clk_rx);
    dropped_count = 0;
    started_count = 0;
  endtask

  function automatic outcome_e outcome();
    if (dropped_count == 0 && started_count == 0) return LOST;
    if (dropped_count == 1 && started_count == 0) return DROPPED;
    if (dropped_count == 0 && started_count == 1) return HANDLED;
    return SEEN_TWICE;
  endfunction

  function automatic void record(string group, int lane, int edge_number, outcome_e seen,
                                 outcome_e expected, ref int errors);
    string key = $sformatf("%s lane %0d edge %2d %s", group, lane, edge_number, seen.name());
    tally[key] = tally.exists(key) ? tally[key] + 1 : 1;
    if (seen != expected) begin
      errors++;
      if (errors <= 20) begin
        $display("[%0t] %s: lane %0d start sampled at edge %0d was %s, expected %s", $time, group,
                 lane, edge_number, seen.name(), expected.name());
      end
    end
  endfunction

  function automatic void report(string group, int errors, int trials);
    foreach (tally[key]) begin
      if (key.substr(0, group.len() - 1) == group) $display("  %s: %0d", key, tally[key]);
    end
    if (errors == 0) begin
      passed++;
      $display("PASS %s: %0d frames", group, trials);
    end else begin
      failed++;
      $display("FAIL %s: %0d of %0d frames", group, errors, trials);
    end
  endfunction

  function automatic void pick_period();
    case ($urandom_range(2))
      0: rx_period = LinePeriod * (1.0 - 200e-6);
      1: rx_period = LinePeriod;
      default: rx_period = LinePeriod * (1.0 + 200e-6);
    endcase
  endfunction

  // The ready flag rises at a random core edge around the start of a frame.
  // Edge 1 is the first receive edge after that core edge. In a zero-delay
  // simulation a lane-0 start is taken from edge 2 on and a lane-4 start from
  // edge 1 on, and every earlier one is counted as dropped.
  task automatic check_ready();
    int errors = 0;
    for (int trial = 0; trial < Trials; trial++) begin
      int       lane = trial % 2 == 0 ? 0 : 4;
      int       edge_number;
      outcome_e expected;
      pick_period();
      ready_request = 1'b0;
      settle(12);
      fork
        begin
          #($urandom_range(38_000) * 1ps);
          ready_request = 1'b1;
        end
        begin
          repeat (3) @(posedge clk_rx);
          send(lane);
        end
      join
      repeat (40) @(posedge clk_rx);
      edge_number = edges_after(ready_time);
      if (lane == 0) expected = edge_number >= 2 ? HANDLED : DROPPED;
      else expected = edge_number >= 1 ? HANDLED : DROPPED;
      record("core_ready", lane, edge_number, outcome(), expected, errors);
    end
    report("core_ready", errors, Trials);
  endtask

  // A receive reset of one to eight cycles, released after a rising edge.
  // Edge 1 is the first receive edge at which the reset input is high.
  task automatic check_rx_reset();
    int errors = 0;
    ready_request = 1'b1;
    for (int trial = 0; trial < Trials; trial++) begin
      int       lane = trial % 2 == 0 ? 0 : 4;
      int       offset = $urandom_range(EdgeMax);
      int       edge_number;
      realtime  release_time;
      outcome_e expected;
      pick_period();
      settle(12);
      @(negedge clk_rx);
      rst_rx_pin_n = 1'b0;
      repeat ($urandom_range(8, 1)) @(negedge clk_rx);
      rst_rx_pin_n = 1'b1;
      release_time = $realtime;
      if (offset > 0) repeat (offset) @(posedge clk_rx);
      send(lane);
      repeat (40) @(posedge clk_rx);
      edge_number = edges_after(release_time);
      if (edge_number <= 2) expected = LOST;
      else if (lane == 0) expected = edge_number >= 7 ? HANDLED : DROPPED;
      else expected = edge_number >= 6 ? HANDLED : DROPPED;
      record("rx_reset", lane, edge_number, outcome(), expected, errors);
    end
    report("rx_reset", errors, Trials);
  endtask

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    passed         = 0;
    failed         = 0;
    rx_edges       = 0;
    start_edge     = 0;
    ready_time     = 0.0;
    ready_request  = 1'b0;
    rxd            = {8{8'h07}};
    rxc            = '1;
    rst_core_pin_n = 1'b0;
    rst_rx_pin_n   = 1'b0;
    repeat (4) @(posedge clk_rx);
    rst_core_pin_n = 1'b1;
    rst_rx_pin_n   = 1'b1;
    repeat (40) @(posedge clk_rx);

    check_ready();
    check_rx_reset();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "mac ready unit test failed");
    $finish;
  end

endmodule
