class hg_egress_tests;
  hg_tests tests;
  hg_env   env;

  function new(hg_tests owner);
    tests = owner;
    env   = owner.env;
  endfunction

  task run(string name);
    case (name)
      "throughput_random_long": run_throughput_long(0);
      "throughput_mix_long": run_throughput_long(1);
      "sync_late_launch": run_sync_late_launch();
      "sync_settings": run_sync_settings();
      default: tb_error($sformatf("unknown egress test %s", name));
    endcase
  endtask

  // wire time of a frame at 10 Gb/s: preamble, frame, FCS and the 12-byte mean gap
  function realtime wire_time(int length);
    return real'(length + 4 + 8 + 12) * 800.0;
  endfunction

  // Every port sends to port + shift for at least load_ns between its first
  // and its last start, so each permutation holds that much full load.
  task run_throughput_long(int mode);
    int shifts = mode == 0 ? 7 : 3;
    longint load_ns;
    int offered;
    int lost;
    real offered_min = 1.0e9;
    real offered_max = 0.0;
    real achieved_min = 1.0e9;
    real achieved_max = 0.0;
    real span_min_us = 1.0e9;
    bit [31:0] idle_free;
    bit [31:0] value;
    bit [31:0] lost_cells;
    int peak;
    if (!$value$plusargs("LOAD_NS=%d", load_ns)) load_ns = 1000000;

    // receive clocks up to 100 ppm slower than the transmit clock
    foreach (rx_vif[port]) rx_vif[port].period = 6400.0 * (1.0 + 12.5e-6 * port);
    tests.add_port_streams();
    env.bus.read(RegFreeCells, idle_free);

    tests.start_sampling();

    offered = 0;
    for (int shift = 1; shift <= shifts; shift++) begin
      longint unsigned bytes_before_last[8];
      realtime load_before_last[8];
      int sent[8];

      for (int port = 0; port < 8; port++) begin
        env.drivers[port].first_start = 0.0;
        env.monitors[port].reset_window();
        tests.backlog_begin((port + shift) % 8, mode);
        bytes_before_last[port] = 0;
        load_before_last[port] = 0.0;
        sent[port] = 0;
        while (load_before_last[port] < real'(load_ns) * 1000.0) begin
          int length = tests.random_length(mode);
          hg_frame frame = env.make_frame(stream_mac(100 + (port + shift) % 8), port, length);
          if (sent[port] > 0) begin
            bytes_before_last[port] += tests.frame_bytes_last(port);
            load_before_last[port] += wire_time(env.drivers[port].pending[$].data.size());
          end
          env.drivers[port].send(frame);
          sent[port]++;
          offered++;
        end
      end
      env.drain(real'(load_ns) * 3000.0 + 20000000.0, 3000000.0);
      foreach (env.monitors[port]) env.monitors[port].backlog_end();

      // offered rate at the receive side and achieved rate at the destination
      for (int port = 0; port < 8; port++) begin
        hg_xgmii_monitor sink = env.monitors[(port + shift) % 8];
        realtime span = env.drivers[port].last_start - env.drivers[port].first_start;
        realtime out_span = sink.window_last - sink.window_first;
        real offered_gbps = 0.0;
        real achieved_gbps = 0.0;
        if (span > 0.0) offered_gbps = real'(bytes_before_last[port]) * 8.0 / span * 1.0e3;
        if (out_span > 0.0)
          achieved_gbps = real'(sink.window_bytes - sink.window_last_bytes) * 8.0 / out_span * 1.0e3;
        if (span * 1.0e-6 < span_min_us) span_min_us = span * 1.0e-6;
        if (offered_gbps < offered_min) offered_min = offered_gbps;
        if (offered_gbps > offered_max) offered_max = offered_gbps;
        if (achieved_gbps < achieved_min) achieved_min = achieved_gbps;
        if (achieved_gbps > achieved_max) achieved_max = achieved_gbps;
        if (span < real'(load_ns) * 1000.0)
          tb_error($sformatf("shift %0d port %0d: load of %.1f us, under %0d ns", shift, port,
                             span * 1.0e-6, load_ns));
        if (sink.window_frames != sent[port])
          tb_error($sformatf("shift %0d: port %0d sent %0d good frames of %0d from port %0d",
                             shift, (port + shift) % 8, sink.window_frames, sent[port], port));
      end
    end

    tests.stop_sampling();
    tests.finish_and_check('{100, 101, 102, 103, 104, 105, 106, 107});
    tests.check_free_cells_min(peak);
    lost = 0;
    foreach (env.model.expects[i]) if (env.model.expects[i].delivered == 0) lost++;
    env.bus.read(RegFreeCells, value);
    if (value != idle_free)
      tb_error($sformatf("FREE_CELLS %0d at the end, %0d before", value, idle_free));
    env.bus.read(RegLostCells, lost_cells);
    if (lost_cells != 0) tb_error($sformatf("LOST_CELLS %0d", lost_cells));
    if (lost != 0) tb_error($sformatf("%0d frames lost at full load", lost));

    tests.results = $sformatf(
        {
          "permutations %0d, load at least %.1f us per port and permutation, offered %0d, ",
          "forwarded %0d, lost %0d, offered %.2f to %.2f Gb/s per port, achieved %.2f to ",
          "%.2f Gb/s per port (frame and FCS), peak occupancy %0d cells (FREE_CELLS_MIN %0d, ",
          "FREE_CELLS %0d idle, lowest of %0d reads %0d)"
        },
        shifts,
        span_min_us,
        offered,
        env.model.count_final(
            ReasonForwarded
        ),
        lost,
        offered_min,
        offered_max,
        achieved_min,
        achieved_max,
        peak,
        BufferCells - peak,
        idle_free,
        tests.free_samples,
        tests.free_lowest
    );
    tests.check_link_errors();
  endtask

  // A 9,212-byte BE frame goes out on port 2, guarded against the next entry,
  // and a TIME_SET about 1 us into it brings that entry to 3 us ahead.
  task set_behind_jumbo(hg_tt_tests cases, real send_ns, real idle_ns, real set_ns);
    cases.send_tt_at(0, env.make_frame(stream_mac(702), 0, 9212), send_ns);
    cases.wait_ns(idle_ns);
    while (env.monitors[2].state != hg_xgmii_monitor::Data
           || env.monitors[2].bytes.size() < 1000) begin
      if (cases.sched.now_ns() > idle_ns + 8000.0) begin
        tb_error($sformatf("the BE frame sent at %.0f ns is not on port 2 by %.0f ns, no time set",
                           send_ns, cases.sched.now_ns()));
        return;
      end
      @(posedge ctrl_vif.clk_tx);
    end
    #(200000.0);
    cases.tt.advance_all(cases.sched.now_ns());
    if (cases.tt.trace)
      $display("tt: time set from %.1f to %.1f ns", cases.sched.now_ns(), set_ns);
    set_switch_time(longint'(set_ns));

    // no entry is near the end of the seek, so its exact time does not matter
    cases.tt.seek(set_ns + 200.0);
  endtask

  // Port 2 carries the entries of a TT sync frame and of a plain TT frame. In
  // the first cycle, each entry is brought forward by a TIME_SET while a
  // 9,212-byte BE frame committed under the old time is on the wire, so both
  // frames find the transmitter busy. One cycle later they leave on time.
  task run_sync_late_launch();
    hg_tt_tests cases = new(tests);
    hg_tt_model tt = cases.tt;
    int streams[$] = '{700, 701, 702};
    longint first_cycle;
    real base;
    real entries[2] = '{24000.0, 44000.0};
    hg_counter_t counter;
    hg_counter_t sent;
    string late_text;

    cases.setup(50000);
    tt.check_sync = 1'b1;
    tt.late_expected = 1'b1;
    cases.sched.add_tt_stream(0, 700, 9'h004, 1522, 2000, 15000, stream_mac(700));
    cases.sched.add_tt_stream(0, 701, 9'h004, 1522, 2000, 15000, stream_mac(701));
    env.api.add_stream(stream_mac(702), 12'd1, 702, 0, 9'h004);
    tt.tables[0][2].push_back('{offset: int'(entries[0]), stream: 700, next_cycle: 1'b0});
    tt.tables[0][2].push_back('{offset: int'(entries[1]), stream: 701, next_cycle: 1'b0});
    cases.sched.load_tables(0);
    cases.sched.validate_and_compare(0);

    // started well ahead of the activation margin, so the start passes no entry
    first_cycle = tt.cycle_of(cases.sched.now_ns()) + 1;
    base = cases.cycle_start(first_cycle);
    cases.sched.start(0, base + 1000.0);

    // late cycle: the BE frames reach port 2 about 10.5 and 29.5 us into it, each
    // guarded against an entry 6 us or more after its end
    cases.send_tt_at(1, cases.sync_frame(stream_mac(700), 1, 90, 64'h0000_0123_4567_0000),
                     base + 5000.0);
    cases.send_tt_at(3, env.make_frame(stream_mac(701), 3, 300), base + 6000.0);
    set_behind_jumbo(cases, base + 3000.0, base + 8000.0, base + entries[0] - 3000.0);
    set_behind_jumbo(cases, base + 22000.0, base + 29000.0, base + entries[1] - 3500.0);

    // next cycle: the same entries with the wire free
    base = cases.cycle_start(first_cycle + 1);
    cases.send_tt_at(1, cases.sync_frame(stream_mac(700), 1, 90, 64'h0000_0123_4567_0000),
                     base + 5000.0);
    cases.send_tt_at(3, env.make_frame(stream_mac(701), 3, 300), base + 6000.0);
    cases.sched.stop(base + 47000.0);
    cases.stop_feeds();
    cases.finish(streams);
    tests.check_link_errors();

    // both starts late, the sync frame's first, and the counts as the model has them
    if (tt.late_by[2].size() != 2 || !tt.late_was_sync[2][0] || tt.late_was_sync[2][1])
      tb_error($sformatf("%0d late starts on port 2, expected the sync frame and then the TT frame",
                         tt.late_by[2].size()));
    env.api.read_counter(1, EgressKinds * 2 + KindLateLaunch, counter);
    if (counter.frames != tt.late_launch[2].frames || counter.bytes != 0)
      tb_error($sformatf("port 2 LATE_LAUNCH %0d (%0d bytes), expected %0d (0 bytes)",
                         counter.frames, counter.bytes, tt.late_launch[2].frames));
    env.api.read_counter(1, EgressKinds * 2 + KindSyncLate, counter);
    if (counter.frames != tt.sync_late[2].frames || counter.bytes != tt.sync_late[2].bytes)
      tb_error($sformatf("port 2 SYNC_LATE %0d (%0d bytes), expected %0d (%0d bytes)",
                         counter.frames, counter.bytes, tt.sync_late[2].frames,
                         tt.sync_late[2].bytes));
    env.api.read_counter(1, EgressKinds * 2 + KindSent, sent);
    if (sent.frames != env.model.egress_count[2][KindSent].frames)
      tb_error($sformatf("port 2 SENT %0d, expected %0d", sent.frames,
                         env.model.egress_count[2][KindSent].frames));
    late_text = tt.late_by[2].size() == 2
        ? $sformatf("%.1f and %.1f ns", tt.late_by[2][0], tt.late_by[2][1]) : "none";
    tests.results = $sformatf(
        {
          "port 2 entries at %.0f and %.0f ns brought forward by TIME_SET behind 9,212-byte BE ",
          "frames: sync frame replaced by start, preamble, SFD and error character and TT frame ",
          "sent whole, late by %s, LATE_LAUNCH %0d, SYNC_LATE %0d (%0d bytes), SENT %0d; next ",
          "cycle %0d TT frames on time (worst %.2f/%.2f ns), sync residence checked %0d, worst ",
          "error %.2f ns"
        },
        entries[0],
        entries[1],
        late_text,
        tt.late_launch[2].frames,
        tt.sync_late[2].frames,
        tt.sync_late[2].bytes,
        sent.frames,
        tt.launched[2],
        tt.worst_early[2],
        tt.worst_late[2],
        tt.sync_checked,
        tt.worst_residence
    );
  endtask

  task wait_switch(real at_ns);
    realtime target = env.model.time_origin
        + (at_ns - env.model.ns_origin) / env.model.ns_per_cycle * env.model.core_period;
    if (target > $realtime) #(target - $realtime);
  endtask

  task set_switch_time(longint unsigned ns);
    env.bus.write(RegTimeSetLo, ns[31:0]);
    env.bus.write(RegTimeSetHi, ns[63:32]);
    #(20.0 * env.model.core_period);
    env.api.calibrate_time();
  endtask

  task write_sync_setting(bit [15:0] address, bit [31:0] data, bit refused, string name);
    bit [1:0] resp;
    bit [31:0] kept;
    bit [31:0] value;
    env.bus.read(address, kept);
    env.bus.write(RegIrqStatus, 32'h800);
    env.bus.write_order(address, data, AddressWithData, resp);
    env.bus.read(address, value);
    if (resp != (refused ? 2'b10 : 2'b00) || value != (refused ? kept : data))
      tb_error($sformatf(
               "%s write of %0d %s: response %0d, reads %0d",
               name,
               data,
               refused ? "while enabled" : "while disabled",
               resp,
               value
               ));
    env.bus.read(RegIrqStatus, value);
    if (value[11] != refused)
      tb_error($sformatf("%s write %s: WRITE_REFUSED %0d", name,
                         refused ? "while enabled" : "while disabled", value[11]));
    env.bus.write(RegIrqStatus, 32'h800);
  endtask

  // closes counted and the open collection against the close points
  task check_closes(hg_sync_close_points closes, string when, output int unsigned count);
    bit [31:0] collection;
    closes.advance(closes.now_ns(), when);
    env.bus.read(RegSyncCollection, collection);
    env.bus.read(RegSyncCloses, count);
    if (count != closes.sync.closes || collection != closes.open_collection())
      tb_error($sformatf(
               "%s: SYNC_CLOSES %0d and SYNC_COLLECTION %0d, expected %0d and %0d",
               when,
               count,
               collection,
               closes.sync.closes,
               closes.open_collection()
               ));
  endtask

  // a host sync frame of master 0 that stops after its third beat
  function hg_frame host_sync(hg_sync_tests sync_cases, realtime pause);
    hg_sync_frame frame = sync_cases.make_sync(stream_mac(320), HostPort, 0, 0, 64'h0);
    frame.host_pause_beat = pause > 0.0 ? 2 : -1;
    frame.host_pause = pause;
    return frame;
  endfunction

  task check_master0(int unsigned accepted, int unsigned steps, string when);
    bit [31:0] value;
    env.bus.read(reg_sync_master(0, 2), value);
    if (value != accepted)
      tb_error($sformatf("%s: SYNC_MASTER_ACCEPTED 0 is %0d, expected %0d", when, value, accepted));
    for (int reason = 0; reason < 6; reason++) begin
      env.bus.read(RegSyncDropStep + 16'(4 * reason), value);
      if (value != (reason == 0 ? steps : 0))
        tb_error($sformatf("%s: SYNC_DROP register %0d reads %0d", when, reason, value));
    end
  endtask

  // Settings written while synchronization runs are refused, and taken while
  // it is off. Host sync frames of master 0 then pause inside the frame, one
  // across a TIME_SET.
  task run_sync_settings();
    hg_sync_tests sync_cases = new(tests);
    hg_sync_close_points closes = sync_cases.points;
    hg_stream_rec_t record = '{default: 0};
    int code;
    longint unsigned base = 64'd2_000_000_000;
    int unsigned closes_old;
    int unsigned closes_new;
    hg_frame paused;
    hg_frame stepped;
    hg_frame after;
    realtime set_at;

    // enabled 20 us into a 50 us cycle, 10 us after a close point
    set_switch_time(base + 20000);
    env.bus.write(RegControl, 32'h1);
    closes.enabled();
    write_sync_setting(RegSyncCycleLen, 40000, 1'b1, "SYNC_CYCLE_LEN");
    write_sync_setting(RegSyncCloseDelay, 12000, 1'b1, "SYNC_CLOSE_DELAY");
    wait_switch(real'(base + 135000));
    check_closes(closes, "after the refused writes", closes_old);

    // taken while disabled, then enabled again at 60 us and 12 us
    env.bus.write(RegControl, 32'h0);
    closes.disabled();
    write_sync_setting(RegSyncCycleLen, 60000, 1'b0, "SYNC_CYCLE_LEN");
    write_sync_setting(RegSyncCloseDelay, 12000, 1'b0, "SYNC_CLOSE_DELAY");
    sync_cases.sync.cycle_len = 60000;
    sync_cases.sync.close_delay = 12000;
    wait_switch(real'(base + 143000));
    env.bus.write(RegControl, 32'h1);
    closes.enabled();
    wait_switch(real'(base + 300000));
    check_closes(closes, "with the new settings", closes_new);

    // master 0 on the host port
    record.valid = 1'b1;
    record.class_code = 1;
    record.max_len = 9216;
    env.api.write_stream(0, 320, record, code);
    env.api.insert_key(stream_mac(320), 12'd1, 320, code);
    if (code != TblOk) tb_error($sformatf("INSERT for stream 320: status %0d", code));
    sync_cases.configure_master(0, 1'b1, HostPort, 320, 0);

    // a pause of 12 us without a set: accepted
    base = 64'd3_000_000_000;
    closes.moved(closes.now_ns(), longint'(base + 15000));
    set_switch_time(base + 15000);
    wait_switch(real'(base + 17000));
    paused = host_sync(sync_cases, 12000000.0);
    env.host_driver.send(paused);
    wait_switch(real'(base + 33000));
    check_master0(1, 0, "12 us pause");
    sync_cases.sync.verdicts[Accepted]++;
    sync_cases.sync.accepted[0]++;

    // a pause of 20 us with a TIME_SET 4 us into it: the record reaches the unit
    // 16 us after the set and is counted as STEP
    stepped = host_sync(sync_cases, 20000000.0);
    env.host_driver.send(stepped);
    wait (stepped.start_time != 0.0);
    #(4000000.0);
    set_at = $realtime;
    base = 64'd3_000_600_000;
    closes.moved(closes.now_ns(), longint'(base + 20000));
    set_switch_time(base + 20000);
    #(set_at + 19000000.0 - $realtime);
    check_master0(1, 1, "20 us pause across a set");
    sync_cases.sync.verdicts[DropStep]++;

    // an unpaused frame 20 us after the set: accepted
    wait_switch(real'(base + 40000));
    after = host_sync(sync_cases, 0.0);
    env.host_driver.send(after);
    wait_switch(real'(base + 45000));
    check_master0(2, 1, "after the set");
    sync_cases.sync.verdicts[Accepted]++;
    sync_cases.sync.accepted[0]++;
    env.bus.write(RegControl, 32'h0);
    closes.disabled();
    env.api.sync_prediction = closes;
    tests.finish_and_check('{320});
    tests.results = $sformatf(
        {
          "SYNC_CYCLE_LEN and SYNC_CLOSE_DELAY writes while enabled refused, %0d closes at 50 us ",
          "after them; taken while disabled, %0d closes at 60 us and 12 us after enabling; host ",
          "sync frames: 12 us pause accepted, 20 us pause across a TIME_SET counted as STEP, ",
          "frame 20 us after the set accepted"
        },
        closes_old,
        closes_new - closes_old
    );
  endtask
endclass
