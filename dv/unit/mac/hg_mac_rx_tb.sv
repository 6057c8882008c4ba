`timescale 1ns / 1ps

module hg_mac_rx_tb;
  import hg_pkg::*;
  import hg_ingress_pkg::*;

  localparam logic [8:0] LANE_IDLE = {1'b1, 8'h07};
  localparam logic [8:0] LANE_START = {1'b1, 8'hFB};
  localparam logic [8:0] LANE_TERMINATE = {1'b1, 8'hFD};

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // receiver
  logic [63:0] rxd;
  logic [ 7:0] rxc;
  hg_count_t   count;
  logic        word_valid;
  hg_rx_word_t word;
  logic        dropped;

  hg_mac_rx dut_rx (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .xgmii_rxd_i  (rxd),
      .xgmii_rxc_i  (rxc),
      .count_i      (count),
      .fifo_active_i(1'b1),
      .core_ready_i (1'b1),
      .word_valid_o (word_valid),
      .word_ready_i (1'b1),
      .word_o       (word),
      .dropped_o    (dropped)
  );

  // ingress input, fed from a queue of the receiver's words
  logic                                        in_valid;
  logic                                        in_ready;
  hg_rx_word_t                                 in_word;
  logic                                        finish;
  hg_ingress_info_t                            finish_info;
  logic                                        input_start;
  logic                                        input_extend;
  logic                     [            11:0] word_index;
  hg_len_t                                     length_next;
  logic                                        input_open;
  logic                                        push;
  hg_ingress_beat_t                            push_beat;
  logic                                        request;
  hg_ingress_request_t                         request_data;

  hg_ingress_input #(
      .IS_HOST(1'b0)
  ) dut_input (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .init_done_i      (1'b1),
      .obs_valid_i      (1'b1),
      .default_vid_i    ('0),
      .in_valid_i       (in_valid),
      .in_ready_o       (in_ready),
      .in_word_i        (in_word),
      .in_active_i      (1'b1),
      .staging_room_i   (1'b1),
      .request_room_i   (1'b1),
      .frame_room_i     (1'b1),
      .sync_slots_full_i(1'b0),
      .start_o          (input_start),
      .extend_o         (input_extend),
      .word_index_o     (word_index),
      .length_next_o    (length_next),
      .open_o           (input_open),
      .push_o           (push),
      .push_beat_o      (push_beat),
      .finish_o         (finish),
      .finish_info_o    (finish_info),
      .request_o        (request),
      .request_data_o   (request_data)
  );

  // expected frames
  typedef struct {
    int            lane;
    int            received;
    logic [8:0]    ending;
    byte unsigned  data[$];
    hg_rx_status_e status;
  } frame_t;

  frame_t       sent[$];
  frame_t       at_input[$];
  logic   [8:0] lanes[$];
  longint       lanes_appended;
  hg_rx_word_t  words[$];
  byte unsigned collected[$];
  bit           collecting;
  int unsigned  passed;
  int unsigned  failed;
  int unsigned  errors;
  int unsigned  group_errors;

  function automatic logic [31:0] crc32(const ref byte unsigned data[$], input int size);
    logic [31:0] crc = '1;
    for (int i = 0; i < size; i++) begin
      crc ^= 32'(data[i]);
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
      end
    end
    return ~crc;
  endfunction

  function automatic void push_lane(logic [8:0] lane);
    lanes.push_back(lane);
    lanes_appended++;
  endfunction

  // A terminated frame of 64 bytes or more carries a good FCS in its last four
  // bytes. Every frame ends where it was cut, whatever the bytes before.
  function automatic void send(int lane, int received, logic [8:0] ending);
    frame_t      frame;
    byte unsigned on_wire[$];
    logic [31:0] fcs;
    int          stored;

    for (int i = 0; i < received; i++) on_wire.push_back(8'($urandom));
    if (ending == LANE_TERMINATE && received >= 64) begin
      fcs = crc32(on_wire, received - 4);
      for (int i = 0; i < 4; i++) on_wire[received-4+i] = fcs[8*i+:8];
    end
    stored = received > 4 ? received - 4 : 0;

    frame.lane     = lane;
    frame.received = received;
    frame.ending   = ending;
    for (int i = 0; i < stored; i++) frame.data.push_back(on_wire[i]);
    if (ending != LANE_TERMINATE) frame.status = HG_RX_CODE;
    else if (stored < HG_MIN_FRAME - HG_FCS_BYTES) frame.status = HG_RX_RUNT;
    else frame.status = HG_RX_OK;
    sent.push_back(frame);
    at_input.push_back(frame);

    while (lanes_appended % 8 != lane) push_lane(LANE_IDLE);
    push_lane(LANE_START);
    for (int i = 0; i < 6; i++) push_lane({1'b0, 8'h55});
    push_lane({1'b0, 8'hD5});
    foreach (on_wire[i]) push_lane({1'b0, on_wire[i]});
    push_lane(ending);
    for (int i = 0; i < 12; i++) push_lane(LANE_IDLE);

    // the lanes run out only at a word boundary, so the next start keeps its lane
    while (lanes_appended % 8 != 0) push_lane(LANE_IDLE);
  endfunction

  // xgmii lanes, idle when none are queued
  always @(negedge clk) begin
    for (int lane = 0; lane < 8; lane++) begin
      logic [8:0] next;
      next           = lanes.size() > 0 ? lanes.pop_front() : LANE_IDLE;
      rxc[lane]      = next[8];
      rxd[8*lane+:8] = next[7:0];
    end
    count = count + 1'b1;
  end

  // ingress input handshake, set up after the falling edge and taken at the rising one
  bit took;

  always @(negedge clk) begin
    if (took) void'(words.pop_front());
    in_valid = words.size() > 0;
    in_word  = in_valid ? words[0] : '0;
    #2;
    took = in_valid && in_ready;
  end

  function automatic void fail(string message);
    errors++;
    if (errors - group_errors <= 20) $display("[%0t] %s", $time, message);
  endfunction

  // receiver words against the frames sent
  always @(negedge clk) begin
    #2;
    if (rst_n && dropped) begin
      fail($sformatf("receiver dropped a frame, next expected %0d bytes on lane %0d",
                     sent.size() > 0 ? sent[0].received : -1, sent.size() > 0 ? sent[0].lane : -1));
    end
    if (rst_n && word_valid) begin
      words.push_back(word);
      if (word.sof) begin
        if (collecting) fail("start word inside a frame");
        collected.delete();
        collecting = 1'b1;
      end
      if (!collecting) begin
        fail("word outside a frame");
      end else if (!word.eof) begin
        for (int i = 0; i < 8; i++) collected.push_back(word.data[8*i+:8]);
      end else begin
        frame_t expected;
        collecting = 1'b0;
        if (!word.empty) begin
          for (int i = 0; i <= int'(word.last_bytes); i++) collected.push_back(word.data[8*i+:8]);
        end
        if (sent.size() == 0) begin
          fail("frame that was not sent");
        end else begin
          expected = sent.pop_front();
          if (word.status != expected.status || word.empty != (expected.data.size() == 0)
              || collected.size() != expected.data.size() || collected != expected.data) begin
            fail($sformatf(
                 "lane %0d, %0d bytes, end %h: status %s empty %0b and %0d bytes, expected %s and %0d",
                 expected.lane, expected.received, expected.ending[7:0], word.status.name(),
                 word.empty, collected.size(), expected.status.name(), expected.data.size()));
          end
        end
      end
    end
  end

  // lengths and status handed on by the ingress input
  always @(negedge clk) begin
    #2;
    if (rst_n && finish) begin
      if (at_input.size() == 0) begin
        fail("ingress input finished a frame that was not sent");
      end else begin
        frame_t expected;
        expected = at_input.pop_front();
        if (finish_info.status != expected.status
            || int'(finish_info.length) != expected.data.size()) begin
          fail($sformatf("lane %0d, %0d bytes, end %h: input status %s length %0d, expected %s and %0d",
                         expected.lane, expected.received, expected.ending[7:0],
                         finish_info.status.name(), finish_info.length, expected.status.name(),
                         expected.data.size()));
        end
      end
    end
  end

  task automatic drain();
    int cycles = 0;
    while ((lanes.size() > 0 || sent.size() > 0 || at_input.size() > 0) && cycles < 100_000) begin
      @(posedge clk);
      cycles++;
    end
    repeat (8) @(posedge clk);
  endtask

  task automatic check(string name, int lane, logic [8:0] ending, int first, int last);
    group_errors = errors;
    for (int received = first; received <= last; received++) send(lane, received, ending);
    drain();
    if (sent.size() != 0 || at_input.size() != 0) begin
      fail($sformatf("%0d frames never left the receiver, %0d never left the input", sent.size(),
                     at_input.size()));
    end
    sent.delete();
    at_input.delete();
    collecting = 1'b0;
    if (errors == group_errors) begin
      passed++;
      $display("PASS %s: lane %0d, %0d to %0d bytes after the SFD", name, lane, first, last);
    end else begin
      failed++;
      $display("FAIL %s: lane %0d, %0d errors", name, lane, errors - group_errors);
    end
  endtask

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    passed         = 0;
    failed         = 0;
    errors         = 0;
    collecting     = 1'b0;
    took           = 1'b0;
    lanes_appended = 0;
    count          = '0;
    rxd            = {8{8'h07}};
    rxc            = '1;
    in_valid       = 1'b0;
    in_word        = '0;
    rst_n          = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    // frames of up to four bytes after the SFD hold only FCS bytes
    for (int lane = 0; lane <= 4; lane += 4) begin
      check("cut_by_idle", lane, LANE_IDLE, 0, 20);
      check("cut_by_start", lane, LANE_START, 0, 20);
      check("terminated_short", lane, LANE_TERMINATE, 0, 20);
      check("cut_by_idle_long", lane, LANE_IDLE, 56, 80);
      check("cut_by_start_long", lane, LANE_START, 56, 80);
      check("terminated", lane, LANE_TERMINATE, 60, 80);
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "mac unit test failed");
    $finish;
  end

endmodule
