class hg_audit_tests;
  hg_tests tests;
  hg_env   env;
  real     worst_arrival;
  int      arrivals_checked;

  function new(hg_tests base);
    tests = base;
    env   = base.env;
  endfunction

  task run(string name);
    case (name)
      "arrival_rx_reset": run_arrival_rx_reset();
      "reset_tx_first_cycle": run_reset_tx_first_cycle();
      "servo_step_schedule": run_servo_step_schedule();
      default: tb_error($sformatf("unknown audit test %s", name));
    endcase
  endtask

  // synchronized time of the stamp against the start character, 5.2 ns plus one core
  // cycle for the calibration of the time map
  task check_arrival(int port, hg_frame frame, string when);
    longint unsigned arrival;
    real expected_ns;
    real error_ns;
    env.api.read_arrival(port, arrival);
    expected_ns = env.model.ns_at(frame.start_time);
    error_ns = real'(arrival) - expected_ns;
    if (error_ns < 0) error_ns = -error_ns;
    if (error_ns > worst_arrival) worst_arrival = error_ns;
    arrivals_checked++;
    if (error_ns > 5.2 + env.model.ns_per_cycle)
      tb_error($sformatf("%s: port %0d ARRIVAL 0x%016x, start character at %.1f ns (lane %0d)",
                         when, port, arrival, expected_ns, frame.start_lane));
  endtask

  task expect_word(bit [15:0] address, bit [31:0] expected, string what);
    bit [31:0] value;
    env.bus.read(address, value);
    if (value != expected)
      tb_error($sformatf("%s: 0x%08x, expected 0x%08x", what, value, expected));
  endtask

  function realtime realtime_at(real ns);
    return env.model.time_origin + (ns - env.model.ns_origin) / env.model.ns_per_cycle
        * env.model.core_period;
  endfunction

  task wait_arrived(hg_frame frame);
    wait (frame.start_time != 0.0);
    #(real'(frame.data.size() + 12) * 800.0 + 2000000.0);
  endtask

  task run_arrival_rx_reset();
    int port = 3;
    int quiet = 5;
    virtual hg_xgmii_if link = rx_vif[port];
    longint unsigned wrap_ns = 64'h4_0000_0000;
    bit [63:0] target = wrap_ns - 64'd60000;
    hg_frame first;
    hg_frame cut;
    hg_frame after;
    hg_frame quiet_before;
    hg_frame quiet_after;
    bit [31:0] low;

    link.period = 6400.0 * (1.0 + 150.0e-6);
    tests.add_port_streams();
    env.bus.write(RegTimeSetLo, target[31:0]);
    env.bus.write(RegTimeSetHi, target[63:32]);
    #(1000000.0);
    env.api.calibrate_time();

    first = env.make_frame(stream_mac(100 + port + 1), port, 200);
    quiet_before = env.make_frame(stream_mac(100 + quiet + 1), quiet, 300);
    env.drivers[port].send(first);
    env.drivers[quiet].send(quiet_before);
    wait_arrived(first);
    check_arrival(port, first, "before the reset");
    check_arrival(quiet, quiet_before, "quiet port before the reset");

    // the other ports keep forwarding while port 3 is cut by its reset
    for (int other = 0; other < 8; other++) begin
      if (other == port || other == quiet) continue;
      for (int i = 0; i < 30; i++)
      env.drivers[other].send(env.make_frame(stream_mac(100 + (other + 1) % 8), other,
                                             60 + $urandom_range(600)));
    end
    cut = env.make_frame(stream_mac(100 + port + 1), port, 1500);
    cut.allow_extra = 16'(1 << ReasonTruncated);
    env.drivers[port].send(cut);
    wait (cut.start_time != 0.0);
    #(500000.0);
    link.rst_n = 1'b0;
    repeat (20) @(negedge link.clk);
    env.drivers[port].lanes.delete();
    link.rst_n = 1'b1;

    // the truncated frame is the last ingress event of the port
    #(2000000.0);
    check_arrival(port, cut, "after the reset, before the next frame");
    check_arrival(quiet, quiet_before, "quiet port after the reset");

    // the next frame after the low word has wrapped
    #(realtime_at(real'(wrap_ns) + 2000.0) - $realtime);
    after = env.make_frame(stream_mac(100 + port + 1), port, 100);
    after.force_lane = 4;
    env.drivers[port].send(after);
    wait_arrived(after);
    check_arrival(port, after, "first frame after the reset");
    if (env.model.ns_at(first.start_time) >= real'(wrap_ns)
        || env.model.ns_at(after.start_time) < real'(wrap_ns))
      tb_error("the frames do not straddle the wrap of the low word");

    // one high-word latch for every port, taken by the low-word read
    env.bus.read(reg_arrival_lo(port), low);
    env.bus.read(reg_arrival_lo(quiet), low);
    expect_word(reg_arrival_lo(port) + 4, 32'h3, "ARRIVAL_HI of port 3 after ARRIVAL_LO of port 5");
    env.bus.read(reg_arrival_lo(port), low);
    expect_word(reg_arrival_lo(quiet) + 4, 32'h4, "ARRIVAL_HI of port 5 after ARRIVAL_LO of port 3");

    // the latch holds while a later frame changes the high word
    env.bus.read(reg_arrival_lo(quiet), low);
    quiet_after = env.make_frame(stream_mac(100 + quiet + 1), quiet, 120);
    env.drivers[quiet].send(quiet_after);
    wait_arrived(quiet_after);
    expect_word(reg_arrival_lo(quiet) + 4, 32'h3, "ARRIVAL_HI after a frame that followed ARRIVAL_LO");
    check_arrival(quiet, quiet_after, "quiet port after the wrap");

    tests.finish_and_check('{100, 101, 102, 103, 104, 105, 106, 107});
    tests.check_link_errors();
    tests.results = $sformatf(
        "%0d arrival reads within %.2f ns of the start character (bound 5.2 ns plus one core cycle)",
        arrivals_checked, worst_arrival);
  endtask

  // drive one host frame beat by beat, the first beat from the current falling edge
  task drive_host_frame(hg_frame frame, output realtime first_fire);
    int beats = (frame.data.size() + 7) / 8;
    for (int beat = 0; beat < beats; beat++) begin
      for (int lane = 0; lane < 8; lane++) begin
        int index = beat * 8 + lane;
        host_in_vif.tkeep[lane] = index < frame.data.size();
        host_in_vif.tdata[8*lane+:8] = index < frame.data.size() ? frame.data[index] : 8'h00;
      end
      host_in_vif.tlast  = beat == beats - 1;
      host_in_vif.tuser  = '0;
      host_in_vif.tvalid = 1'b1;
      forever begin
        bit fire;
        realtime falling = $realtime;
        #1;
        fire = host_in_vif.tready;
        if (fire && beat == 0) begin
          first_fire = falling + ctrl_vif.core_period / 2.0;
          frame.start_time = $realtime;
          env.ingress_started(frame, HostPort);
        end
        @(negedge ctrl_vif.clk_core);
        if (fire) break;
      end
    end
    host_in_vif.tvalid = 1'b0;
    host_in_vif.tlast  = 1'b0;
  endtask

  task run_reset_tx_first_cycle();
    int target = 3;
    realtime tx_period;
    realtime release_time;
    realtime host_fire;
    realtime read_fire;
    hg_frame host_frame;
    bit [31:0] status;
    int ended_after = 0;

    tests.add_port_streams();
    tests.queue_traffic(5);
    env.drain(100000000.0);

    // reset in the middle of traffic
    env.model.reset_drop_allowed = 1'b1;
    tests.queue_traffic(20, 1000);
    #(4000000.0);
    ctrl_vif.rst_tx_n = 1'b0;
    repeat (40) @(posedge ctrl_vif.clk_tx);
    @(negedge ctrl_vif.clk_tx);
    tx_period = $realtime;
    @(negedge ctrl_vif.clk_tx);
    tx_period = $realtime - tx_period;
    release_time = $realtime + tx_period;
    host_frame = env.make_frame(stream_mac(100 + target), HostPort, 200);

    // release on a falling transmit edge; the host beat and the bus read meet the first
    // rising core edge after it, and frames that end after it must not be dropped
    fork
      begin
        @(negedge ctrl_vif.clk_tx);
        ctrl_vif.rst_tx_n = 1'b1;
        env.model.reset_drop_allowed = 1'b0;
      end
      begin
        do @(negedge ctrl_vif.clk_core);
        while ($realtime + 1.5 * ctrl_vif.core_period <= release_time);
        env.bus.read(RegStatus, status);
        read_fire = env.bus.last_address_time;
      end
      begin
        do @(negedge ctrl_vif.clk_core);
        while ($realtime + 0.5 * ctrl_vif.core_period <= release_time);
        drive_host_frame(host_frame, host_fire);
      end
    join
    if (host_fire <= release_time || host_fire > release_time + ctrl_vif.core_period)
      tb_error($sformatf("host beat taken %.0f ps after the release, not in the first core cycle",
                         host_fire - release_time));
    if (read_fire <= release_time || read_fire > release_time + ctrl_vif.core_period)
      tb_error($sformatf("bus read taken %.0f ps after the release, not in the first core cycle",
                         read_fire - release_time));
    if (!status[0]) tb_error($sformatf("STATUS 0x%08x without READY after the transmit reset", status));

    env.drain(100000000.0);
    foreach (env.monitors[port]) env.monitors[port].stray_characters = 0;
    foreach (env.model.expects[i]) begin
      hg_expect outcome = env.model.expects[i];
      if (outcome.frame.start_time > release_time && !outcome.reset_drop_allowed) ended_after++;
      if (outcome.frame == host_frame && outcome.delivered != 9'(1 << target))
        tb_error($sformatf("host frame of the first core cycle delivered to 0x%03x",
                           outcome.delivered));
    end
    tests.queue_traffic(5);
    tests.finish_and_check('{100, 101, 102, 103, 104, 105, 106, 107});
    tests.check_link_errors();
    tests.results = $sformatf(
        "host beat %.0f ps and bus read %.0f ps after the release, %0d frames received after it",
        host_fire - release_time, read_fire - release_time, ended_after);
  endtask

  // TT frames of the four streams of port 2, sent from port 5 inside their windows
  function void send_tt_cycle(hg_tt_tests dispatch, longint cycle);
    int streams[4] = '{401, 402, 403, 404};
    foreach (streams[i])
      dispatch.send_tt_at(5, env.make_frame(dispatch.tt_mac(streams[i]), 5, 120 + 40 * i),
                          dispatch.cycle_start(cycle) + 2000.0 + 1000.0 * real'(i));
  endfunction

  // one master 5 us ahead of the switch; the coldstart close at 10,000 ns into a cluster cycle
  // steps the time over the entries at 13,000 and 15,000 ns, while the frame of the entry at
  // 10,140 ns has already been handed to the egress port
  task run_servo_step_schedule();
    hg_tt_tests dispatch = new(tests);
    hg_sync_tests masters = new(tests);
    hg_sync_close_points closes = masters.points;
    hg_tt_model tt = dispatch.tt;
    hg_sync_master master;
    hg_sync_frame sync_frame;
    int streams[$] = '{102, 103, 401, 402, 403, 404, 500};
    int ahead_ns = 5000;
    longint cycle;
    longint step;
    longint expected_step;
    longint unsigned ns;
    realtime sampled;
    real old_ns;
    real moved;
    realtime stepped_at = 0.0;
    realtime unstepped_at = 0.0;
    real stepped_ns;
    real unstepped_ns;
    bit [31:0] value;
    bit [63:0] target;

    master = new(masters.sync, 0, 6, 500, 0.0, 500.0, 13500);
    masters.add_master(master);
    env.bus.write(RegSyncLimits, 32'h0003_0401);
    masters.sync.min_masters = 1;
    target = 64'(longint'(masters.sync.global_ns($realtime)) - ahead_ns);
    env.bus.write(RegTimeSetLo, target[31:0]);
    env.bus.write(RegTimeSetHi, target[63:32]);
    #(2000000.0);

    // schedule of port 2 in a 50 us cycle, BE at line rate into ports 2 and 3
    dispatch.setup(50000);
    tests.add_port_streams();

    // the guards of port 2's entries can hold back the BE0 load of port 0
    env.model.buffer_may_drop = 1'b1;
    dispatch.sched.add_tt_stream(0, 401, 9'h004, 300, 1000, 6000, dispatch.tt_mac(401));
    dispatch.sched.add_tt_stream(0, 402, 9'h004, 300, 1000, 6500, dispatch.tt_mac(402));
    dispatch.sched.add_tt_stream(0, 403, 9'h004, 300, 1000, 7000, dispatch.tt_mac(403));
    dispatch.sched.add_tt_stream(0, 404, 9'h004, 300, 1000, 7500, dispatch.tt_mac(404));
    tt.tables[0][2].push_back('{offset: 10140, stream: 401, next_cycle: 1'b0});
    tt.tables[0][2].push_back('{offset: 13000, stream: 402, next_cycle: 1'b0});
    tt.tables[0][2].push_back('{offset: 15000, stream: 403, next_cycle: 1'b0});
    tt.tables[0][2].push_back('{offset: 20000, stream: 404, next_cycle: 1'b0});
    dispatch.sched.load_tables(0);
    dispatch.sched.validate_and_compare(0);
    cycle = tt.cycle_of(dispatch.sched.now_ns()) + 1;
    dispatch.sched.start(0, dispatch.cycle_start(cycle) + 30000.0);
    dispatch.feeds[0].be_mac = stream_mac(102);
    dispatch.feeds[1].be_mac = stream_mac(103);
    dispatch.feeds[0].be_on = 1'b1;
    dispatch.feeds[1].be_on = 1'b1;

    // one cycle as scheduled, then the cycle of the step
    cycle++;
    send_tt_cycle(dispatch, cycle);
    send_tt_cycle(dispatch, cycle + 1);
    dispatch.wait_ns(dispatch.cycle_start(cycle) + 30000.0);
    masters.plan_cycle(cycle + 1);
    cycle++;
    dispatch.wait_ns(dispatch.cycle_start(cycle) + 8500.0);
    env.api.read_time(ns, sampled);
    dispatch.sched.write_control(1'b1, 0, 1'b1);
    closes.enabled();
    masters.sync.enabled = 1'b1;
    tt.synced = 1'b0;

    // time reads around the close date the step. The entry at 10,140 ns is handled by
    // 9,948 ns and its frame handed over inside the lead, by 10,044 ns, so the step must fall
    // between that and the launch for the case to hold.
    dispatch.wait_ns(dispatch.cycle_start(cycle) + 9950.0);
    do begin
      longint unsigned read_ns;
      realtime read_at;
      env.api.read_time(read_ns, read_at);
      if (real'(read_ns) - env.model.ns_at(read_at) > 1000.0) stepped_at = read_at;
      else unstepped_at = read_at;
    end while (stepped_at == 0.0
        && env.model.ns_at($realtime) < dispatch.cycle_start(cycle) + 10400.0);
    stepped_ns = env.model.ns_at(stepped_at) - dispatch.cycle_start(cycle);
    unstepped_ns = env.model.ns_at(unstepped_at) - dispatch.cycle_start(cycle);
    if (stepped_at == 0.0 || stepped_ns > 10130.0 || unstepped_ns < 10044.0)
      tb_error($sformatf("step between %.1f and %.1f ns into the cycle, not between 10,044 and 10,130 ns",
                         unstepped_ns, stepped_ns));

    // the model handles the entries before the step in the old time, then seeks in the new
    dispatch.wait_ns(dispatch.cycle_start(cycle) + 11000.0);
    tt.advance_all(dispatch.cycle_start(cycle) + 10200.0);
    sync_frame = masters.cycle_frames[cycle][0];
    expected_step = masters.reading(sync_frame, ns, sampled);
    env.bus.read(RegSyncOffset, value);
    step = (longint'(signed'(value)) + 128) >>> 8;
    if (step - expected_step > 6 || expected_step - step > 6)
      tb_error($sformatf("coldstart close step %0d ns, reading of the master %0d ns", step,
                         expected_step));
    env.bus.read(RegSyncSteps, value);
    if (value != 1) tb_error($sformatf("SYNC_STEPS %0d after the coldstart close", value));

    // the coldstart close through the sync model; its step took effect 38 core cycles later
    masters.judge_cycle(cycle, ns, sampled, 1'b0);
    if (masters.judged_point != longint'(dispatch.cycle_start(cycle))
        + longint'(masters.sync.close_delay))
      tb_error($sformatf("coldstart close judged at %0d ns", masters.judged_point));
    old_ns = env.model.ns_origin;
    begin
      realtime old_origin = env.model.time_origin;
      env.api.calibrate_time();
      moved = env.model.ns_origin - (old_ns + (env.model.time_origin - old_origin)
          / env.model.core_period * env.model.ns_per_cycle);
    end
    if (moved - real'(step) > 3.0 || moved - real'(step) < -3.0)
      tb_error($sformatf("time moved by %.1f ns at the close, step %0d ns", moved, step));
    tt.seek(dispatch.cycle_start(cycle) + 10000.0 + real'(step) + 200.0);

    // TT frames of the next cycle are refused while integrating; the frames of the entries
    // passed over are discarded as late by the entries of that cycle
    cycle++;
    send_tt_cycle(dispatch, cycle);
    dispatch.wait_ns(dispatch.cycle_start(cycle) + 30000.0);
    dispatch.sched.write_control(1'b0, 0, 1'b1);
    closes.disabled();
    masters.sync.disable_sync();
    env.api.sync_prediction = closes;
    tt.synced = 1'b1;
    cycle++;
    send_tt_cycle(dispatch, cycle);
    dispatch.sched.stop(dispatch.cycle_start(cycle) + 40000.0);
    dispatch.stop_feeds();
    dispatch.finish(streams);

    // counts that the step rules alone give for port 2
    if (tt.late[2].frames != 2)
      tb_error($sformatf("model: %0d TT_LATE frames on port 2, expected 2", tt.late[2].frames));
    if (tt.launched[2] != 10)
      tb_error($sformatf("model: %0d TT frames sent on port 2, expected 10", tt.launched[2]));
    if (env.model.count_final(ReasonTtUnsync) != 4)
      tb_error($sformatf("model: %0d frames refused as TT_UNSYNC, expected 4",
                         env.model.count_final(ReasonTtUnsync)));
    tests.check_link_errors();
    tests.results = $sformatf(
        "coldstart step %0d ns (reading %0d ns) taking effect between %.1f and %.1f ns into the cycle, TT frames sent %0d, late %0d, empty entries %0d, unsync %0d; %s",
        step, expected_step, unstepped_ns, stepped_ns, tt.launched[2], tt.late[2].frames, tt.empty[2].frames,
        env.model.count_final(ReasonTtUnsync), tt.accuracy_text());
  endtask
endclass
