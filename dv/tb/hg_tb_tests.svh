function automatic bit [47:0] stream_mac(int n);
  return {8'(n), 8'(n >> 8), 8'h00, 8'h00, 8'h00, 8'h02};
endfunction

class hg_tests;
  hg_env            env;
  string            cases_dir       = "build/test/cases";
  string            results         = "";

  // FREE_CELLS sampled over the bus while traffic runs
  bit               sampling;
  bit               sampler_busy;
  int unsigned      free_samples;
  bit        [13:0] free_lowest;
  realtime          sample_interval = 100000.0;

  function new(hg_env environment);
    env = environment;
    void'($value$plusargs("CASES=%s", cases_dir));
  endfunction

  // send on a port; host port 8 goes through the axi4-stream driver
  function void send(int port, hg_frame frame);
    if (port == HostPort) env.host_driver.send(frame);
    else env.drivers[port].send(frame);
  endfunction

  task finish_and_check(int streams[$], realtime timeout = 400000000.0);
    int mismatches;
    env.drain(timeout);
    env.api.check_counters(streams, mismatches);
  endtask

  task run_forwarding();
    hg_frame frames[$];
    hg_frame frame;
    int code;
    bit [31:0] value;

    env.bus.read(RegId, value);
    if (value != IdValue) tb_error($sformatf("ID reads 0x%08x", value));

    // streams of every kind of key
    env.api.add_stream(stream_mac(1), 12'd1, 1, 0, 9'h002);
    env.api.add_stream(stream_mac(2), 12'd1, 2, 3, 9'h1ff);
    env.api.add_stream(stream_mac(3), 12'd100, 3, 2, 9'h004, 1'b1, 3'd5);
    env.api.add_stream(stream_mac(4), 12'd200, 4, ClassRc0, 9'h018, 1'b0, 3'd0, 0, 1000000);
    env.api.add_stream(stream_mac(5), 12'd1, 5, 5, 9'h020, 1'b1, 3'd2);
    env.api.add_stream(stream_mac(6), 12'd1, 6, 1, 9'h100);
    env.api.add_stream(stream_mac(7), 12'd1, 7, 4, 9'h000);
    env.api.add_stream(stream_mac(9), 12'd50, 9, ClassRc1, 9'h080);
    env.api.insert_key(stream_mac(8), 12'd1, 8, code);
    env.api.set_default_vid(6, 50);
    env.api.insert_key(stream_mac(1), 12'd50, 9, code);

    // gaps on the host input and back-pressure on the host output
    env.host_driver.idle_percent   = 30;
    env.host_monitor.ready_percent = 60;

    // scapy frames, spread over the ports
    void'(hg_pcap_reader::read({cases_dir, "/forwarding.pcap"}, frames));
    if (frames.size() == 0) tb_error("no frames in forwarding.pcap");
    foreach (frames[i]) send(i % AllPorts, frames[i]);

    // generated frames with errors and edge lengths
    for (int port = 0; port < AllPorts; port++) begin
      send(port, env.make_frame(stream_mac(1), port, 60));
      send(port, env.make_frame(stream_mac(2), port, 60 + $urandom_range(1454)));
      send(port, env.make_frame(stream_mac(3), port, 64, 100, -1, 16'h8100, 3'd1));
      send(port, env.make_frame(stream_mac(4), port, 200, 200, 7, 16'h88a8));
      send(port, env.make_frame(stream_mac(4), port, 200, 200, 7, 16'h8100));
      send(port, env.make_frame(stream_mac(5), port, 100, 0, -1, 16'h8100, 3'd6));
      send(port, env.make_frame(stream_mac(6), port, 61));
      send(port, env.make_frame(stream_mac(7), port, 80));
      send(port, env.make_frame(stream_mac(8), port, 80));
      send(port, env.make_frame(stream_mac(10), port, 80));
      send(port, env.make_frame(stream_mac(1), port, 9212));
      frame = env.make_frame(stream_mac(1), port, 300);
      if (port == HostPort) frame.host_bad = 1'b1;
      else frame.bad_fcs = 1'b1;
      send(port, frame);
      send(port, env.make_frame(stream_mac(1), port, 40));
      if (port != HostPort) begin
        frame = env.make_frame(stream_mac(1), port, 9300);
        send(port, frame);
        frame = env.make_frame(stream_mac(1), port, 500);
        frame.code_error_at = 100;
        send(port, frame);
        frame = env.make_frame(stream_mac(1), port, 100);
        frame.force_lane = 4;
        send(port, frame);
        frame = env.make_frame(stream_mac(1), port, 100);
        frame.bad_preamble = 1'b1;
        send(port, frame);
      end
    end
    finish_and_check('{1, 2, 3, 4, 5, 6, 7, 8, 9});
    results = $sformatf(
        "frames %0d, forwarded %0d, dropped %0d",
        env.model.expects.size(),
        env.model.count_final(
            ReasonForwarded
        ),
        env.model.expects.size() - env.model.count_final(
            ReasonForwarded
        )
    );
  endtask

  task check_link_errors();
    foreach (env.monitors[port]) begin
      if (env.monitors[port].stray_characters != 0)
        tb_error(
            $sformatf(
            "port %0d: %0d characters outside frames", port, env.monitors[port].stray_characters));
    end
  endtask

  task run_registers();
    bit [31:0] value;
    bit [1:0] resp;
    int code;
    int stream;
    hg_stream_rec_t record;
    hg_stream_rec_t readback;

    env.bus.read(RegId, value);
    if (value != IdValue) tb_error($sformatf("ID reads 0x%08x", value));
    env.bus.read_resp(16'h0ffc, value, resp);
    if (resp != 2'b10 || value != 0)
      tb_error($sformatf("unmapped read: response %0d data 0x%08x", resp, value));
    env.bus.write_order(RegId, 32'h1, AddressBeforeData, resp);
    if (resp != 2'b10) tb_error($sformatf("write to ID: response %0d", resp));
    foreach (env.model.default_vid[port]) begin
      env.bus.write_order(reg_default_vid(port), 32'(100 + port), hg_axil_order_e'(port % 3), resp);
      if (resp != 0) tb_error($sformatf("DEFAULT_VID %0d write response %0d", port, resp));
    end
    foreach (env.model.default_vid[port]) begin
      env.bus.read(reg_default_vid(port), value);
      if (value != 32'(100 + port)) tb_error($sformatf("DEFAULT_VID %0d reads %0d", port, value));
    end
    env.bus.read(reg_share(3, 5), value);
    if (value != 32'h0200_0004) tb_error($sformatf("SHARE reset value 0x%08x", value));
    env.bus.read(reg_drr_quantum(2), value);
    if (value != 32'h05ee_05ee) tb_error($sformatf("DRR_QUANTUM reset value 0x%08x", value));
    env.bus.write_order(RegTblCommand, 32'h5, AddressWithData, resp);
    if (resp != 2'b10) tb_error($sformatf("table command 5: response %0d", resp));
    env.bus.write_order(RegCntSelect, 32'(3 << 16), AddressWithData, resp);
    if (resp != 2'b10) tb_error($sformatf("counter block 3: response %0d", resp));

    // key table commands
    env.bus.write(RegIrqEnable, 32'h0000_0400);
    env.api.insert_key(stream_mac(33), 12'd33, 33, code);
    if (code != TblOk) tb_error($sformatf("INSERT: status %0d", code));
    if (!env.ctrl_irq()) tb_error("irq_o low after a table command with TBL_DONE enabled");
    env.bus.write(RegIrqStatus, 32'h0000_0400);
    repeat (4) @(posedge ctrl_vif.clk_core);
    if (env.ctrl_irq()) tb_error("irq_o still high after TBL_DONE was cleared");
    env.api.insert_key(stream_mac(33), 12'd33, 34, code);
    if (code != TblExists) tb_error($sformatf("second INSERT: status %0d", code));
    env.api.lookup_key(stream_mac(33), 12'd33, code, stream);
    if (code != TblOk || stream != 33)
      tb_error($sformatf("LOOKUP: status %0d stream %0d", code, stream));
    env.api.delete_key(stream_mac(33), 12'd33, code);
    if (code != TblOk) tb_error($sformatf("DELETE: status %0d", code));
    env.api.delete_key(stream_mac(33), 12'd33, code);
    if (code != TblNotFound) tb_error($sformatf("second DELETE: status %0d", code));
    env.api.lookup_key(stream_mac(33), 12'd33, code, stream);
    if (code != TblNotFound) tb_error($sformatf("LOOKUP after DELETE: status %0d", code));

    // stream records in both banks, then the lock of a started schedule
    record = '{
        valid: 1'b1,
        class_code: ClassRc1,
        port_mask: 9'h155,
        pcp_rewrite: 1'b1,
        pcp: 3'd6,
        max_len: 1522,
        window_open: 1000,
        window_close: 5000,
        rc_interval: 32'h1234_5678,
        rc_jitter: 32'h0000_abcd
    };
    for (int bank = 0; bank < 2; bank++) begin
      record.port_mask = 9'h155 + 9'(bank);
      env.api.write_stream(bank, 4095, record, code);
      if (code != TblOk) tb_error($sformatf("STREAM_WRITE bank %0d: status %0d", bank, code));
    end
    for (int bank = 0; bank < 2; bank++) begin
      env.api.read_stream(bank, 4095, readback, code);
      record.port_mask = 9'h155 + 9'(bank);
      if (code != TblOk || readback != record)
        tb_error($sformatf(
                 "STREAM_READ bank %0d: status %0d, record differs (mask 0x%03x)",
                 bank,
                 code,
                 readback.port_mask
                 ));
    end

    // a start needs a validated bank
    env.bus.write(RegSchedCommand, 32'(SchedValidate));
    for (int poll = 0; poll < 20000; poll++) begin
      env.bus.read(RegSchedStatus, value);
      if (!value[0]) break;
    end
    env.bus.read(RegValidateResult, value);
    if (value[31] != 1'b1 || value[8] != 1'b0 || value[3:0] != 4'd0)
      tb_error($sformatf("validation of bank 0: VALIDATE_RESULT 0x%08x", value));
    env.bus.write(RegControl, 32'h4);
    env.bus.read(RegSchedResult, value);
    if (value[3:0] != SchedResultStarted)
      tb_error($sformatf("schedule start: SCHED_RESULT %0d", value[3:0]));
    env.bus.read(RegControl, value);
    if (value[2:1] != 2'b10) tb_error($sformatf("CONTROL reads 0x%08x after the start", value));
    env.api.write_stream(0, 4095, record, code);
    if (code != TblLocked) tb_error($sformatf("STREAM_WRITE to the locked bank: status %0d", code));
    env.api.write_stream(1, 4095, record, code);
    if (code != TblOk) tb_error($sformatf("STREAM_WRITE to the shadow bank: status %0d", code));
    env.bus.write_order(reg_be_rate(0, 1), 32'h8000_0010, AddressWithData, resp);
    if (resp != 2'b10) tb_error($sformatf("BE_RATE write to the locked bank: response %0d", resp));
    env.bus.read(RegIrqStatus, value);
    if (!value[11]) tb_error("WRITE_REFUSED not set after a refused write");
    env.bus.write(RegControl, 32'h0);
    env.model.streams[0][4095] = '{default: 0};

    // time set and read
    env.bus.write(RegTimeSetLo, 32'h8000_0000);
    env.bus.write(RegTimeSetHi, 32'h0000_0012);
    env.bus.read(RegTimeSetLo, value);
    if (value != 32'h8000_0000) tb_error($sformatf("TIME_SET_LO reads 0x%08x", value));
    env.bus.read(RegTimeSetHi, value);
    if (value != 32'h0000_0012) tb_error($sformatf("TIME_SET_HI reads 0x%08x", value));
    begin
      longint unsigned ns;
      realtime sampled;
      bit [31:0] cycle_num;
      bit [31:0] cycle_ns;
      bit [31:0] status;

      // the cycle fields are recomputed after a set, STATUS.CYCLE_VALID says when
      for (int poll = 0; poll < 100; poll++) begin
        env.bus.read(RegStatus, status);
        if (status[2]) break;
      end
      if (!status[2]) tb_error("STATUS.CYCLE_VALID stays low after a time set");
      env.api.read_time(ns, sampled);
      if (ns < 64'h12_8000_0000 || ns > 64'h12_8000_0000 + 1000)
        tb_error($sformatf("time reads 0x%016x after setting 0x1280000000", ns));

      // the cluster cycle fields latched with that read, at the reset length
      env.bus.read(RegTimeCycleNum, cycle_num);
      env.bus.read(RegTimeCycleNs, cycle_ns);
      if (cycle_num != 32'(ns / 1_000_000) || cycle_ns != 32'(ns % 1_000_000))
        tb_error($sformatf(
                 "cycle %0d and %0d ns latched with time %0d ns, cycles of 1,000,000 ns",
                 cycle_num,
                 cycle_ns,
                 ns
                 ));
    end
    check_free_cells_mark();
    finish_and_check('{33, 60, 61, 4095});
  endtask

  task expect_free_cells_min(int expected, string when, output bit [31:0] value);
    env.bus.read(RegFreeCellsMin, value);
    if (value != 32'(expected))
      tb_error($sformatf("FREE_CELLS_MIN %0d %s, expected %0d", value, when, expected));
  endtask

  task expect_free_cells(int expected, string when);
    bit [31:0] value;
    env.bus.read(RegFreeCells, value);
    if (value != 32'(expected))
      tb_error($sformatf("FREE_CELLS %0d %s, expected %0d", value, when, expected));
  endtask

  // Frames come from port 0 one at a time, so the free count only falls while
  // they are stored and the mark is exactly the stored cells below 8,192.
  task check_free_cells_mark();
    bit [31:0] marks[6];
    int held = 0;
    int jumbo_cells = 0;
    expect_free_cells_min(BufferCells, "after reset", marks[0]);
    env.api.set_default_vid(0, 1);
    env.api.add_stream(stream_mac(60), 12'd1, 60, 0, 9'h002);
    env.api.add_stream(stream_mac(61), 12'd1, 61, 0, 9'h100);

    // one jumbo frame alone
    env.drivers[0].send(env.make_frame(stream_mac(60), 0, 9212));
    env.drain(50000000.0);
    foreach (env.model.expects[i])
      if (env.model.expects[i].stream == 60) jumbo_cells = env.model.expects[i].cells();
    expect_free_cells_min(BufferCells - jumbo_cells, "after one 9,212-byte frame", marks[1]);
    expect_free_cells(BufferCells, "after one 9,212-byte frame");
    clear_free_cells_min();
    expect_free_cells_min(BufferCells, "after a clear while idle", marks[2]);

    // frames held by the stalled host output, then a clear while they are held
    env.host_monitor.ready_percent = 0;
    for (int i = 0; i < 10; i++) env.drivers[0].send(env.make_frame(stream_mac(61), 0, 960 + 13 * i));
    while (!env.drivers_idle()) #(100000.0);
    #(5000000.0);
    foreach (env.model.expects[i])
      if (env.model.expects[i].stream == 61) held += env.model.expects[i].cells();
    expect_free_cells(BufferCells - held, "with the host output stalled");
    expect_free_cells_min(BufferCells - held, "with the host output stalled", marks[3]);
    clear_free_cells_min(32'hffff_ffff);
    expect_free_cells_min(BufferCells - held, "after a clear with frames held", marks[4]);
    env.host_monitor.ready_percent = 100;
    env.drain(50000000.0);
    expect_free_cells(BufferCells, "after the host output took the held frames");
    expect_free_cells_min(BufferCells - held, "after the host output took the held frames",
                          marks[4]);
    clear_free_cells_min();
    expect_free_cells_min(BufferCells, "after the last clear", marks[5]);
    results = $sformatf(
        {
          "FREE_CELLS_MIN %0d at reset, %0d after one 9,212-byte frame of %0d cells, %0d after ",
          "a clear, %0d with 10 frames of %0d cells held by the host output, %0d after a clear ",
          "then and after their release, %0d after the last clear"
        },
        marks[0],
        marks[1],
        jumbo_cells,
        marks[2],
        marks[3],
        held,
        marks[4],
        marks[5]
    );
  endtask

  task sample_free_cells();
    bit [31:0] value;
    sampler_busy = 1'b1;
    while (sampling) begin
      env.bus.read(RegFreeCells, value);
      free_samples++;
      if (value[13:0] < free_lowest) free_lowest = value[13:0];
      #(sample_interval);
    end
    sampler_busy = 1'b0;
  endtask

  // the low-water mark restarts from the free count, and sampling starts with it
  task start_sampling();
    clear_free_cells_min();
    free_lowest  = 14'(BufferCells);
    free_samples = 0;
    sampling     = 1'b1;
    fork
      sample_free_cells();
    join_none
  endtask

  task stop_sampling();
    sampling = 1'b0;
    wait (!sampler_busy);
  endtask

  task clear_free_cells_min(bit [31:0] data = 32'h0);
    env.bus.write(RegFreeCellsMin, data);
  endtask

  // Under random load the model cannot place the lowest free count in time,
  // so the mark is held to what it bounds: no sample below it, and at least
  // the largest stored frame taken from the buffer.
  task check_free_cells_min(output int peak);
    bit [31:0] mark;
    int largest = 0;
    env.bus.read(RegFreeCellsMin, mark);
    foreach (env.model.expects[i])
      if (env.model.expects[i].final_reason == ReasonForwarded && env.model.expects[i].cells() > largest)
        largest = env.model.expects[i].cells();
    if (mark[13:0] > free_lowest)
      tb_error($sformatf("FREE_CELLS_MIN %0d above the lowest FREE_CELLS sample %0d", mark[13:0],
                         free_lowest));
    if (int'(mark[13:0]) > BufferCells - largest)
      tb_error($sformatf("FREE_CELLS_MIN %0d, but a frame of %0d cells was stored", mark[13:0],
                         largest));
    peak = BufferCells - int'(mark[13:0]);
  endtask

  // frames in the egress captures of every port
  function int captured_frames();
    int count = env.host_monitor.pcap.count;
    foreach (env.monitors[port]) count += env.monitors[port].pcap.count;
    return count;
  endfunction

  // frames of the given streams offered at ingress, forwarded to every port of their mask and
  // refused by buffer admission, and their copies sent
  function void stream_figures(int streams[$], output int offered, output int forwarded,
                               output int buffer_drops, output int copies);
    offered = 0;
    forwarded = 0;
    buffer_drops = 0;
    copies = 0;
    foreach (env.model.expects[i]) begin
      hg_expect outcome = env.model.expects[i];
      bit listed = 1'b0;
      foreach (streams[j]) if (streams[j] == outcome.stream) listed = 1'b1;
      if (!listed) continue;
      offered++;
      if (outcome.final_reason == ReasonForwarded) forwarded++;
      if (outcome.final_reason == ReasonBuffer) buffer_drops++;
      copies += $countones(outcome.delivered | outcome.aborted);
    end
  endfunction

  // every captured frame is either a copy counted in the figures or an unexpected one
  task check_captured(int copies, string what);
    int captured = captured_frames();
    if (captured != copies + int'(env.model.unexpected))
      tb_error($sformatf(
               "%0d frames captured, the results count %0d %s and %0d unexpected",
               captured,
               copies,
               what,
               env.model.unexpected
               ));
  endtask

  // one stream per destination, stream 100 + port
  task add_port_streams(int class_code = 0);
    for (int port = 0; port < AllPorts; port++)
      env.api.add_stream(stream_mac(100 + port), 12'd1, 100 + port, class_code, 9'(1 << port));
  endtask

  function int random_length(int mode);
    if (mode == 0) return 60 + $urandom_range(1454);
    return $urandom_range(3) == 0 ? 9212 : 60;
  endfunction

  // every port sends to port + shift, back to back, until each has sent the given bytes
  task run_permutations(int mode, int shifts, int bytes_per_port, output real gbps_min,
                        output real gbps_max, output real mfps_min, output int frames_sent,
                        input bit backlog = 1'b0);
    frames_sent = 0;
    gbps_min = 1.0e9;
    gbps_max = 0.0;
    mfps_min = 1.0e9;
    for (int shift = 1; shift <= shifts; shift++) begin
      longint unsigned bytes_before_last[8];
      int frames_before_last[8];
      for (int port = 0; port < 8; port++) begin
        int total = 0;
        bytes_before_last[port] = 0;
        frames_before_last[port] = -1;
        env.drivers[port].first_start = 0.0;
        if (backlog) backlog_begin((port + shift) % 8, mode);
        while (total < bytes_per_port) begin
          int length = random_length(mode);
          hg_frame frame = env.make_frame(stream_mac(100 + (port + shift) % 8), port, length);
          if (frames_before_last[port] >= 0) bytes_before_last[port] += frame_bytes_last(port);
          env.drivers[port].send(frame);
          total += length;
          frames_before_last[port]++;
          frames_sent++;
        end
      end
      env.drain(real'(bytes_per_port) * 3000.0 + 20000000.0, 3000000.0);
      foreach (env.monitors[port]) env.monitors[port].backlog_end();

      // rate from the first start to the last start, which excludes the last frame
      for (int port = 0; port < 8; port++) begin
        real seconds = (env.drivers[port].last_start - env.drivers[port].first_start) * 1.0e-12;
        real gbps = 0.0;
        real mfps = 0.0;
        if (seconds > 0.0) begin
          gbps = real'(bytes_before_last[port]) * 8.0 / seconds * 1.0e-9;
          mfps = real'(frames_before_last[port]) / seconds * 1.0e-6;
        end
        if (gbps < gbps_min) gbps_min = gbps;
        if (gbps > gbps_max) gbps_max = gbps;
        if (mfps < mfps_min) mfps_min = mfps;
      end
    end
  endtask

  // Each egress has one source at a receive rate no higher than its own, so
  // it is behind only by the longest frame it has received. Frames 9,152
  // bytes shorter than a jumbo frame, or 1,000 bytes shorter than a frame of
  // 1,400 bytes or more, are ready before the frame ahead of them ends.
  function void backlog_begin(int port, int mode);
    if (mode == 0) env.monitors[port].backlog_begin(1400, 400);
    else env.monitors[port].backlog_begin(9212, 9212);
  endfunction

  // wire bytes (frame and fcs) of the frame queued last on a port
  function longint unsigned frame_bytes_last(int port);
    return env.drivers[port].pending[$].data.size() + 4;
  endfunction

  task run_throughput(int mode);
    real gbps_min;
    real gbps_max;
    real mfps_min;
    int frames;
    int bytes_per_port;
    int lost;
    int peak;
    if (!$value$plusargs("BYTES=%d", bytes_per_port)) bytes_per_port = mode == 0 ? 24000 : 40000;

    // receive clocks up to 100 ppm slower than the transmit clock
    foreach (rx_vif[port]) rx_vif[port].period = 6400.0 * (1.0 + 12.5e-6 * port);
    add_port_streams();
    start_sampling();
    run_permutations(mode, mode == 0 ? 7 : 3, bytes_per_port, gbps_min, gbps_max, mfps_min, frames,
                     1'b1);
    stop_sampling();
    finish_and_check('{100, 101, 102, 103, 104, 105, 106, 107});
    check_free_cells_min(peak);
    lost = 0;
    foreach (env.model.expects[i]) if (env.model.expects[i].delivered == 0) lost++;
    if (frames != env.model.expects.size())
      tb_error($sformatf("%0d frames queued, the model saw %0d", frames, env.model.expects.size()));
    check_captured(frames - lost, "frames delivered");
    results = $sformatf(
        {
          "permutations %0d, frames %0d, lost %0d, %0d bytes per port and permutation, ",
          "offered %.2f to %.2f Gb/s per port (frame and FCS), at least %.3f Mframes/s per port, ",
          "peak occupancy %0d cells (FREE_CELLS_MIN %0d, lowest of %0d FREE_CELLS reads %0d)"
        },
        mode == 0 ? 7 : 3,
        frames,
        lost,
        bytes_per_port,
        gbps_min,
        gbps_max,
        mfps_min,
        peak,
        BufferCells - peak,
        free_samples,
        free_lowest
    );
    check_link_errors();
  endtask

  task run_buffer_exhaustion();
    bit [31:0] idle_free;
    bit [31:0] free_after_congestion;
    bit [31:0] free_after_wait;
    bit [31:0] lost_cells;
    bit [31:0] value;
    real gbps_min;
    real gbps_max;
    real mfps_min;
    int frames;
    int drops;

    env.bus.read(RegFreeCells, idle_free);
    add_port_streams();

    // a large reservation that no frame uses shrinks the shared pool to 872 cells
    for (int port = 0; port < AllPorts; port++)
      for (int class_code = 0; class_code < 9; class_code++)
        env.api.set_share(port, class_code, port == HostPort && class_code == ClassTt ? 7000 : 4,
                          16383);

    // seven ports into port 7, which has a frame ready once its first frame ends
    env.model.buffer_may_drop = 1'b1;
    env.monitors[7].backlog_begin(1500, 1501);
    for (int port = 0; port < 7; port++)
      for (int i = 0; i < 40; i++)
        env.drivers[port].send(env.make_frame(stream_mac(107), port, 1500));
    env.drain(400000000.0, 5000000.0);
    env.monitors[7].backlog_end();
    drops = 0;
    foreach (env.model.expects[i]) if (env.model.expects[i].delivered == 0) drops++;
    if (drops == 0) tb_error("no frame was dropped while port 7 was oversubscribed seven times");
    env.bus.read(RegFreeCells, value);
    if (value != idle_free)
      tb_error($sformatf("FREE_CELLS %0d after congestion, %0d before", value, idle_free));
    free_after_congestion = value;
    #(50000000.0);
    env.bus.read(RegFreeCells, value);
    free_after_wait = value;

    // every port at full rate afterwards, nothing may be lost
    env.model.buffer_may_drop = 1'b0;
    run_permutations(0, 2, 16000, gbps_min, gbps_max, mfps_min, frames);
    finish_and_check('{100, 101, 102, 103, 104, 105, 106, 107});
    env.bus.read(RegFreeCells, value);
    if (value != idle_free)
      tb_error($sformatf("FREE_CELLS %0d at the end, %0d before", value, idle_free));
    env.bus.read(RegLostCells, lost_cells);
    if (lost_cells != 0) tb_error($sformatf("LOST_CELLS %0d", lost_cells));
    results = $sformatf(
        {
          "congestion frames %0d dropped %0d, free cells %0d before, %0d after congestion, %0d ",
          "50 us later, %0d at the end, recovery frames %0d at %.2f..%.2f Gb/s per port"
        },
        7 * 40,
        env.model.count_final(
            ReasonBuffer
        ),
        idle_free,
        free_after_congestion,
        free_after_wait,
        value,
        frames,
        gbps_min,
        gbps_max
    );
    check_link_errors();
  endtask

  task run_host_min_size();
    int frames;
    add_port_streams();
    env.api.add_stream(stream_mac(200), 12'd1, 200, 2, 9'h000);
    for (int port = 0; port < 8; port++)
      for (int i = 0; i < 120; i++)
        env.drivers[port].send(env.make_frame(stream_mac(100 + (port + 1) % 8), port, 60));
    for (int i = 0; i < 600; i++) begin
      int pick = i % 3;
      hg_frame frame = env.make_frame(
          stream_mac(
              pick == 0 ? 108 : pick == 1 ? 200 : 300
          ),
          HostPort,
          i % 5 == 0 ? 20 + $urandom_range(
              39) : 60
      );
      env.host_driver.send(frame);
    end
    frames = 8 * 120 + 600;
    finish_and_check('{100, 101, 102, 103, 104, 105, 106, 107, 108, 200});
    results = $sformatf(
        "frames %0d (960 of 64 bytes on the ports, 600 host frames of at most 60 bytes)", frames);
  endtask

  // stream traffic from every port to the next one
  function void queue_traffic(int frames_per_port, int length = 0);
    for (int port = 0; port < 8; port++)
    for (int i = 0; i < frames_per_port; i++)
    env.drivers[port].send(
        env.make_frame(
        stream_mac(100 + (port + 1) % 8), port, length == 0 ? 60 + $urandom_range(800) : length));
  endfunction

  task run_reset_core();
    hg_frame first_frame;
    hg_frame host_frame;
    bit ready = 1'b0;
    add_port_streams();
    queue_traffic(10);
    env.drain(100000000.0);
    finish_and_check('{100, 101, 102, 103, 104, 105, 106, 107});

    // reset in the middle of traffic, checks off for the frames it cuts
    queue_traffic(30, 1500);
    #(5000000.0);
    env.predicting = 1'b0;
    ctrl_vif.rst_core_n = 1'b0;
    repeat (50) @(posedge ctrl_vif.clk_core);
    foreach (env.drivers[port]) env.drivers[port].pending.delete();
    #(2000000.0);
    env.model.forget_all();
    env.model.reset_config();
    foreach (env.monitors[port]) env.monitors[port].stray_characters = 0;
    env.predicting = 1'b1;

    // the host frame and the bus read are already waiting when the reset is released,
    // and the xgmii frame starts in the first receive cycle after it
    first_frame = env.make_frame(stream_mac(101), 0, 100);
    first_frame.before_ready = 1'b1;
    host_frame = env.make_frame(stream_mac(101), HostPort, 100);
    env.host_driver.send(host_frame);
    fork
      begin
        env.api.wait_ready();
        ready = 1'b1;
      end
    join_none
    repeat (8) @(negedge ctrl_vif.clk_core);
    if (axil_vif.arvalid !== 1'b1 || host_in_vif.tvalid !== 1'b1)
      tb_error("bus read or host frame not waiting");
    ctrl_vif.rst_core_n = 1'b1;
    env.drivers[0].send(first_frame);
    while (!ready) @(negedge ctrl_vif.clk_core);
    env.api.calibrate_time();
    add_port_streams();
    queue_traffic(10);
    finish_and_check('{100, 101, 102, 103, 104, 105, 106, 107});
  endtask

  task run_reset_tx();
    add_port_streams();
    queue_traffic(10);
    env.drain(100000000.0);
    env.model.reset_drop_allowed = 1'b1;
    queue_traffic(20, 1000);
    #(4000000.0);
    ctrl_vif.rst_tx_n = 1'b0;
    fork
      env.check_tx_idle(1'b1);
    join_none
    repeat (40) @(posedge ctrl_vif.clk_tx);
    @(negedge ctrl_vif.clk_tx);
    ctrl_vif.rst_tx_n = 1'b1;
    env.drain(100000000.0);
    env.model.reset_drop_allowed = 1'b0;
    foreach (env.monitors[port]) env.monitors[port].stray_characters = 0;
    queue_traffic(10);
    finish_and_check('{100, 101, 102, 103, 104, 105, 106, 107});
    begin
      int cut = 0;
      int missing = 0;
      foreach (env.model.expects[i]) begin
        hg_expect outcome = env.model.expects[i];
        if (outcome.reset_drop_allowed && outcome.aborted != 0) cut++;
        if (outcome.reset_drop_allowed && (outcome.delivered | outcome.aborted) == 0) missing++;
      end
      results = $sformatf("copies cut %0d, copies never started %0d", cut, missing);
    end
    check_link_errors();
  endtask

  task run_reset_rx();
    add_port_streams();
    queue_traffic(5);
    env.drain(100000000.0);
    for (int port = 0; port < 8; port++) begin
      hg_frame cut = env.make_frame(stream_mac(100 + (port + 1) % 8), port, 1500);
      hg_frame after = env.make_frame(stream_mac(100 + (port + 1) % 8), port, 200);
      virtual hg_xgmii_if link = rx_vif[port];
      cut.allow_extra = 16'(1 << ReasonTruncated);

      // the other ports keep forwarding through the reset
      for (int other = 0; other < 8; other++) begin
        if (other == port) continue;
        for (int i = 0; i < 6; i++)
        env.drivers[other].send(
            env.make_frame(stream_mac(100 + (other + 1) % 8), other, 60 + $urandom_range(600)));
      end
      env.drivers[port].send(cut);
      wait (cut.start_time != 0.0);
      #(500000.0);
      link.rst_n = 1'b0;
      repeat (20) @(negedge link.clk);

      // the next frame is queued as the reset is released
      after.not_before = $realtime + link.period - 1.0;
      env.drivers[port].lanes.delete();
      env.drivers[port].send(after);
      @(negedge link.clk);
      link.rst_n = 1'b1;
      #(3000000.0);
    end
    queue_traffic(5);
    finish_and_check('{100, 101, 102, 103, 104, 105, 106, 107});
  endtask

  task run_ecc_multicast();
    bit [31:0] idle_free;
    bit [31:0] value;
    hg_frame frame;
    env.bus.read(RegFreeCells, idle_free);
    env.api.add_stream(stream_mac(50), 12'd1, 50, 3, 9'h1ff);
    env.api.add_stream(stream_mac(51), 12'd1, 51, 3, 9'h1ff);
    env.host_monitor.ready_percent = 50;
    env.bus.write(RegIrqEnable, 32'h0000_1001);
    env.bus.write(RegEccInject, 32'h0000_0100);
    env.bus.write(RegEccInject, 32'h0000_0101);
    env.model.abort_allowed = 1'b1;
    frame = env.make_frame(stream_mac(50), 0, 700);
    env.drivers[0].send(frame);
    env.drain(50000000.0);
    env.model.abort_allowed = 1'b0;
    foreach (env.model.expects[i]) begin
      if (env.model.expects[i].frame == frame && env.model.expects[i].aborted != 9'h1ff)
        tb_error($sformatf(
                 "copies ended with an error character on ports 0x%03x, expected 0x1ff",
                 env.model.expects[i].aborted
                 ));
    end
    env.bus.read(RegEccInject, value);
    if (value[0]) tb_error("ECC_INJECT arm bit still set after the frame was written");
    env.bus.read(reg_ecc(0, 1), value);
    if (value == 0) tb_error("ECC_UNCORR_COUNT of the buffer data is zero");
    results = $sformatf("uncorrectable count %0d", value);
    env.bus.read(reg_ecc(0, 2), value);
    if (!value[31] || !value[30])
      tb_error($sformatf("ECC_FIRST 0x%08x is not a valid uncorrectable entry", value));
    env.bus.read(RegIrqStatus, value);
    if (!value[0] || !value[12])
      tb_error($sformatf("IRQ_STATUS 0x%08x lacks ECC_UNCORR or INJECT_DONE", value));
    if (!env.ctrl_irq()) tb_error("irq_o low with ECC_UNCORR enabled and set");
    env.bus.read(RegFreeCells, value);
    if (value != idle_free)
      tb_error($sformatf("FREE_CELLS %0d after the frame, %0d before", value, idle_free));
    env.bus.write(RegEccClear, 32'h1);
    env.bus.read(reg_ecc(0, 1), value);
    if (value != 0) tb_error("ECC_CLEAR left the uncorrectable count");

    // a single-bit error is corrected and the frame leaves intact
    env.bus.write(RegEccInject, 32'h0000_0000);
    env.bus.write(RegEccInject, 32'h0000_0001);
    env.drivers[1].send(env.make_frame(stream_mac(51), 1, 700));
    env.host_driver.send(env.make_frame(stream_mac(51), HostPort, 300));
    env.drain(50000000.0);
    env.bus.read(reg_ecc(0, 0), value);
    if (value == 0)
      tb_error("ECC_CORR_COUNT of the buffer data is zero after a single-bit injection");
    env.bus.read(RegIrqStatus, value);
    if (!value[4])
      tb_error($sformatf("IRQ_STATUS 0x%08x lacks ECC_CORR for the buffer data", value));
    finish_and_check('{50, 51});
  endtask

  function bit [47:0] table_mac(int index);
    bit [31:0] hash = 32'(index) * 32'h9e37_79b9;
    return {hash[15:0], hash[31:16], 8'h00, 8'h06};
  endfunction

  // bucket of a key in way 0 or 1, the remainder of K(x) x^16 by the way's polynomial
  function int unsigned key_bucket(bit way, bit [47:0] mac, bit [11:0] vid);
    bit [75:0] dividend = {mac, vid, 16'h0000};
    bit [16:0] divisor = way ? 17'h1_1021 : 17'h1_8bb7;
    for (int position = 75; position >= 16; position--)
      if (dividend[position]) dividend[position-:17] ^= divisor;
    return int'(dividend[8:0]);
  endfunction

  task lookup_every_key(int keys[$], int skipped[$], string when);
    int code;
    int stream;
    int wrong = 0;
    foreach (keys[i]) begin
      int index = keys[i];
      bit gone = 1'b0;
      foreach (skipped[j]) if (skipped[j] == index) gone = 1'b1;
      env.api.lookup_key(table_mac(index), 12'(1 + index % 4000), code, stream);
      if (gone && code != TblNotFound)
        tb_error($sformatf("%s: deleted key %0d gives status %0d", when, index, code));
      if (!gone && (code != TblOk || stream != 60 + index % 8)) begin
        wrong++;
        if (wrong <= 5)
          tb_error($sformatf("%s: key %0d gives status %0d stream %0d, expected stream %0d", when,
                             index, code, stream, 60 + index % 8));
      end
    end
    if (wrong > 5) tb_error($sformatf("%s: %0d keys not found as inserted", when, wrong));
  endtask

  task run_table_full();
    int inserted[$];
    int deleted[$];
    int code;
    int stream;
    int refused = -1;
    int unsigned refused_bucket;
    bit [47:0] vector_mac[3] = '{48'h0e_00_00_c2_80_01, 48'h01_00_00_00_00_02, 48'hff_ff_ff_ff_ff_ff};
    bit [11:0] vector_vid[3] = '{12'd1, 12'd100, 12'd4094};
    int unsigned vector_bucket[3][2] = '{'{161, 23}, '{123, 447}, '{242, 333}};

    foreach (vector_mac[i])
      for (int way = 0; way < 2; way++)
        if (key_bucket(way, vector_mac[i], vector_vid[i]) != vector_bucket[i][way])
          tb_error($sformatf("hash vector %0d way %0d: bucket %0d, expected %0d", i, way,
                             key_bucket(way, vector_mac[i], vector_vid[i]), vector_bucket[i][way]));

    for (int s = 0; s < 8; s++)
      env.api.add_stream(stream_mac(60 + s), 12'd1, 60 + s, 1, 9'(1 << s));
    for (int index = 0; index < 4200 && refused < 0; index++) begin
      env.api.insert_key(table_mac(index), 12'(1 + index % 4000), 60 + index % 8, code);
      if (code == TblOk) inserted.push_back(index);
      else if (code == TblFull) refused = index;
      else tb_error($sformatf("INSERT %0d: status %0d", index, code));
    end
    if (refused < 0) begin
      tb_error("no insertion was refused after 4,200 keys");
      return;
    end

    // the refusal changed nothing
    env.api.lookup_key(table_mac(refused), 12'(1 + refused % 4000), code, stream);
    if (code != TblNotFound) tb_error($sformatf("refused key is found (status %0d)", code));
    lookup_every_key(inserted, deleted, "after the refusal");
    env.drivers[0].send(env.make_frame(table_mac(refused), 0, 80, 1 + refused % 4000));
    for (int i = 0; i < 96; i++) begin
      int index = inserted[i==95?inserted.size()-1 : $urandom_range(inserted.size()-1)];
      hg_frame frame = env.make_frame(table_mac(index), i % 8, 80, 1 + index % 4000);
      env.drivers[i%8].send(frame);
    end
    env.drain(100000000.0);

    // emptying the refused key's bucket in way 0 makes room for it
    refused_bucket = key_bucket(0, table_mac(refused), 12'(1 + refused % 4000));
    foreach (inserted[i])
      if (key_bucket(0, table_mac(inserted[i]), 12'(1 + inserted[i] % 4000)) == refused_bucket)
        deleted.push_back(inserted[i]);
    foreach (deleted[i]) begin
      env.api.delete_key(table_mac(deleted[i]), 12'(1 + deleted[i] % 4000), code);
      if (code != TblOk) tb_error($sformatf("DELETE %0d: status %0d", deleted[i], code));
    end
    env.api.insert_key(table_mac(refused), 12'(1 + refused % 4000), 60 + refused % 8, code);
    if (code != TblOk)
      tb_error($sformatf("INSERT of the refused key after %0d deletions: status %0d",
                         deleted.size(), code));
    env.api.lookup_key(table_mac(refused), 12'(1 + refused % 4000), code, stream);
    if (code != TblOk || stream != 60 + refused % 8)
      tb_error($sformatf("refused key after its insertion: status %0d stream %0d", code, stream));
    lookup_every_key(inserted, deleted, "after the deletions");

    // the new key forwards, the deleted ones miss
    env.drivers[1].send(env.make_frame(table_mac(refused), 1, 80, 1 + refused % 4000));
    foreach (deleted[i])
      env.drivers[i%8].send(env.make_frame(table_mac(deleted[i]), i % 8, 80, 1 + deleted[i] % 4000));
    finish_and_check('{60, 61, 62, 63, 64, 65, 66, 67});
    results = $sformatf(
        "%0d keys inserted before the refusal, every key looked up twice, %0d deleted from bucket %0d of way 0, then the refused key inserted",
        inserted.size(), deleted.size(), refused_bucket);
  endtask

  task run_stream_update();
    int stable[$];
    int code;
    for (int s = 0; s < 8; s++)
      env.api.add_stream(stream_mac(70 + s), 12'd1, 70 + s, 0, 9'(1 << s));
    for (int index = 0; index < 1024; index++) begin
      env.api.insert_key(table_mac(index), 12'd9, 70 + index % 8, code);
      if (code == TblOk) stable.push_back(index);
    end

    // traffic on present keys while other keys come and go
    fork
      for (int i = 0; i < 320; i++) begin
        int index = stable[$urandom_range(stable.size()-1)];
        int port = i % 8;
        env.drivers[port].send(env.make_frame(table_mac(index), port, 64 + $urandom_range(200), 9));
        if (port == 7) #(300000.0);
      end
      for (int index = 5000; index < 5256; index++) begin
        env.api.insert_key(table_mac(index), 12'd9, 70 + index % 8, code);
        if (index % 2 == 0) env.api.delete_key(table_mac(index - 5000), 12'd9, code);
      end
    join
    // keys deleted above stop forwarding, keys inserted above start
    for (int i = 0; i < 64; i++) begin
      int index = i % 2 == 0 ? 5000 + 4 * i : 4 * i;
      env.drivers[i%8].send(env.make_frame(table_mac(index), i % 8, 100, 9));
    end
    finish_and_check('{70, 71, 72, 73, 74, 75, 76, 77});
  endtask

  task run_rc_policing();
    int forwarded[int];
    hg_frame burst[$];
    env.api.add_stream(stream_mac(80), 12'd1, 80, ClassRc0, 9'h020, 1'b0, 3'd0, 4000, 500);
    env.api.add_stream(stream_mac(81), 12'd1, 81, ClassRc1, 9'h040, 1'b0, 3'd0, 4000, 500);
    env.api.set_be_rate(0, 2, 1'b1, 0, 64);

    // one port: spacing around the interval, and rc frames through an empty be bucket
    for (int i = 0; i < 24; i++) begin
      hg_frame frame = env.make_frame(stream_mac(80), 2, 200);
      frame.not_before = $realtime + 1000000.0 + real'(i) * (i % 3 == 0 ? 1500000.0 : 4700000.0);
      env.drivers[2].send(frame);
    end
    env.drain(200000000.0);

    // one stream on four ports in the same cycles: exactly one frame per burst conforms
    for (int round = 0; round < 6; round++) begin
      realtime when = $realtime + 1000000.0 + real'(round) * 6000000.0;
      for (int port = 3; port < 7; port++) begin
        hg_frame frame = env.make_frame(stream_mac(81), port, 300);
        frame.not_before = when;
        frame.allow_extra = 16'(1 << ReasonForwarded) | 16'(1 << ReasonRcPoliced);
        frame.id = 1000 + round;
        env.drivers[port].send(frame);
        burst.push_back(frame);
      end
    end
    finish_and_check('{80, 81});
    foreach (env.model.expects[i]) begin
      hg_expect outcome = env.model.expects[i];
      if (outcome.stream == 81) begin
        if (!forwarded.exists(outcome.frame.id)) forwarded[outcome.frame.id] = 0;
        if (outcome.final_reason == ReasonForwarded) forwarded[outcome.frame.id]++;
      end
    end
    foreach (forwarded[round])
      if (forwarded[round] != 1)
        tb_error($sformatf(
                 "burst %0d: %0d frames conformed, expected 1", round - 1000, forwarded[round]));
    results = $sformatf(
        "frames policed %0d, forwarded %0d",
        env.model.count_final(
            ReasonRcPoliced
        ),
        env.model.count_final(
            ReasonForwarded
        )
    );
    if (env.model.count_final(ReasonRcPoliced) == 0) tb_error("no frame was policed");
  endtask

  task run_be_rate();
    env.api.add_stream(stream_mac(90), 12'd1, 90, 0, 9'h080);
    env.api.add_stream(stream_mac(91), 12'd1, 91, ClassRc0, 9'h080);
    // about 0.1 byte per core cycle, so a 1,000-byte frame waits 17 us for its tokens
    env.api.set_be_rate(0, 0, 1'b1, 6554, 4000);
    env.api.set_be_rate(0, HostPort, 1'b1, 6554, 4000);
    for (int round = 0; round < 2; round++) begin
      for (int i = 0; i < 8; i++) env.drivers[0].send(env.make_frame(stream_mac(90), 0, 1000));
      env.drivers[0].send(env.make_frame(stream_mac(91), 0, 1000));
      for (int i = 0; i < 6; i++)
      env.host_driver.send(env.make_frame(stream_mac(90), HostPort, 1000));
      env.drivers[1].send(env.make_frame(stream_mac(90), 1, 1000));
      env.drain(100000000.0);
      #(30000000.0);
    end
    finish_and_check('{90, 91});
    results = $sformatf("be frames refused %0d", env.model.count_final(ReasonBeRate));
    if (env.model.count_final(ReasonBeRate) == 0) tb_error("the rate limit refused nothing");
  endtask

  // frames back to back into port 2, each with its planned verdict
  int planned[$];

  task send_planned(int lengths[$], int reasons[$]);
    foreach (lengths[i]) begin
      send(2, env.make_frame(stream_mac(361), 2, lengths[i]));
      planned.push_back(reasons[i]);
    end
    env.drain(100000000.0);
  endtask

  task select_bank(int bank);
    env.bus.write(RegControl, 32'(bank << 1));
    env.model.select_bank(bank, env.model.ns_at($realtime));
  endtask

  // Both buckets of port 2 refill about 0.1 byte per core cycle (57.5 bytes
  // per us) up to 4,000 bytes, with the schedule stopped so that ACTIVE_BANK
  // selects the bank.
  task run_be_bucket_rules();
    hg_stream_rec_t record;
    int index = 0;
    int code;
    env.api.add_stream(stream_mac(361), 12'd1, 361, 0, 9'h020);
    record = env.model.streams[0][361];
    env.api.write_stream(1, 361, record, code);
    env.api.set_be_rate(0, 2, 1'b1, 6554, 4000);
    env.api.set_be_rate(1, 2, 1'b1, 6554, 4000);

    // bank 1 emptied, then idle for 100 us while bank 0 is active
    select_bank(1);
    send_planned('{1000, 1000, 1000, 1000, 1000},
                 '{ReasonForwarded, ReasonForwarded, ReasonForwarded, ReasonForwarded, ReasonBeRate});
    select_bank(0);
    #(100000000.0);
    select_bank(1);
    send_planned('{1500}, '{ReasonBeRate});
    #(30000000.0);
    send_planned('{1500}, '{ReasonForwarded});

    // bank 0 kept its full bucket, which a lower burst cuts at once
    select_bank(0);
    env.api.set_be_burst(0, 2, 1500);
    send_planned('{1000, 1000}, '{ReasonForwarded, ReasonBeRate});

    // a higher burst or a new rate keeps the level
    env.api.set_be_burst(0, 2, 4000);
    send_planned('{2000}, '{ReasonBeRate});
    env.api.set_be_refill(0, 2, 1'b1, 0);
    #(50000000.0);
    send_planned('{2000}, '{ReasonBeRate});
    env.api.set_be_refill(0, 2, 1'b1, 65536);
    #(10000000.0);
    send_planned('{3500}, '{ReasonForwarded});

    // a lower burst cuts the bucket of the bank that is not active as well
    env.api.set_be_burst(1, 2, 300);
    select_bank(1);
    send_planned('{600, 270}, '{ReasonBeRate, ReasonForwarded});

    finish_and_check('{361});
    foreach (env.model.expects[i]) begin
      hg_expect outcome = env.model.expects[i];
      if (outcome.ingress != 2) continue;
      if (index >= planned.size()) begin
        tb_error($sformatf("%s was not planned", outcome.frame.describe()));
      end else if (outcome.allowed != 16'(1 << planned[index])
                   || outcome.final_reason != planned[index]) begin
        tb_error($sformatf("%s: reason %0d (allowed 0x%04x), planned %0d",
                           outcome.frame.describe(), outcome.final_reason, outcome.allowed,
                           planned[index]));
      end
      index++;
    end
    if (index != planned.size())
      tb_error($sformatf("%0d of %0d planned frames seen", index, planned.size()));
    results = $sformatf("%0d frames, %0d forwarded, %0d refused by the BE buckets", index,
                        env.model.count_final(ReasonForwarded),
                        env.model.count_final(ReasonBeRate));
  endtask

  task run_timestamps();
    real lowest = 1.0e9;
    real highest = -1.0e9;
    int checked_count = 0;
    real ppm[8] = '{-100.0, -60.0, -20.0, 0.0, 20.0, 50.0, 80.0, 100.0};
    foreach (rx_vif[port]) rx_vif[port].period = 6400.0 * (1.0 + ppm[port] * 1.0e-6);
    foreach (env.drivers[port]) env.drivers[port].link_delay = 100000.0 * port;
    add_port_streams();
    env.api.calibrate_time();
    for (int round = 0; round < 6; round++) begin
      for (int port = 0; port < 8; port++) begin
        hg_frame frame = env.make_frame(stream_mac(100 + (port + 3) % 8), port, 60 + 37 * round);
        frame.force_lane = (round + port) % 2 == 0 ? 0 : 4;
        env.drivers[port].send(frame);
      end
      #(3000000.0);
      for (int port = 0; port < 8; port++) begin
        longint unsigned arrival;
        real expected_ns;
        real error_ns;
        hg_frame frame = null;
        foreach (env.model.expects[i])
        if (env.model.expects[i].ingress == port) frame = env.model.expects[i].frame;
        env.api.read_arrival(port, arrival);
        expected_ns = env.model.ns_at(frame.start_time);
        error_ns = real'(arrival) - expected_ns;
        if (error_ns < lowest) lowest = error_ns;
        if (error_ns > highest) highest = error_ns;
        if (error_ns < 0) error_ns = -error_ns;
        checked_count++;
        if (error_ns > 5.2 + env.model.ns_per_cycle)
          tb_error($sformatf(
                   "port %0d lane %0d: arrival %0d ns, start character at %.1f ns",
                   port,
                   frame.start_lane,
                   arrival,
                   expected_ns
                   ));
      end
      #(real'(round) * 1000000.0);
    end
    results = $sformatf(
        "%0d stamps, error %.2f to %.2f ns (bound 5.2 ns plus one core cycle of calibration)",
        checked_count,
        lowest,
        highest
    );
    finish_and_check('{100, 101, 102, 103, 104, 105, 106, 107});
  endtask

  // all eight ports at line rate with frames of one length, in three permutations
  task run_line_rate(int length);
    int shifts[3] = '{1, 3, 6};
    int frames_per_port;
    int frames = 0;
    int lost = 0;
    real offered_min = 1.0e9;
    real achieved_min = 1.0e9;
    real total_min = 1.0e9;
    string rates = "";
    if (!$value$plusargs("FRAMES=%d", frames_per_port)) frames_per_port = 400;

    // receive clocks up to 87.5 ppm slower than the transmit clock
    foreach (rx_vif[port]) rx_vif[port].period = 6400.0 * (1.0 + 12.5e-6 * port);
    add_port_streams();
    foreach (shifts[s]) begin
      real total = 0.0;
      foreach (env.monitors[port]) env.monitors[port].reset_window();
      for (int port = 0; port < 8; port++) begin
        env.drivers[port].first_start = 0.0;
        for (int i = 0; i < frames_per_port; i++)
        env.drivers[port].send(env.make_frame(stream_mac(100 + (port + shifts[s]) % 8), port, length
                               ));
        frames += frames_per_port;
      end
      env.drain(real'(frames_per_port) * 200000.0 + 20000000.0, 3000000.0);

      // every egress keeps pace with its source, start to start
      rates = {rates, $sformatf("; shift %0d:", shifts[s])};
      for (int port = 0; port < 8; port++) begin
        int  egress = (port + shifts[s]) % 8;
        real seconds = (env.drivers[port].last_start - env.drivers[port].first_start) * 1.0e-12;
        real offered = seconds > 0.0 ? real'(frames_per_port - 1) / seconds * 1.0e-6 : 0.0;
        real achieved = env.monitors[egress].window_mfps();
        if (env.monitors[egress].window_frames != frames_per_port)
          tb_error($sformatf(
                   "port %0d sent %0d good frames of %0d",
                   egress,
                   env.monitors[egress].window_frames,
                   frames_per_port
                   ));
        if (achieved < offered * 0.998)
          tb_error(
              $sformatf(
              "port %0d sent %.3f Mframes/s, its source offered %.3f", egress, achieved, offered));
        if (offered < offered_min) offered_min = offered;
        if (achieved < achieved_min) achieved_min = achieved;
        total += achieved;
        rates = {rates, $sformatf(" %.3f", achieved)};
      end
      if (total < total_min) total_min = total;
    end
    finish_and_check('{100, 101, 102, 103, 104, 105, 106, 107});
    foreach (env.model.expects[i]) if (env.model.expects[i].delivered == 0) lost++;
    results = $sformatf(
        {
          "%0d-byte frames (%0d stored), %0d per port in each of 3 permutations, %0d frames, ",
          "lost %0d, offered at least %.3f Mframes/s per port, egress Mframes/s per port 0..7%s, ",
          "total at least %.2f Mframes/s"
        },
        length + 4,
        length,
        frames_per_port,
        frames,
        lost,
        offered_min,
        rates,
        total_min
    );
    check_link_errors();
  endtask

  // several sources multicast to all nine destinations, every egress at about 92% load
  task run_multicast_all();
    int sources[4] = '{0, 3, 5, 6};
    int per_source;
    int frames = 0;
    int copies = 0;
    bit [31:0] idle_free;
    bit [31:0] busy_free = 0;
    bit [31:0] free_cells;
    bit [31:0] lost_cells;
    realtime started;
    if (!$value$plusargs("FRAMES=%d", per_source)) per_source = 40;
    env.bus.read(RegFreeCells, idle_free);
    env.api.add_stream(stream_mac(140), 12'd1, 140, 2, 9'h1ff);
    env.api.add_stream(stream_mac(141), 12'd1, 141, ClassRc0, 9'h1ff, 1'b0, 3'd0, 0, 1000000);
    env.api.add_stream(stream_mac(142), 12'd300, 142, 0, 9'h1ff, 1'b1, 3'd4);
    env.host_monitor.ready_percent = 70;

    // four links at 21% of line rate each, paced by wire bytes
    started = $realtime;
    foreach (sources[s]) begin
      realtime when = $realtime + 1000000.0;
      for (int i = 0; i < per_source; i++) begin
        int pick = $urandom_range(2);
        int length = 60 + $urandom_range(1458);
        hg_frame frame;
        if (pick == 2)
          frame = env.make_frame(stream_mac(142), sources[s], length, 300, -1, 16'h8100, 3'd1);
        else frame = env.make_frame(stream_mac(140 + pick), sources[s], length);
        frame.not_before = when;
        env.drivers[sources[s]].send(frame);
        when += real'(length + 24) * 800.0 / 0.21;
        frames++;
      end
    end

    // the host adds 8%
    #(1000000.0);
    for (int i = 0; i < per_source / 2; i++) begin
      int length = 60 + $urandom_range(1458);
      env.host_driver.send(env.make_frame(stream_mac(140 + i % 2), HostPort, length));
      frames++;
      if (i == per_source / 4) env.bus.read(RegFreeCells, busy_free);
      #(real'(length + 24) * 800.0 / 0.08);
    end
    env.drain(400000000.0);
    foreach (env.model.expects[i]) copies += $countones(env.model.expects[i].delivered);
    finish_and_check('{140, 141, 142});
    env.bus.read(RegFreeCells, free_cells);
    env.bus.read(RegLostCells, lost_cells);
    if (free_cells != idle_free)
      tb_error($sformatf("FREE_CELLS %0d after the traffic, %0d before", free_cells, idle_free));
    if (lost_cells != 0) tb_error($sformatf("LOST_CELLS %0d", lost_cells));
    if (busy_free >= idle_free) tb_error("FREE_CELLS did not fall while frames were queued");
    results = $sformatf(
        {
          "%0d frames from 4 links and the host to all 9 destinations over %.0f us, ",
          "%0d copies checked, free cells %0d idle, %0d in mid-traffic, %0d after"
        },
        frames,
        ($realtime - started) * 1.0e-6,
        copies,
        idle_free,
        busy_free,
        free_cells
    );
    check_link_errors();
  endtask

  // RC0, RC1, BE5 to BE2 by strict priority, then BE1 and BE0 in one deficit round robin level
  function int priority_level(int class_code);
    if (class_code >= ClassRc0) return class_code - ClassRc0;
    if (class_code >= 2) return 7 - class_code;
    return 6;
  endfunction

  // a frame must not leave while a frame of a higher level had been queued before the start
  // of the frame sent ahead of it; returns the number of departures that had such a choice
  function int check_priority(int port, realtime admission_bound, output int violations);
    hg_expect order[$] = env.model.departures[port];
    realtime starts[$] = env.model.departure_starts[port];
    int choices = 0;
    violations = 0;
    if ($test$plusargs("TRACE_DEPARTURES"))
      foreach (order[j])
      $display(
          "departure %0d: class %0d len %0d from port %0d, queued %.1f ns, start %.1f ns",
          j,
          order[j].queue,
          order[j].length,
          order[j].ingress,
          order[j].queued_at * 1.0e-3,
          starts[j] * 1.0e-3
      );
    for (int j = 1; j < order.size(); j++) begin
      int level = priority_level(order[j].queue);
      bit other_level = 1'b0;
      for (int k = j + 1; k < order.size(); k++) begin
        if (order[k].queued_at + admission_bound > starts[j-1]) continue;
        if (priority_level(order[k].queue) != level) other_level = 1'b1;
        if (priority_level(order[k].queue) < level) begin
          violations++;
          if (violations <= 5)
            tb_error($sformatf(
                     {
                       "port %0d: class %0d frame left at %.1f ns (previous start %.1f ns) ahead of ",
                       "a class %0d frame queued at %.1f ns"
                     },
                     port,
                     order[j].queue,
                     starts[j] * 1.0e-3,
                     starts[j-1] * 1.0e-3,
                     order[k].queue,
                     order[k].queued_at * 1.0e-3
                     ));
          break;
        end
      end
      if (other_level) choices++;
    end
    return choices;
  endfunction

  // while both queues stay backlogged, each complete visit leaves a queue's byte count within
  // one maximum frame of its visits times its quantum
  function void check_drr(int port, int quantum[2], int max_frame, realtime admission_bound,
                          output int visits[2], output longint unsigned bytes[2]);
    hg_expect order[$] = env.model.departures[port];
    realtime starts[$] = env.model.departure_starts[port];
    int counted[2] = '{0, 0};
    longint unsigned sent[2] = '{0, 0};
    int first_seen[2] = '{-1, -1};
    int last_seen[2] = '{-1, -1};
    int start_index;
    int stop_index;
    visits = '{0, 0};
    bytes  = '{0, 0};
    foreach (order[j]) begin
      int queue = order[j].queue;
      if (queue > 1) continue;
      if (first_seen[queue] < 0) first_seen[queue] = j;
      last_seen[queue] = j;
    end
    if (first_seen[0] < 0 || first_seen[1] < 0) begin
      tb_error("deficit round robin: a class never left");
      return;
    end

    // skip the visit running when the second queue filled and the one cut by the first to empty
    start_index = first_seen[0] > first_seen[1] ? first_seen[0] : first_seen[1];
    while (start_index < order.size() && order[start_index].queue == order[start_index-1].queue)
    start_index++;
    stop_index = last_seen[0] < last_seen[1] ? last_seen[0] : last_seen[1];
    while (stop_index > start_index && order[stop_index-1].queue == order[stop_index].queue)
    stop_index--;

    for (int j = start_index; j < stop_index;) begin
      int queue = order[j].queue;
      int next = -1;
      bit backlogged = 1'b1;
      longint deviation;
      while (j < stop_index && order[j].queue == queue) begin
        bytes[queue] += order[j].out_bytes.size();
        sent[queue] += order[j].out_bytes.size();
        if (j > 0 && order[j-1].queue == queue && order[j].queued_at + admission_bound > starts[j-1])
          backlogged = 1'b0;
        j++;
      end
      counted[queue]++;

      // Each frame is chosen after the start of the frame before it. A queue whose next frame
      // was not surely queued by then may have become empty and lost its deficit, so only
      // the upper bound applies to this visit and the count starts again after it.
      for (int k = j; k < order.size(); k++) begin
        if (order[k].queue == queue) begin
          next = k;
          break;
        end
      end
      if (next < 0 || order[next].queued_at + admission_bound > starts[j-1]) backlogged = 1'b0;
      deviation = longint'(sent[queue]) - longint'(counted[queue]) * quantum[queue];
      if (deviation > max_frame || (backlogged && deviation < -max_frame))
        tb_error($sformatf(
                 "deficit round robin: BE%0d sent %0d bytes in %0d visits of quantum %0d",
                 queue,
                 sent[queue],
                 counted[queue],
                 quantum[queue]
                 ));
      if (backlogged) begin
        visits[queue]++;
      end else begin
        sent[queue] = 0;
        counted[queue] = 0;
      end
    end
    if (visits[0] < 4 || visits[1] < 4)
      tb_error($sformatf(
               "deficit round robin: only %0d and %0d visits while both queues were full",
               visits[0],
               visits[1]
               ));
  endfunction

  task run_class_order();
    int quantum[2] = '{1000, 3000};
    int visits[2];
    longint unsigned bytes[2];
    int choices;
    int violations;
    int strict_frames;
    int classes[8] = '{default: 0};
    int streams[$];
    for (int class_code = 0; class_code < 8; class_code++) begin
      env.api.add_stream(stream_mac(120 + class_code), 12'd1, 120 + class_code, class_code, 9'h080,
                         1'b0, 3'd0, 0, 1000000);
      streams.push_back(120 + class_code);
    end
    env.model.record_departures = 1'b1;

    // six ports send every class at once into port 7, so each queue builds a backlog
    for (int port = 0; port < 6; port++) begin
      for (int i = 0; i < 24; i++) begin
        int class_code = $urandom_range(7);
        env.drivers[port].send(env.make_frame(
                               stream_mac(120 + class_code), port, 60 + $urandom_range(1440)));
        classes[class_code]++;
      end
    end
    env.drain(400000000.0);
    strict_frames = env.model.departures[7].size();

    // a frame counts as queued 400 ns after its last byte, which covers the receive FIFO
    // crossing and admission
    choices = check_priority(7, 400000.0, violations);
    if (choices < strict_frames / 2)
      tb_error($sformatf(
               "only %0d of %0d departures had a choice of classes", choices, strict_frames));

    // BE1 and BE0 alone, three ports each, with quanta in the ratio 3 to 1
    env.bus.write(reg_drr_quantum(7), {16'(quantum[1]), 16'(quantum[0])});
    env.model.departures[7].delete();
    env.model.departure_starts[7].delete();
    for (int port = 0; port < 6; port++)
      for (int i = 0; i < 40; i++)
        env.drivers[port].send(
            env.make_frame(stream_mac(120 + (port < 3 ? 1 : 0)), port, 60 + $urandom_range(940)));
    env.drain(400000000.0);
    check_drr(7, quantum, 1000, 400000.0, visits, bytes);
    finish_and_check(streams);
    results = $sformatf(
        {
          "strict phase %0d frames (per class 0..7: %0d %0d %0d %0d %0d %0d %0d %0d), ",
          "%0d departures with a choice, %0d violations; DRR phase 240 frames, quanta %0d/%0d, ",
          "%0d/%0d visits while both full, %0d/%0d bytes (ratio %.3f)"
        },
        strict_frames,
        classes[0],
        classes[1],
        classes[2],
        classes[3],
        classes[4],
        classes[5],
        classes[6],
        classes[7],
        choices,
        violations,
        quantum[1],
        quantum[0],
        visits[1],
        visits[0],
        bytes[1],
        bytes[0],
        bytes[0] == 0 ? 0.0 : real'(bytes[1]) / real'(bytes[0])
    );
  endtask

  // rewrite one stream's record while it runs, with either record allowed around the change
  task change_record(int stream, hg_stream_rec_t old_record, hg_stream_rec_t new_record);
    env.model.either_stream = stream;
    env.model.either_old = old_record;
    env.model.either_new = new_record;
    env.model.either_until = 1.0e30;
    #(2000000.0);
  endtask

  task settle_record();
    env.model.either_until = $realtime + 1000000.0;
  endtask

  task run_stream_rewrite();
    hg_stream_rec_t records[4];
    hg_stream_rec_t steady = '{default: 0};
    hg_stream_rec_t readback;
    int sources[3] = '{0, 1, 2};
    int taken[5] = '{default: 0};
    int code;
    int stream;
    bit [31:0] value;
    realtime started;

    // the changing stream 160 (tagged, VID 160) and stream 161 beside it
    foreach (records[r]) records[r] = '{default: 0};
    records[0] = '{valid: 1, class_code: 1, port_mask: 9'h010, max_len: 9216, default: 0};
    records[1] = '{
        valid: 1,
        class_code: 4,
        port_mask: 9'h160,
        pcp_rewrite: 1,
        pcp: 6,
        max_len: 9216,
        default: 0
    };
    records[2] = '{
        valid: 1,
        class_code: 2,
        port_mask: 9'h089,
        pcp_rewrite: 1,
        pcp: 3,
        max_len: 9216,
        default: 0
    };
    records[3] = records[2];
    records[3].valid = 1'b0;
    steady = '{valid: 1, class_code: 0, port_mask: 9'h004, max_len: 9216, default: 0};
    for (int bank = 0; bank < 2; bank++) begin
      env.api.write_stream(bank, 160, records[0], code);
      env.api.write_stream(bank, 161, steady, code);
    end
    env.api.insert_key(stream_mac(160), 12'd160, 160, code);
    env.api.insert_key(stream_mac(161), 12'd1, 161, code);
    env.bus.write(RegIrqStatus, 32'hffff_ffff);

    // three ports at 30% on stream 160 and one on stream 161, for about 90 us
    started = $realtime;
    for (int source = 0; source < 4; source++) begin
      realtime when = $realtime + 1000000.0;
      while (when < started + 90000000.0) begin
        int length = 64 + $urandom_range(536);
        hg_frame frame;
        if (source < 3)
          frame = env.make_frame(stream_mac(160), source, length, 160, -1, 16'h8100, 3'(source));
        else frame = env.make_frame(stream_mac(161), source, length);
        frame.not_before = when;
        env.drivers[source].send(frame);
        when += real'(length + 24) * 800.0 / 0.3;
      end
    end

    // active bank written while the schedule is stopped
    #(15000000.0);
    change_record(160, records[0], records[1]);
    env.api.write_stream(0, 160, records[1], code);
    if (code != TblOk) tb_error($sformatf("STREAM_WRITE to the active bank: status %0d", code));
    settle_record();

    // schedule started on the validated bank 0: the shadow bank takes the next
    // record, the active bank refuses it
    #(13000000.0);
    env.bus.write(RegSchedCommand, 32'(SchedValidate));
    for (int poll = 0; poll < 20000; poll++) begin
      env.bus.read(RegSchedStatus, value);
      if (!value[0]) break;
    end
    env.bus.read(RegValidateResult, value);
    if (value[31] != 1'b1 || value[3:0] != 4'd0)
      tb_error($sformatf("validation of bank 0: VALIDATE_RESULT 0x%08x", value));
    env.bus.write(RegControl, 32'h4);
    env.bus.read(RegSchedResult, value);
    if (value[3:0] != SchedResultStarted)
      tb_error($sformatf("schedule start: SCHED_RESULT %0d", value[3:0]));
    env.api.write_stream(1, 160, records[2], code);
    if (code != TblOk) tb_error($sformatf("STREAM_WRITE to the shadow bank: status %0d", code));
    env.api.write_stream(0, 160, records[3], code);
    if (code != TblLocked)
      tb_error($sformatf("STREAM_WRITE to the locked active bank: status %0d", code));
    env.bus.read(RegTblStatus, value);
    if (value[27:16] != 160)
      tb_error($sformatf("TBL_STATUS stream %0d after LOCKED, expected 160", value[27:16]));
    env.bus.read(RegIrqStatus, value);
    if (!value[11]) tb_error("WRITE_REFUSED not set by a locked STREAM_WRITE");
    env.api.read_stream(0, 160, readback, code);
    if (code != TblOk || readback != records[1])
      tb_error($sformatf(
               "active bank record changed by a locked write (mask 0x%03x)", readback.port_mask));

    // stopping the schedule and selecting bank 1 in one write
    #(15000000.0);
    change_record(160, records[1], records[2]);
    env.bus.write(RegControl, 32'h2);
    env.model.active_bank = 1;
    settle_record();
    env.bus.read(RegControl, value);
    if (value != 32'h2) tb_error($sformatf("CONTROL reads 0x%08x, expected 0x2", value));

    // the stream is invalidated in the now active bank
    #(15000000.0);
    change_record(160, records[2], records[3]);
    env.api.write_stream(1, 160, records[3], code);
    if (code != TblOk)
      tb_error($sformatf("STREAM_WRITE invalidating the stream: status %0d", code));
    settle_record();
    finish_and_check('{160, 161});

    // which record each frame of stream 160 saw
    foreach (env.model.expects[i]) begin
      hg_expect outcome = env.model.resolve(env.model.expects[i]);
      if (outcome.stream != 160) continue;
      if (outcome.final_reason == ReasonStreamInvalid) taken[3]++;
      else if (outcome.delivered[4]) taken[0]++;
      else if (outcome.delivered[HostPort]) taken[1]++;
      else if (outcome.delivered[7]) taken[2]++;
      else taken[4]++;
    end
    foreach (taken[r])
      if (r < 4 && taken[r] == 0) tb_error($sformatf("no frame of stream 160 saw record %0d", r));
    results = $sformatf(
        {
          "stream 160: %0d frames under the first record, %0d after the active-bank write, ",
          "%0d after the bank switch, %0d dropped as STREAM_INVALID, %0d other; ",
          "%0d frames in all over %.0f us"
        },
        taken[0],
        taken[1],
        taken[2],
        taken[3],
        taken[4],
        env.model.expects.size(),
        ($realtime - started) * 1.0e-6
    );
  endtask

  task run_queue_ecc();
    bit [31:0] idle_free;
    bit [31:0] value;
    bit [31:0] free_cells;
    bit [31:0] lost_cells;
    bit [31:0] share;
    int port_cells[4] = '{0, 0, 0, 0};
    int share_limit;
    int discarded = 0;
    int discarded_cells = 0;
    int rounds = 0;
    int recovered = 0;
    env.bus.read(RegFreeCells, idle_free);

    // a BE0 share of 64 cells for ingress port 0, so a few discards would use it up
    env.api.set_share(0, 0, 4, 60);
    env.bus.read(reg_share(0, 0), share);
    share_limit = int'(share[13:0]) + int'(share[29:16]);
    env.api.add_stream(stream_mac(170), 12'd1, 170, 0, 9'h080);
    env.api.add_stream(stream_mac(171), 12'd1, 171, 3, 9'h080);
    env.api.add_stream(stream_mac(172), 12'd1, 172, 0, 9'h040);
    env.bus.write(RegIrqEnable, 32'h0000_1388);

    // one single-bit round, then double-bit rounds until the cells discarded from
    // ingress port 0 exceed its BE0 share, which a discard that kept the charge
    // would have used up
    for (int round = 0; round == 0 || port_cells[0] <= share_limit; round++) begin
      bit double_bit = round > 0;
      int first = env.model.expects.size();
      int polls = 0;
      int round_frames = 0;
      int round_cells = 0;
      realtime first_discard = 1.0e30;
      realtime last_discard = 0.0;
      if (round == 16) begin
        tb_error($sformatf("ingress port 0 lost only %0d cells in 15 discards", port_cells[0]));
        break;
      end
      rounds++;

      // three ports into one queue of port 7, so the queue has a backlog when the arm is set,
      // and port 0 behind the armed link with under 64 cells queued
      env.model.discard_allowed = double_bit;
      for (int i = 0; i < 12; i++) begin
        for (int port = 1; port < 4; port++)
          env.drivers[port].send(env.make_frame(stream_mac(170), port, 200 + $urandom_range(1300)));
      end
      for (int i = 0; i < 6; i++) begin
        hg_frame frame = env.make_frame(stream_mac(170), 0, 500);
        frame.not_before = $realtime + 5000000.0;
        env.drivers[0].send(frame);
      end
      #(4000000.0);
      env.bus.write(RegEccInject, 32'(double_bit << 8));
      env.bus.write(RegEccInject, 32'(double_bit << 8) | 32'h8);
      do begin
        env.bus.read(RegEccInject, value);
        polls++;
      end while (value[3] && polls < 2000);
      if (value[3]) tb_error("queue link injection still armed while the queue was filling");
      env.drain(400000000.0);
      env.model.discard_allowed = 1'b0;

      // later frames on the same queue, on another queue of the port and on another port
      for (int i = 0; i < 8; i++) begin
        env.drivers[4].send(env.make_frame(stream_mac(170), 4, 100 + 50 * i));
        env.drivers[5].send(env.make_frame(stream_mac(171), 5, 100 + 50 * i));
        env.drivers[6].send(env.make_frame(stream_mac(172), 6, 100 + 50 * i));
      end
      env.drain(400000000.0);

      // the discarded copies, which must be one run of the queue
      for (int i = first; i < env.model.expects.size(); i++) begin
        hg_expect outcome = env.model.expects[i];
        if (outcome.discard_allowed && outcome.delivered == 0) begin
          int cells = (outcome.length + 63) / 64;
          round_frames++;
          round_cells += cells;
          port_cells[outcome.ingress] += cells;
          if (outcome.queued_at < first_discard) first_discard = outcome.queued_at;
          if (outcome.queued_at > last_discard) last_discard = outcome.queued_at;
        end
      end
      discarded += round_frames;
      discarded_cells += round_cells;
      for (int i = first; i < env.model.expects.size(); i++) begin
        hg_expect outcome = env.model.expects[i];
        if (outcome.discard_allowed && outcome.delivered != 0
            && outcome.queued_at > first_discard + 100000.0
            && outcome.queued_at < last_discard - 100000.0)
          tb_error($sformatf("%s left between discarded frames", outcome.frame.describe()));
      end
      if (double_bit && round_frames == 0)
        tb_error($sformatf("round %0d: no frame discarded after a double-bit queue link error",
                           round));

      // logs of the queue link RAM, each double-bit error one discard of port 7
      env.bus.read(reg_ecc(3, double_bit ? 1 : 0), value);
      if (double_bit ? value != 1 : value == 0)
        tb_error($sformatf(
                 "queue link %s count %0d", double_bit ? "uncorrectable" : "correctable", value));
      env.bus.read(reg_ecc(3, double_bit ? 0 : 1), value);
      if (value != 0)
        tb_error($sformatf(
                 "queue link %s count %0d", double_bit ? "correctable" : "uncorrectable", value));
      for (int word = 2; word < 4; word++) begin
        env.bus.read(reg_ecc(3, word), value);
        if (!value[31] || value[30] != double_bit || (double_bit && value[17:13] != 5'd7))
          tb_error($sformatf("queue link ECC_%s 0x%08x", word == 2 ? "FIRST" : "LAST", value));
      end

      // interrupts and cells
      env.bus.read(RegIrqStatus, value);
      if (!value[12] || (double_bit ? !value[3] || !value[9] || value[8] != (round_cells != 0)
                         : !value[7] || value[9] || value[8]))
        tb_error($sformatf(
                 "IRQ_STATUS 0x%08x after a %s-bit queue link error",
                 value,
                 double_bit ? "double" : "single"
                 ));
      if (!env.ctrl_irq()) tb_error("irq_o low with queue link events enabled and set");
      env.bus.read(RegLostCells, lost_cells);
      env.bus.read(RegFreeCells, free_cells);
      if (lost_cells != discarded_cells)
        tb_error($sformatf(
                 "LOST_CELLS %0d after %0d discarded frames of %0d cells",
                 lost_cells,
                 discarded,
                 discarded_cells
                 ));
      if (free_cells + discarded_cells != idle_free)
        tb_error($sformatf(
                 "FREE_CELLS %0d, the %0d discarded frames held %0d cells, %0d free before",
                 free_cells,
                 discarded,
                 discarded_cells,
                 idle_free
                 ));
      env.bus.write(RegEccClear, 32'h8);
      env.bus.write(RegIrqStatus, 32'hffff_ffff);
    end

    // ingress port 0 still forwards BE0
    for (int i = 0; i < 16; i++) env.drivers[0].send(env.make_frame(stream_mac(170), 0, 1500));
    env.drain(400000000.0);
    finish_and_check('{170, 171, 172});

    // Recovery: sources stopped and every frame sent, then a core reset. The
    // specified wait of a cluster cycle and 1 ms would take minutes to
    // simulate, so the drain above, which saw every stored frame leave, and
    // the cell counts stand in for it.
    env.bus.read(RegLostCells, lost_cells);
    env.bus.read(RegFreeCells, free_cells);
    if (free_cells + lost_cells != 8192)
      tb_error($sformatf("cells still in use before the reset: FREE_CELLS %0d, LOST_CELLS %0d",
                         free_cells, lost_cells));
    ctrl_vif.rst_core_n = 1'b0;
    repeat (20) @(posedge ctrl_vif.clk_core);
    @(negedge ctrl_vif.clk_core);
    ctrl_vif.rst_core_n = 1'b1;
    env.api.wait_ready();
    env.api.calibrate_time();
    env.model.forget_all();
    env.model.reset_config();
    env.bus.read(RegLostCells, lost_cells);
    env.bus.read(RegFreeCells, free_cells);
    if (lost_cells != 0 || free_cells != 8192)
      tb_error($sformatf("after the core reset LOST_CELLS %0d, FREE_CELLS %0d", lost_cells,
                         free_cells));
    env.api.add_stream(stream_mac(170), 12'd1, 170, 0, 9'h080);
    for (int port = 0; port < 4; port++)
    for (int i = 0; i < 8; i++) begin
      env.drivers[port].send(env.make_frame(stream_mac(170), port, 200 + $urandom_range(1300)));
      recovered++;
    end
    env.drain(400000000.0);
    finish_and_check('{170});
    env.bus.read(RegFreeCells, free_cells);
    if (free_cells != 8192) tb_error($sformatf("FREE_CELLS %0d after recovery", free_cells));
    results = $sformatf(
        {
          "one single-bit round corrected, %0d double-bit rounds of %0d frames discarded %0d ",
          "frames and lost %0d cells (%0d from ingress port 0, BE0 share %0d), port 0 ",
          "forwarded 16 BE0 frames after them, after the core reset LOST_CELLS 0, FREE_CELLS ",
          "8192, %0d frames forwarded"
        },
        rounds - 1,
        42,
        discarded,
        discarded_cells,
        port_cells[0],
        share_limit,
        recovered
    );
  endtask

  task arm_queue_link_error();
    bit [31:0] value;
    int polls = 0;
    env.bus.write(RegEccInject, 32'h100);
    env.bus.write(RegEccInject, 32'h108);
    do begin
      env.bus.read(RegEccInject, value);
      polls++;
    end while (value[3] && polls < 2000);
    if (value[3]) tb_error("queue link injection still armed while the backlog was filling");
  endtask

  // multicast frames of stream 190 from port 4, ready to leave at the given time
  task send_multicast_burst(realtime at);
    int lengths[6] = '{64, 65, 128, 500, 960, 1000};
    foreach (lengths[i]) begin
      hg_frame frame = env.make_frame(stream_mac(190), 4, lengths[i]);
      frame.not_before = at;
      env.drivers[4].send(frame);
    end
  endtask

  // one double-bit error in the BE0 queue of the target, behind a unicast backlog from ports 0 to 2
  task queue_multicast_round(int target, inout int port4_cells, output string summary);
    int first = env.model.expects.size();
    int lost_before = env.model.lost_cells();
    env.model.discard_allowed = 1'b1;
    env.model.discard_ports = 9'(1 << target);
    for (int i = 0; i < 12; i++)
    for (int port = 0; port < 3; port++)
      env.drivers[port].send(env.make_frame(stream_mac(180 + target), port,
                                            200 + $urandom_range(1300)));
    send_multicast_burst($realtime + 5000000.0);
    #(4000000.0);
    arm_queue_link_error();
    check_discard_round(9'(1 << target), first, lost_before, port4_cells, summary);
  endtask

  // Two errors, so the multicast frames lose their copies in two queues. Host
  // frames fill port 7 far ahead of the first error, then ports 0 to 2 fill
  // port 5 for the second, and the multicast frames come while both broken
  // links are still queued. Each error is armed while only its port's queue
  // is written.
  task queue_double_fault_round(inout int port4_cells, output string summary);
    int first = env.model.expects.size();
    int lost_before = env.model.lost_cells();
    realtime start = $realtime;
    env.model.discard_allowed = 1'b1;
    env.model.discard_ports = 9'h0a0;
    for (int i = 0; i < 20; i++) env.host_driver.send(env.make_frame(stream_mac(187), HostPort, 1500));
    for (int i = 0; i < 12; i++)
    for (int port = 0; port < 3; port++) begin
      hg_frame frame = env.make_frame(stream_mac(185), port, 200 + $urandom_range(1300));
      frame.not_before = start + 8000000.0;
      env.drivers[port].send(frame);
    end
    send_multicast_burst(start + 12000000.0);
    #(5500000.0);
    arm_queue_link_error();
    if ($realtime < start + 11000000.0) #(start + 11000000.0 - $realtime);
    arm_queue_link_error();
    check_discard_round(9'h0a0, first, lost_before, port4_cells, summary);
  endtask

  // after a round: each target's discarded copies are one run of its queue, the other copies
  // are sent, and the log, interrupts, counters and cells agree with the model
  task check_discard_round(bit [8:0] targets, int first, int lost_before, inout int port4_cells,
                           output string summary);
    bit [31:0] value;
    bit [31:0] lost_cells;
    bit [31:0] free_cells;
    bit [17:0] log_address[2];
    int unicast_discards = 0;
    int multicast_discards = 0;
    int multicast_all_targets = 0;
    int multicast_cells = 0;
    int mismatches;

    env.drain(400000000.0);
    env.model.discard_allowed = 1'b0;
    env.model.discard_ports = 9'h1ff;
    env.api.check_counters('{183, 185, 187, 190}, mismatches);

    for (int i = first; i < env.model.expects.size(); i++) begin
      hg_expect outcome = env.model.expects[i];
      if (outcome.discarded == 0) continue;
      if (outcome.mask == 9'h0a8) begin
        multicast_discards++;
        multicast_cells += outcome.cells();
        if (outcome.discarded == targets) multicast_all_targets++;
        if (outcome.delivered != (9'h0a8 & ~outcome.discarded))
          tb_error($sformatf("%s sent on ports 0x%03x, discarded on 0x%03x",
                             outcome.frame.describe(), outcome.delivered, outcome.discarded));
      end else unicast_discards++;
    end
    for (int port = 0; port < AllPorts; port++) begin
      realtime first_discard = 1.0e30;
      realtime last_discard = 0.0;
      int discards = 0;
      if (!targets[port]) continue;
      for (int i = first; i < env.model.expects.size(); i++) begin
        hg_expect outcome = env.model.expects[i];
        if (!outcome.discarded[port]) continue;
        discards++;
        if (outcome.queued_at < first_discard) first_discard = outcome.queued_at;
        if (outcome.queued_at > last_discard) last_discard = outcome.queued_at;
      end
      for (int i = first; i < env.model.expects.size(); i++) begin
        hg_expect outcome = env.model.expects[i];
        if (outcome.delivered[port] && outcome.queued_at > first_discard + 100000.0
            && outcome.queued_at < last_discard - 100000.0)
          tb_error($sformatf("%s left port %0d between discarded frames",
                             outcome.frame.describe(), port));
      end
      if (discards == 0)
        tb_error($sformatf("port %0d: nothing discarded after a double-bit queue link error",
                           port));
    end
    if (multicast_all_targets == 0)
      tb_error($sformatf("no multicast copy behind the broken links of ports 0x%03x", targets));
    port4_cells += multicast_cells;

    // the queue link log: one uncorrectable error for each target
    env.bus.read(reg_ecc(3, 1), value);
    if (value != 32'($countones(targets)))
      tb_error($sformatf("ports 0x%03x: queue link uncorrectable count %0d", targets, value));
    env.bus.read(reg_ecc(3, 0), value);
    if (value != 0)
      tb_error($sformatf("ports 0x%03x: queue link correctable count %0d", targets, value));
    for (int word = 2; word < 4; word++) begin
      env.bus.read(reg_ecc(3, word), value);
      log_address[word-2] = value[17:0];
      if (!value[31] || !value[30] || value[17:13] > 5'd8 || !targets[value[16:13]])
        tb_error($sformatf("ports 0x%03x: queue link ECC_%s 0x%08x", targets,
                           word == 2 ? "FIRST" : "LAST", value));
    end
    if ($countones(targets) > 1 && log_address[0][17:13] == log_address[1][17:13])
      tb_error($sformatf("ECC_FIRST and ECC_LAST both name port %0d", log_address[0][17:13]));

    // interrupts and cells
    env.bus.read(RegIrqStatus, value);
    if (!value[12] || !value[3] || !value[9] || value[7]
        || value[8] != (env.model.lost_cells() != lost_before))
      tb_error($sformatf("ports 0x%03x: IRQ_STATUS 0x%08x after double-bit queue link errors",
                         targets, value));
    if (!env.ctrl_irq()) tb_error("irq_o low with queue link events enabled and set");
    env.bus.read(RegLostCells, lost_cells);
    env.bus.read(RegFreeCells, free_cells);
    if (lost_cells != 32'(env.model.lost_cells()))
      tb_error($sformatf("ports 0x%03x: LOST_CELLS %0d, expected %0d", targets, lost_cells,
                         env.model.lost_cells()));
    if (free_cells != 32'(BufferCells - env.model.lost_cells()))
      tb_error($sformatf("ports 0x%03x: FREE_CELLS %0d, expected %0d", targets, free_cells,
                         BufferCells - env.model.lost_cells()));
    env.bus.write(RegEccClear, 32'h8);
    env.bus.write(RegIrqStatus, 32'hffff_ffff);
    summary = $sformatf(
        "ports 0x%03x discarded %0d unicast and %0d multicast frames (%0d cells), LOST_CELLS %0d",
        targets,
        unicast_discards,
        multicast_discards,
        multicast_cells,
        lost_cells
    );
  endtask

  task setup_queue_multicast(output int share_limit);
    bit [31:0] lost_cells;
    bit [31:0] free_cells;
    bit [31:0] share;
    env.bus.read(RegFreeCells, free_cells);
    env.bus.read(RegLostCells, lost_cells);
    if (free_cells != BufferCells || lost_cells != 0)
      tb_error($sformatf("idle FREE_CELLS %0d, LOST_CELLS %0d", free_cells, lost_cells));
    env.api.set_share(4, 0, 4, 60);
    env.bus.read(reg_share(4, 0), share);
    share_limit = int'(share[13:0]) + int'(share[29:16]);
    for (int port = 3; port < 8; port += 2)
      env.api.add_stream(stream_mac(180 + port), 12'd1, 180 + port, 0, 9'(1 << port));
    env.api.add_stream(stream_mac(190), 12'd1, 190, 0, 9'h0a8);
    env.api.add_stream(stream_mac(191), 12'd1, 191, 3, 9'h1a8);
    env.bus.write(RegIrqEnable, 32'h0000_1388);
    env.bus.write(RegEccClear, 32'hf);
    env.bus.write(RegIrqStatus, 32'hffff_ffff);
  endtask

  // port 4 alone within its BE0 share, then unicast and multicast together at the default share
  task queue_later_traffic(output int frames, output string summary);
    bit [31:0] value;
    bit [31:0] lost_cells;
    bit [31:0] free_cells;
    frames = 0;
    for (int i = 0; i < 16; i++) env.drivers[4].send(env.make_frame(stream_mac(190), 4, 1500));
    env.drain(400000000.0);
    frames += 16;

    env.api.set_share(4, 0, 4, 512);
    for (int i = 0; i < 10; i++) begin
      for (int port = 0; port < 3; port++) begin
        env.drivers[port].send(env.make_frame(stream_mac(183 + 2 * ((port + i) % 3)), port,
                                              60 + $urandom_range(1454)));
        frames++;
      end
      env.drivers[4].send(env.make_frame(stream_mac(190), 4, 60 + $urandom_range(1454)));
      env.drivers[6].send(env.make_frame(stream_mac(191), 6, 60 + $urandom_range(1454)));
      env.host_driver.send(env.make_frame(stream_mac(185), HostPort, 60 + $urandom_range(600)));
      frames += 3;
    end
    finish_and_check('{183, 185, 187, 190, 191});

    env.bus.read(RegLostCells, lost_cells);
    env.bus.read(RegFreeCells, free_cells);
    if (lost_cells != 32'(env.model.lost_cells()))
      tb_error($sformatf("LOST_CELLS %0d at the end, expected %0d", lost_cells,
                         env.model.lost_cells()));
    if (free_cells != 32'(BufferCells - env.model.lost_cells()))
      tb_error($sformatf("FREE_CELLS %0d at the end, expected %0d", free_cells,
                         BufferCells - env.model.lost_cells()));
    env.bus.read(RegIrqStatus, value);
    if (value[8] || value[9]) tb_error($sformatf("IRQ_STATUS 0x%08x after the later traffic", value));
    summary = $sformatf("%0d later frames forwarded, LOST_CELLS %0d, FREE_CELLS %0d", frames,
                        lost_cells, free_cells);
  endtask

  // Multicast stream 190 of BE0 goes from port 4 to ports 3, 5 and 7, and a
  // double-bit queue link error is placed in the BE0 queue of port 7, then
  // port 5 and then port 3, the lowest-numbered destination. The BE0 share of
  // ingress port 4 is 64 cells, fewer than its discarded copies hold over the
  // rounds, so a charge that is not returned stops port 4 from forwarding.
  task run_queue_ecc_multicast();
    int targets[3] = '{7, 5, 3};
    int port4_cells = 0;
    int share_limit;
    int frames;
    string summaries[$];
    string later;

    setup_queue_multicast(share_limit);
    foreach (targets[i]) begin
      string summary;
      queue_multicast_round(targets[i], port4_cells, summary);
      summaries.push_back(summary);
    end
    if (port4_cells <= share_limit)
      tb_error($sformatf("ingress port 4 lost only %0d cells, its BE0 share is %0d", port4_cells,
                         share_limit));
    queue_later_traffic(frames, later);
    results = $sformatf("%s; %s; %s; %0d cells of port 4 discarded against a BE0 share of %0d, %s",
                        summaries[0], summaries[1], summaries[2], port4_cells, share_limit, later);
  endtask

  // copies of the same multicast frames discarded in the queues of ports 5 and 7
  task run_queue_ecc_double_fault();
    int port4_cells = 0;
    int share_limit;
    int frames;
    string summary;
    string later;
    setup_queue_multicast(share_limit);
    queue_double_fault_round(port4_cells, summary);
    queue_later_traffic(frames, later);
    results = $sformatf("%s, %s", summary, later);
  endtask

  task run_mac_errors();
    bit [31:0] idle_free;
    bit [31:0] value;
    add_port_streams();
    env.bus.read(RegFreeCells, idle_free);

    // each error alone between good frames, back to back on every port
    for (int port = 0; port < 8; port++) begin
      bit [47:0] mac = stream_mac(100 + (port + 5) % 8);
      for (int kind = 0; kind < 10; kind++) begin
        hg_frame frame;
        env.drivers[port].send(env.make_frame(
                               mac, port, kind % 3 == 0 ? 60 : 60 + $urandom_range(1000)));
        case (kind)
          0: begin
            frame = env.make_frame(mac, port, 300);
            frame.bad_fcs = 1'b1;
          end
          1: frame = env.make_frame(mac, port, 40);
          2: frame = env.make_frame(mac, port, 59);
          3: frame = env.make_frame(mac, port, 9213 + port);
          4: frame = env.make_frame(mac, port, 9400 + 3 * port);
          5: begin
            frame = env.make_frame(mac, port, 500);
            frame.code_error_at = 100 + port;
          end
          6: begin
            frame = env.make_frame(mac, port, 200);
            frame.code_error_at = 30 + port;
            frame.code_char = 8'h07;
          end
          7: begin
            frame = env.make_frame(mac, port, 120);
            frame.bad_preamble = 1'b1;
          end
          8: begin
            frame = env.make_frame(mac, port, 120);
            frame.bad_sfd = 1'b1;
          end
          default: begin
            // a runt of one word that still holds its destination address,
            // so it is looked up and stored before admission drops it
            frame = env.make_frame(mac, port, 60);
            frame.data = frame.data[0:7];
          end
        endcase
        frame.force_lane = (kind + port) % 2 == 0 ? 0 : 4;
        env.drivers[port].send(frame);
      end
      env.drivers[port].send(env.make_frame(mac, port, 9212));
      env.drivers[port].send(env.make_frame(mac, port, 60));
    end

    // the host's bad-frame flag between good host frames
    for (int i = 0; i < 3; i++) begin
      hg_frame frame = env.make_frame(stream_mac(101), HostPort, 60 + 100 * i);
      frame.host_bad = i == 1;
      env.host_driver.send(frame);
    end
    finish_and_check('{100, 101, 102, 103, 104, 105, 106, 107});
    env.bus.read(RegFreeCells, value);
    if (value != idle_free)
      tb_error($sformatf("FREE_CELLS %0d after the errored frames, %0d before", value, idle_free));
    results = $sformatf(
        {
          "per port: %s between good frames, %0d frames in all, forwarded %0d, FCS %0d, ",
          "RUNT %0d, OVERSIZE %0d, CODE %0d, RX_DROPPED %0d"
        },
        "FCS, RUNT 8, 40 and 59, OVERSIZE 9217 to 9224 and 9404 to 9425 wire bytes, CODE /E/ and idle, bad preamble, bad SFD",
        env.model.expects.size(),
        env.model.count_final(
            ReasonForwarded
        ),
        env.model.count_final(
            ReasonFcs
        ),
        env.model.count_final(
            ReasonRunt
        ),
        env.model.count_final(
            ReasonOversize
        ),
        env.model.count_final(
            ReasonCode
        ),
        env.model.count_final(
            ReasonRxDropped
        )
    );
    check_link_errors();
  endtask
endclass

class hg_test_runner;
  static bit reported;

  static task run();
    string   name;
    longint  budget;
    hg_env   env;
    hg_tests tests;
    if (!$value$plusargs("TEST=%s", name)) name = "forwarding";
    if (!$value$plusargs("BUDGET=%d", budget)) budget = 4000000;
    env   = new(name);
    tests = new(env);
    env.start();
    fork
      watchdog(budget, name, tests);
    join_none
    if ($test$plusargs("STOP_ON_ERROR")) begin
      fork
        stop_at_error(name, tests);
      join_none
    end
    env.reset_all();

    case (name)
      "forwarding": tests.run_forwarding();
      "registers": tests.run_registers();
      "buffer_exhaustion": tests.run_buffer_exhaustion();
      "throughput_random": tests.run_throughput(0);
      "throughput_mix": tests.run_throughput(1);
      "host_min_size": tests.run_host_min_size();
      "reset_core": tests.run_reset_core();
      "reset_tx": tests.run_reset_tx();
      "reset_rx": tests.run_reset_rx();
      "ecc_multicast": tests.run_ecc_multicast();
      "table_full": tests.run_table_full();
      "stream_update": tests.run_stream_update();
      "rc_policing": tests.run_rc_policing();
      "be_rate": tests.run_be_rate();
      "be_bucket_rules": tests.run_be_bucket_rules();
      "timestamps": tests.run_timestamps();
      "line_rate_64": tests.run_line_rate(60);
      "line_rate_69": tests.run_line_rate(65);
      "multicast_all": tests.run_multicast_all();
      "class_order": tests.run_class_order();
      "stream_rewrite": tests.run_stream_rewrite();
      "queue_ecc": tests.run_queue_ecc();
      "queue_ecc_multicast": tests.run_queue_ecc_multicast();
      "queue_ecc_double_fault": tests.run_queue_ecc_double_fault();
      "mac_errors": tests.run_mac_errors();
      "tx_underrun": begin
        hg_underrun_tests underrun = new(tests);
        underrun.run_tx_underrun();
      end
      "host_tkeep": begin
        hg_mgmt_cases cases = new(tests);
        cases.run_host_tkeep();
      end
      "reset_tx_last_beat": begin
        hg_mgmt_cases cases = new(tests);
        cases.run_reset_tx_last_beat();
      end
      "sync_target": begin
        hg_sync_tests cases = new(tests);
        cases.run_sync_target();
      end
      "sync_faulty": begin
        hg_sync_tests cases = new(tests);
        cases.run_sync_faulty();
      end
      "sync_coldstart": begin
        hg_sync_tests cases = new(tests);
        cases.run_sync_coldstart();
      end
      "sync_integrating_loss": begin
        hg_sync_tests cases = new(tests);
        cases.run_sync_integrating_loss();
      end
      "sync_checks": begin
        hg_sync_tests cases = new(tests);
        cases.run_sync_checks();
      end
      "sync_residence": begin
        hg_sync_tests cases = new(tests);
        cases.run_sync_residence();
      end
      "sync_mark_below_delay": begin
        hg_sync_mark_tests cases = new(tests);
        cases.run_sync_mark_below_delay();
      end
      "tt_accuracy", "tt_guard", "tt_gap_drop", "tt_late_full_empty", "tt_window_wrap", "tt_empty_gap": begin
        hg_tt_tests tt_tests = new(tests);
        tt_tests.run(name);
      end
      "reconfig_target", "reconfig_corners", "reconfig_refusals": begin
        hg_reconfig_tests reconfig = new(tests);
        reconfig.run(name);
      end
      "sync_reconfig": begin
        hg_sync_reconfig_tests cases = new(tests);
        cases.run_sync_reconfig();
      end
      "reconfig_races", "reconfig_jumbo_commit", "schedule_start", "step_guard",
          "tt_time_wrap": begin
        hg_sched_tests sched_tests = new(tests);
        sched_tests.run(name);
      end
      "cycle_timing": begin
        hg_timing_tests timing = new(tests);
        timing.run(name);
      end
      "throughput_random_long", "throughput_mix_long", "sync_late_launch", "sync_settings": begin
        hg_egress_tests egress = new(tests);
        egress.run(name);
      end
      "cycle_one_second", "tt_window_edges": begin
        hg_edge_tests edges = new(tests);
        edges.run(name);
      end
      "sync_eight_masters", "sync_lost_step", "time_increment": begin
        hg_servo_tests servo = new(tests);
        servo.run(name);
      end
      "sync_negative_step", "sync_step_collections", "sync_step_back_delay",
          "sync_step_below_zero": begin
        hg_steps_tests steps = new(tests);
        steps.run(name);
      end
      "arrival_rx_reset", "reset_tx_first_cycle", "servo_step_schedule", "reset_first_access",
          "rx_dropped_init": begin
        hg_audit_tests audit = new(tests);
        audit.run(name);
      end
      "high_words", "counter_carry": begin
        hg_count_tests counts = new(tests);
        counts.run(name);
      end
      "register_access", "admission_limits": begin
        hg_limit_tests limits = new(tests);
        limits.run(name);
      end
      "policing_edges", "mac_start_in_frame", "policing_wrap_short_cut": begin
        hg_policing_tests policing = new(tests);
        policing.run(name);
      end
      "irq_ecc_logs", "counter_snapshot": begin
        hg_rule_tests rules = new(tests);
        rules.run(name);
      end
      "tt_multicast_slot", "class_wait_drr": begin
        hg_queue_tests queues = new(tests);
        queues.run(name);
      end
      "table_status_cycles": begin
        hg_status_tests status = new(tests);
        status.run_table_status_cycles();
      end
      "ecc_link_b_multicast": begin
        hg_link_tests links = new(tests);
        links.run(name);
      end
      "schedule_start_short_cycle": begin
        hg_short_cycle_tests short_cycles = new(tests);
        short_cycles.run(name);
      end
      "host_arrival_stamps", "tt_admission_after_set": begin
        hg_arrival_tests arrival = new(tests);
        arrival.run(name);
      end
      "time_set_burst", "cycle_len_burst": begin
        hg_burst_tests bursts = new(tests);
        bursts.run(name);
      end
      "tt_admission_set_burst", "tt_admission_set_burst_host", "tt_admission_inside_burst",
      "tt_admission_inside_long_burst", "bank_after_set": begin
        hg_set_burst_tests bursts = new(tests);
        bursts.run(name);
      end
      "walker_far_set", "walker_far_sets": begin
        hg_walker_tests walker = new(tests);
        walker.run(name);
      end
      "set_chain_tt_frame", "set_chain_tt_frame_fast", "length_chain_tt_frame",
      "set_chain_commit", "length_chain_commit": begin
        hg_set_chain_tests chains = new(tests);
        chains.run(name);
      end
      "recv_chain_min_gap", "recv_chain_cycle_len", "recv_chain_end": begin
        hg_recv_chain_tests chains = new(tests);
        chains.run(name);
      end
      "sync_frames_chain", "sync_frames_chain_mix", "runt_chain_probe": begin
        hg_sync_rate_tests rates = new(tests);
        rates.run(name);
      end
      "lower_chain_stopped", "lower_chain_stopped_buffer": begin
        hg_lower_chain_tests chains = new(tests);
        chains.run(name);
      end
      "sync_launch_backlog": begin
        hg_sync_launch_tests launches = new(tests);
        launches.run(name);
      end
      "runt_chain_sets", "runt_chain_long": begin
        hg_runt_chain_tests runts = new(tests);
        runts.run(name);
      end
      default: tb_error($sformatf("unknown test %s", name));
    endcase
    report(name, tests);
  endtask

  static task watchdog(longint budget, string name, hg_tests tests);
    #(real'(budget) * ctrl_vif.core_period);
    tb_error($sformatf("watchdog: %0d core cycles exceeded", budget));
    report(name, tests);
  endtask

  // first error ends the run (+STOP_ON_ERROR)
  static task stop_at_error(string name, hg_tests tests);
    wait (error_count != 0);
    report(name, tests);
  endtask

  // report once, because the error stop and the end of the test can fall in
  // the same time step
  static function void report(string name, hg_tests tests);
    if (reported) return;
    reported = 1'b1;
    foreach (tests.env.monitors[port]) tests.env.monitors[port].report_violations();
    tests.env.close_captures();
    if (tests.results != "") $display("RESULTS %s %s", name, tests.results);
    if (error_count == 0) $display("TEST %s PASS", name);
    else $display("TEST %s FAIL: %s (%0d errors)", name, first_error, error_count);
    $finish;
  endfunction
endclass
