virtual hg_xgmii_if rx_vif[8];
virtual hg_xgmii_if tx_vif[8];
virtual hg_axil_if axil_vif;
virtual hg_axis_if host_in_vif;
virtual hg_axis_if host_out_vif;
virtual hg_tb_ctrl_if ctrl_vif;

// the sync counters that a test with synchronization enabled can predict, in the order of
// the drop reasons, SYNC_CLOSES to SYNC_STEPS and SYNC_MASTER_ACCEPTED of every master
virtual class hg_sync_prediction;
  pure virtual task expected_counts(output bit [31:0] counts[$]);
endclass

// targets of the testbench backdoor, the counter blocks numbered as in CNT_SELECT
typedef enum int {
  LoadIngress    = 0,
  LoadEgress     = 1,
  LoadStream     = 2,
  LoadContinuous = 3
} hg_load_e;

class hg_api;
  hg_axil_bfm bus;
  hg_model    model;

  hg_sync_prediction sync_prediction;

  function new(hg_axil_bfm bfm, hg_model reference);
    bus   = bfm;
    model = reference;
  endfunction

  task wait_ready();
    bit [31:0] value;
    bus.timeout_cycles = 40000;
    bus.read(RegStatus, value);
    bus.timeout_cycles = 20000;
    if (!value[0]) tb_error($sformatf("STATUS 0x%08x without READY", value));
  endtask

  task table_command(hg_tbl_op_e op, int bank, output int code, output int stream);
    bit [31:0] status;
    int unsigned polls = 0;
    bus.write(RegTblCommand, 32'(op) | 32'(bank << 8));
    do begin
      bus.read(RegTblStatus, status);
      polls++;
    end while (status[0] && polls < 10000);
    if (status[0]) tb_error($sformatf("table command %s still busy", op.name()));
    code   = int'(status[6:4]);
    stream = int'(status[27:16]);
  endtask

  task write_key_args(bit [47:0] mac, bit [11:0] vid);
    bus.write(RegTblMacLo, mac[31:0]);
    bus.write(RegTblMacHi, {16'h0000, mac[47:32]});
    bus.write(RegTblVid, {20'h0, vid});
  endtask

  task insert_key(bit [47:0] mac, bit [11:0] vid, int stream, output int code);
    int result;
    write_key_args(mac, vid);
    bus.write(RegTblStream, 32'(stream));
    table_command(TblInsert, 0, code, result);
    if (code == TblOk) model.keys[hg_model::make_key(mac, vid)] = stream;
  endtask

  task delete_key(bit [47:0] mac, bit [11:0] vid, output int code);
    int result;
    write_key_args(mac, vid);
    table_command(TblDelete, 0, code, result);
    if (code == TblOk) model.keys.delete(hg_model::make_key(mac, vid));
  endtask

  task lookup_key(bit [47:0] mac, bit [11:0] vid, output int code, output int stream);
    write_key_args(mac, vid);
    table_command(TblLookup, 0, code, stream);
  endtask

  task write_stream(int bank, int stream, hg_stream_rec_t record, output int code);
    int result;
    bus.write(RegTblStream, 32'(stream));
    bus.write(RegTblRecCtrl, {
              7'h0,
              record.port_mask,
              4'h0,
              record.pcp_rewrite,
              record.pcp,
              record.class_code[3:0],
              3'h0,
              record.valid
              });
    bus.write(RegTblRecMaxLen, record.max_len);
    bus.write(RegTblRecWindowOpen, record.window_open);
    bus.write(RegTblRecWindowClose, record.window_close);
    bus.write(RegTblRecRcInterval, record.rc_interval);
    bus.write(RegTblRecRcJitter, record.rc_jitter);
    table_command(TblStreamWrite, bank, code, result);
    if (code == TblOk) model.streams[bank][stream] = record;
  endtask

  task read_stream(int bank, int stream, output hg_stream_rec_t record, output int code);
    int result;
    bit [31:0] value;
    bus.write(RegTblStream, 32'(stream));
    table_command(TblStreamRead, bank, code, result);
    bus.read(RegTblResCtrl, value);
    record.valid = value[0];
    record.class_code = value[7:4];
    record.pcp = value[10:8];
    record.pcp_rewrite = value[11];
    record.port_mask = value[24:16];
    bus.read(RegTblResCtrl + 4, value);
    record.max_len = value;
    bus.read(RegTblResCtrl + 8, value);
    record.window_open = value;
    bus.read(RegTblResCtrl + 12, value);
    record.window_close = value;
    bus.read(RegTblResCtrl + 16, value);
    record.rc_interval = value;
    bus.read(RegTblResCtrl + 20, value);
    record.rc_jitter = value;
  endtask

  // one key and one stream record in the active bank
  task add_stream(bit [47:0] mac, bit [11:0] vid, int stream, int class_code, bit [8:0] mask,
                  bit pcp_rewrite = 1'b0, bit [2:0] pcp = 3'd0, int unsigned rc_interval = 0,
                  int unsigned rc_jitter = 0);
    hg_stream_rec_t record = '{default: 0};
    int code;
    record.valid = 1'b1;
    record.class_code = class_code;
    record.port_mask = mask;
    record.pcp_rewrite = pcp_rewrite;
    record.pcp = pcp;
    record.max_len = 9216;
    record.rc_interval = rc_interval;
    record.rc_jitter = rc_jitter;
    write_stream(model.active_bank, stream, record, code);
    if (code != TblOk) tb_error($sformatf("STREAM_WRITE %0d: status %0d", stream, code));
    if (!model.keys.exists(hg_model::make_key(mac, vid))) begin
      insert_key(mac, vid, stream, code);
      if (code != TblOk) tb_error($sformatf("INSERT %012x/%0d: status %0d", mac, vid, code));
    end
  endtask

  task set_default_vid(int port, int vid);
    bus.write(reg_default_vid(port), 32'(vid));
    model.default_vid[port] = vid;
  endtask

  task set_be_rate(int bank, int port, bit enable, int unsigned rate, int unsigned burst);
    set_be_burst(bank, port, burst);
    set_be_refill(bank, port, enable, rate);
  endtask

  task set_be_burst(int bank, int port, int unsigned burst);
    bus.write(reg_be_burst(bank, port), burst);
    model.write_be_burst(bank, port, burst, model.ns_at($realtime));
  endtask

  task set_be_refill(int bank, int port, bit enable, int unsigned rate);
    bus.write(reg_be_rate(bank, port), {enable, 7'h0, rate[23:0]});
    model.write_be_rate(bank, port, enable, rate, model.ns_at($realtime));
  endtask

  task set_share(int port, int class_code, int unsigned reserved, int unsigned threshold);
    bus.write(reg_share(port, class_code), {2'b00, threshold[13:0], 2'b00, reserved[13:0]});
    model.share_reserved[port][class_code]  = reserved[13:0];
    model.share_threshold[port][class_code] = threshold[13:0];
  endtask

  task read_counter(int block, int row, output hg_counter_t counter);
    bit [31:0] low;
    bit [31:0] high;
    bus.write(RegCntSelect, 32'(row) | 32'(block << 16));
    bus.read(RegCntFramesLo, low);
    bus.read(RegCntFramesHi, high);
    counter.frames = {high, low};
    bus.read(RegCntBytesLo, low);
    bus.read(RegCntBytesHi, high);
    counter.bytes = {high, low};
    bus.read(RegCntDropsLo, low);
    bus.read(RegCntDropsHi, high);
    counter.drops = {high, low};
  endtask

  // the read is performed in the cycle after its address handshake
  task read_time(output longint unsigned ns, output realtime sampled);
    bit [31:0] low;
    bit [31:0] high;
    bus.read(RegTimeNsLo, low);
    sampled = bus.last_address_time + model.core_period;
    bus.read(RegTimeNsHi, high);
    ns = {high, low};
  endtask

  task calibrate_time();
    longint unsigned ns;
    realtime sampled;
    read_time(ns, sampled);
    model.time_origin = sampled;
    // read as signed, so that a time just below 2^64 follows on from below 0
    model.ns_origin   = real'(longint'(ns));
    model.core_period = ctrl_vif.core_period;
  endtask

  task read_arrival(int port, output longint unsigned ns);
    bit [31:0] low;
    bit [31:0] high;
    bus.read(reg_arrival_lo(port), low);
    bus.read(reg_arrival_lo(port) + 4, high);
    ns = {high, low};
  endtask

  // backdoor loads, each mirrored in the model
  task load_counter(hg_load_e block, int row, hg_counter_t value);
    @(negedge ctrl_vif.clk_core);
    ctrl_vif.load_target = block;
    ctrl_vif.load_row = row;
    ctrl_vif.load_value = {value.drops, value.bytes, value.frames};
    ctrl_vif.load_count = ctrl_vif.load_count + 1;
    case (block)
      LoadIngress: model.ingress_preset[row/16][row%16] = value;
      LoadEgress:  model.egress_preset[row/EgressKinds][row%EgressKinds] = value;
      default: model.stream_preset[row] = value;
    endcase
  endtask

  // The accumulator is three register stages ahead of the time bus, so the
  // loaded value is the time of the third cycle after the load.
  task load_continuous(longint unsigned ns);
    @(negedge ctrl_vif.clk_core);
    ctrl_vif.load_target = LoadContinuous;
    ctrl_vif.load_value = 192'(ns);
    ctrl_vif.load_count = ctrl_vif.load_count + 1;
    model.continuous_time_origin = $realtime + 2.5 * model.core_period;
    model.continuous_origin_ns = real'(ns);
  endtask

  task read_continuous(output longint unsigned ns, output realtime sampled);
    bit [31:0] low;
    bit [31:0] high;
    bus.read(RegTimeNsLo, low);
    sampled = bus.last_address_time + model.core_period;
    bus.read(RegTimeContLo, low);
    bus.read(RegTimeContHi, high);
    ns = {high, low};
  endtask

  // compare every ingress and egress row and the given stream rows with the model
  task check_counters(int streams[$], output int mismatches);
    hg_counter_t counter;
    mismatches = 0;
    model.finish();
    for (int port = 0; port < AllPorts; port++) begin
      for (int reason = 0; reason < 16; reason++) begin
        read_counter(0, 16 * port + reason, counter);
        if (counter.frames != model.ingress_count[port][reason].frames
            || (!model.ingress_bytes_unknown[port][reason] && counter.bytes != model.ingress_count[port][reason].bytes)
            || counter.bytes > model.ingress_count[port][reason].bytes) begin
          mismatches++;
          tb_error($sformatf(
                   "ingress counter port %0d %s: %0d frames %0d bytes, expected %0d frames %0d bytes",
                   port,
                   hg_reason_e'(reason),
                   counter.frames,
                   counter.bytes,
                   model.ingress_count[port][reason].frames,
                   model.ingress_count[port][reason].bytes
                   ));
        end
        if (counter.drops != 0) begin
          mismatches++;
          tb_error($sformatf("ingress counter port %0d %s: %0d drops", port, hg_reason_e'(reason),
                             counter.drops));
        end
      end
      for (int kind = 0; kind < EgressKinds; kind++) begin
        read_counter(1, EgressKinds * port + kind, counter);
        if (counter.frames != model.egress_count[port][kind].frames
            || counter.bytes != model.egress_count[port][kind].bytes) begin
          mismatches++;
          tb_error($sformatf(
                   "egress counter port %0d %s: %0d frames %0d bytes, expected %0d frames %0d bytes",
                   port,
                   hg_egress_kind_e'(kind),
                   counter.frames,
                   counter.bytes,
                   model.egress_count[port][kind].frames,
                   model.egress_count[port][kind].bytes
                   ));
        end
        if (counter.drops != 0) begin
          mismatches++;
          tb_error($sformatf("egress counter port %0d %s: %0d drops", port,
                             hg_egress_kind_e'(kind), counter.drops));
        end
      end
    end

    // every stream that the model counted, and the listed ones that should read zero
    foreach (model.stream_count[stream]) begin
      bit listed = 1'b0;
      foreach (streams[i]) if (streams[i] == stream) listed = 1'b1;
      if (!listed) streams.push_back(stream);
    end
    foreach (streams[i]) begin
      hg_counter_t expected = '{default: 0};
      if (model.stream_count.exists(streams[i])) expected = model.stream_count[streams[i]];
      read_counter(2, streams[i], counter);
      if (counter.frames != expected.frames || counter.bytes != expected.bytes || counter.drops != expected.drops) begin
        mismatches++;
        tb_error($sformatf(
                 "stream counter %0d: %0d/%0d/%0d frames/bytes/drops, expected %0d/%0d/%0d",
                 streams[i],
                 counter.frames,
                 counter.bytes,
                 counter.drops,
                 expected.frames,
                 expected.bytes,
                 expected.drops
                 ));
      end
    end

    check_cells(mismatches);
    check_ecc_logs(mismatches);
    check_sync_counts(mismatches);
  endtask

  // every cell that is not lost comes back once the frames have left, but
  // sync masters may still be sending, so FREE_CELLS is polled for a while
  task check_cells(inout int mismatches);
    bit [31:0] lost;
    bit [31:0] free;
    int expected_lost = model.lost_cells();
    bus.read(RegLostCells, lost);
    if (lost != 32'(expected_lost)) begin
      mismatches++;
      tb_error($sformatf("LOST_CELLS %0d, expected %0d", lost, expected_lost));
    end
    for (int poll = 0; poll < 2000; poll++) begin
      bus.read(RegFreeCells, free);
      if (free == 32'(BufferCells - expected_lost)) return;
    end
    mismatches++;
    tb_error($sformatf("FREE_CELLS %0d, expected %0d with %0d lost", free,
                       BufferCells - expected_lost, expected_lost));
  endtask

  // a RAM without an injected error has an empty log
  task check_ecc_logs(inout int mismatches);
    bit [31:0] value;
    for (int ram = 0; ram < 4; ram++) begin
      if (bus.ecc_armed[ram]) continue;
      for (int word = 0; word < 4; word++) begin
        bus.read(reg_ecc(ram, word), value);
        if (value != 0) begin
          mismatches++;
          tb_error($sformatf("ECC log of RAM %0d word %0d reads 0x%08x without an injection", ram,
                             word, value));
        end
      end
    end
  endtask

  // the sync counters stay at zero while SYNC_ENABLE has never been set, and once it has
  // they are compared only when the test predicts them
  task check_sync_counts(inout int mismatches);
    bit [15:0] addresses[$];
    bit [31:0] expected [$];
    bit [31:0] value;
    if (bus.sync_enable_written && sync_prediction == null) return;
    for (int reason = 0; reason < 6; reason++) addresses.push_back(16'h0b40 + 16'(4 * reason));
    for (int counter = 0; counter < 4; counter++) addresses.push_back(16'h0b60 + 16'(4 * counter));
    for (int id = 0; id < 8; id++) addresses.push_back(16'h0b88 + 16'(16 * id));
    if (bus.sync_enable_written) sync_prediction.expected_counts(expected);
    else foreach (addresses[i]) expected.push_back(32'h0);
    if (expected.size() != addresses.size()) begin
      mismatches++;
      tb_error($sformatf("%0d sync counters predicted, %0d read", expected.size(), addresses.size()
               ));
      return;
    end
    foreach (addresses[i]) begin
      bus.read(addresses[i], value);
      if (value != expected[i]) begin
        mismatches++;
        tb_error($sformatf(
                 "sync counter 0x%04x reads %0d, expected %0d%s",
                 addresses[i],
                 value,
                 expected[i],
                 bus.sync_enable_written ? "" : " with synchronization never enabled"
                 ));
      end
    end
  endtask
endclass

class hg_env extends hg_frame_sink;
  hg_xgmii_driver  drivers      [8];
  hg_xgmii_monitor monitors     [8];
  hg_axil_bfm      bus;
  hg_axis_driver   host_driver;
  hg_axis_monitor  host_monitor;
  hg_model         model;
  hg_api           api;
  string           capture_dir       = "build/test/capture";
  string           test_name;
  int unsigned     next_id;
  bit              predicting        = 1'b1;
  realtime         last_egress;
  hg_frame         error_ended       [$];
  bit              keep_captures;
  hg_frame         captures          [$];

  function new(string name);
    super.new();
    test_name = name;
    void'($value$plusargs("CAPTURE=%s", capture_dir));
    model = new();
    bus = new(axil_vif);
    api = new(bus, model);
    host_driver = new(host_in_vif);
    host_driver.ctrl = ctrl_vif;
    host_monitor = new(host_out_vif);
    host_monitor.pcap = new($sformatf("%s/%s_port8.pcap", capture_dir, test_name));
    for (int port = 0; port < 8; port++) begin
      drivers[port] = new(port, rx_vif[port]);
      monitors[port] = new(port, tx_vif[port]);
      monitors[port].pcap = new($sformatf("%s/%s_port%0d.pcap", capture_dir, test_name, port));
    end
  endfunction

  task start();
    bus.reset_signals();
    host_driver.sink  = this;
    host_monitor.sink = this;
    fork
      host_driver.run();
      host_monitor.run();
    join_none
    for (int index = 0; index < 8; index++) begin
      automatic int port = index;
      drivers[port].sink  = this;
      monitors[port].sink = this;
      fork
        drivers[port].run();
        monitors[port].run();
      join_none
    end
  endtask

  // admission runs in end-of-frame order, so predict when the last byte is in
  virtual function void ingress_started(hg_frame frame, int port);
    realtime duration;
    if (!predicting || frame.unseen) return;
    if (port == HostPort && frame.host_keep.size() > 0)
      duration = real'(frame.host_keep.size()) * ctrl_vif.core_period;
    else if (port == HostPort) duration = real'((frame.data.size() + 7) / 8) * ctrl_vif.core_period;
    else duration = real'(frame.data.size() + 12) * 800.0;
    fork
      begin
        #(duration);
        void'(model.predict(frame, port));
      end
    join_none
  endfunction

  virtual function void egress_captured(hg_frame frame);
    last_egress = $realtime;
    if (frame.error_char) error_ended.push_back(frame);
    if (keep_captures) captures.push_back(frame);
    if (predicting) model.on_egress(frame);
  endfunction

  // Every lane of every port carries idle from the assertion of the transmit
  // reset to the word launched at the third rising edge after its release.
  // At power-up the check starts at the first sample, because a two-state
  // simulator may clear the pins only at the first edge.
  task check_tx_idle(bit from_assertion);
    int released = 0;
    bit high;
    if (from_assertion) begin
      #(1.0);
      check_tx_pins("at the assertion of the transmit reset");
    end
    while (released < 3) begin
      @(posedge ctrl_vif.clk_tx);
      high = ctrl_vif.rst_tx_n;
      @(negedge ctrl_vif.clk_tx);
      check_tx_pins(high ? $sformatf("%0d edges after the release of the transmit reset",
                                     released + 1) : "in transmit reset");
      if (high) released++;
    end
  endtask

  function void check_tx_pins(string when);
    foreach (tx_vif[port]) begin
      if (tx_vif[port].d != {8{8'h07}} || tx_vif[port].c != 8'hff)
        tb_error($sformatf("port %0d: XGMII transmit data 0x%016x control 0x%02x %s, expected idle",
                           port, tx_vif[port].d, tx_vif[port].c, when));
    end
  endfunction

  task reset_all();
    ctrl_vif.rst_core_n = 1'b0;
    ctrl_vif.rst_tx_n   = 1'b0;
    fork
      check_tx_idle(1'b0);
    join_none
    for (int port = 0; port < 8; port++) rx_vif[port].rst_n = 1'b0;
    repeat (20) @(posedge ctrl_vif.clk_core);
    for (int port = 0; port < 8; port++) rx_vif[port].rst_n = 1'b1;
    @(negedge ctrl_vif.clk_tx);
    ctrl_vif.rst_tx_n = 1'b1;
    @(negedge ctrl_vif.clk_core);
    ctrl_vif.rst_core_n = 1'b1;
    api.wait_ready();
    api.calibrate_time();
  endtask

  function void close_captures();
    host_monitor.pcap.close();
    $display("CAPTURE %s %0d", host_monitor.pcap.path, host_monitor.pcap.count);
    foreach (monitors[port]) begin
      monitors[port].pcap.close();
      $display("CAPTURE %s %0d", monitors[port].pcap.path, monitors[port].pcap.count);
    end
  endfunction

  // frame factory: unicast test frames carry their id, so every frame is unique
  function hg_frame make_frame(bit [47:0] destination, int source_port, int length, int vid = -1,
                               int inner_vid = -1, bit [15:0] outer_tpid = 16'h8100,
                               bit [2:0] pcp = 3'd0);
    hg_bytes_t bytes;
    hg_frame frame;
    int unsigned id = next_id++;
    for (int i = 0; i < 6; i++) bytes.push_back(destination[8*i+:8]);
    bytes.push_back(8'h02);
    bytes.push_back(8'h00);
    bytes.push_back(8'h00);
    bytes.push_back(8'h00);
    bytes.push_back(8'h10);
    bytes.push_back(8'(source_port));
    if (vid >= 0) begin
      bytes.push_back(outer_tpid[15:8]);
      bytes.push_back(outer_tpid[7:0]);
      bytes.push_back({pcp, 1'b0, 4'(vid >> 8)});
      bytes.push_back(8'(vid));
      if (inner_vid >= 0) begin
        bytes.push_back(8'h81);
        bytes.push_back(8'h00);
        bytes.push_back({4'h0, 4'(inner_vid >> 8)});
        bytes.push_back(8'(inner_vid));
      end
    end
    bytes.push_back(8'h88);
    bytes.push_back(8'hb6);
    for (int i = 0; i < 4; i++) bytes.push_back(8'(id >> (8 * i)));
    while (bytes.size() < length) bytes.push_back(8'($urandom));
    frame = new(bytes);
    frame.id = id;
    return frame;
  endfunction

  function bit ctrl_irq();
    return ctrl_vif.irq;
  endfunction

  function bit drivers_idle();
    foreach (drivers[port]) if (!drivers[port].idle()) return 1'b0;
    return host_driver.idle();
  endfunction

  // wait until the inputs are sent, every expected copy has left and the outputs have been quiet
  task drain(realtime timeout, realtime settle = 2000000.0);
    realtime deadline = $realtime + timeout;
    while (!drivers_idle() && $realtime < deadline) #(100000.0);
    while (model.outstanding() != 0 && $realtime < deadline) #(100000.0);
    while ($realtime - last_egress < settle && $realtime < deadline) #(100000.0);
    #(settle);
  endtask
endclass
