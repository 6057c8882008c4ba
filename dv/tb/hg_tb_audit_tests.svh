class hg_audit_tests;
  hg_tests tests;
  hg_env   env;
  real     worst_arrival;
  int      arrivals_checked;
  int      ready_in_reset;
  string   ready_in_reset_first;
  longint  first_ready;
  longint  bus_ready;
  realtime bus_ready_edge;
  longint  write_address_cycle;
  longint  write_data_cycle;
  longint  read_cycle;
  longint  host_cycle;

  function new(hg_tests base);
    tests = base;
    env   = base.env;
  endfunction

  task run(string name);
    case (name)
      "arrival_rx_reset": run_arrival_rx_reset();
      "reset_tx_first_cycle": run_reset_tx_first_cycle();
      "reset_first_access": run_reset_first_access();
      "servo_step_schedule": run_servo_step_schedule();
      "rx_dropped_init": run_rx_dropped_init();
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

  // ready outputs from the assertion of the core reset on, sampled after the
  // bus and host drivers have set their valid signals for the cycle
  task watch_ready_outputs(bit want_read, bit want_host);
    longint started = ctrl_vif.core_cycles;
    ready_in_reset = 0;
    first_ready = -1;
    bus_ready = -1;
    write_address_cycle = -1;
    write_data_cycle = -1;
    read_cycle = -1;
    host_cycle = -1;
    while (write_address_cycle < 0 || write_data_cycle < 0 || (want_read && read_cycle < 0)
           || (want_host && host_cycle < 0)) begin
      longint cycle;
      realtime falling;
      bit [3:0] ready;
      @(negedge ctrl_vif.clk_core);
      falling = $realtime;
      #2;
      cycle = ctrl_vif.core_cycles;
      ready = {host_in_vif.tready, axil_vif.arready, axil_vif.wready, axil_vif.awready};
      if (cycle - started > 40000) begin
        tb_error("ready outputs: the waiting transfers were not all taken");
        return;
      end
      if (!ctrl_vif.rst_core_n) begin
        if (ready != 0) begin
          if (ready_in_reset == 0)
            ready_in_reset_first = $sformatf("tready/arready/wready/awready %04b in core cycle %0d",
                                             ready, cycle);
          ready_in_reset++;
        end
        continue;
      end
      if (first_ready < 0 && ready != 0) first_ready = cycle;
      if (bus_ready < 0 && ready[2:0] != 0) begin
        bus_ready = cycle;
        bus_ready_edge = falling - ctrl_vif.core_period / 2.0;
      end
      if (write_address_cycle < 0 && axil_vif.awvalid && axil_vif.awready)
        write_address_cycle = cycle;
      if (write_data_cycle < 0 && axil_vif.wvalid && axil_vif.wready) write_data_cycle = cycle;
      if (read_cycle < 0 && axil_vif.arvalid && axil_vif.arready) read_cycle = cycle;
      if (host_cycle < 0 && host_in_vif.tvalid && host_in_vif.tready) host_cycle = cycle;
    end
  endtask

  task expect_ready_low(string when);
    if (ready_in_reset != 0)
      tb_error($sformatf("%s: a ready output high in %0d cycles of the core reset, first %s", when,
                         ready_in_reset, ready_in_reset_first));
  endtask

  // The start character on the given lane of the word sampled at the given
  // receive edge of the port, counted from the core edge that starts cycle.
  // The port must be idle, so that the driver starts the frame in the first
  // word it may use.
  task aim_rx_frame(int port, longint cycle, int rx_edge, int lane, hg_frame frame);
    virtual hg_xgmii_if link = rx_vif[port];
    realtime ready_edge;
    realtime negative;
    int words = 1;
    while (ctrl_vif.core_cycles < cycle - 40) @(negedge ctrl_vif.clk_core);
    @(negedge ctrl_vif.clk_core);
    ready_edge = $realtime + ctrl_vif.core_period / 2.0
        + real'(cycle - 1 - ctrl_vif.core_cycles) * ctrl_vif.core_period;
    @(negedge link.clk);
    negative = $realtime;
    while (negative + real'(words) * link.period + link.period / 2.0 <= ready_edge) words++;
    words += rx_edge - 1;
    frame.force_lane = lane;
    frame.not_before = negative + real'(words) * link.period - env.drivers[port].link_delay - 1.0;
    env.drivers[port].send(frame);
  endtask

  // ready rule of the XGMII receivers: 0 dropped, 1 either, 2 handled
  function int ready_rule(int lane, int rx_edge);
    int middle = lane == 4 ? 1 : 2;
    if (rx_edge < middle) return 0;
    if (rx_edge == middle) return 1;
    return 2;
  endfunction

  // receive edge of a start, counted from the core edge of STATUS.READY;
  // 0 is the last edge at or before it
  function int ready_edge_of(int port, hg_frame frame);
    realtime sampled = frame.start_time - (frame.start_lane == 4 ? 3200.0 : 0.0);
    return int'($ceil((sampled - bus_ready_edge) / rx_vif[port].period));
  endfunction

  // rule of the XGMII receivers after a receive reset: -1 lost without a
  // count, 0 dropped, 1 either, 2 handled
  function int rx_reset_rule(int lane, int rx_edge);
    int middle = lane == 4 ? 6 : 7;
    if (rx_edge <= 2) return -1;
    if (rx_edge < middle) return 0;
    if (rx_edge == middle) return 1;
    return 2;
  endfunction

  // receive reset of one idle port, with the start character of the frame on
  // the given lane of the word sampled at the given edge after the release
  task place_after_rx_reset(int port, int rx_edge, int lane, hg_frame frame, output realtime released);
    virtual hg_xgmii_if link = rx_vif[port];
    @(negedge link.clk);
    link.rst_n = 1'b0;
    repeat (20) @(negedge link.clk);
    frame.force_lane = lane;
    frame.not_before = $realtime + real'(rx_edge) * link.period - env.drivers[port].link_delay - 1.0;
    env.drivers[port].send(frame);
    @(negedge link.clk);
    link.rst_n = 1'b1;
    released = $realtime;
  endtask

  // Ten receive resets of every port at once, each with one frame around the
  // end of its link-up, so that every port has each placement. The frames
  // miss the tables, so a frame handled normally is counted as MISS.
  task run_rx_reset_rule(output string text);
    int placement_lane[10] = '{0, 0, 0, 0, 0, 4, 4, 4, 4, 4};
    int placement_edge[10] = '{2, 3, 6, 7, 8, 2, 3, 5, 6, 7};
    int outcomes[string];
    hg_frame placed[8];
    realtime released[8];
    hg_counter_t dropped_before[8];
    hg_counter_t missed_before[8];

    env.drain(100000000.0);
    env.predicting = 1'b0;
    for (int round = 0; round < 10; round++) begin
      foreach (placed[port]) begin
        env.api.read_counter(0, 16 * port + ReasonRxDropped, dropped_before[port]);
        env.api.read_counter(0, 16 * port + ReasonMiss, missed_before[port]);
      end
      foreach (placed[port]) begin
        automatic int index = port;
        automatic int choice = (round + index) % 10;
        placed[index] = env.make_frame(stream_mac(200 + index), index, 100);
        fork
          place_after_rx_reset(index, placement_edge[choice], placement_lane[choice], placed[index],
                               released[index]);
        join_none
      end
      foreach (placed[port]) wait (placed[port].start_time != 0.0);
      #(2000000.0);
      foreach (placed[port]) begin
        int choice = (round + port) % 10;
        int lane = placed[port].start_lane;
        realtime sampled = placed[port].start_time - (lane == 4 ? 3200.0 : 0.0);
        int rx_edge = int'($ceil((sampled - released[port]) / rx_vif[port].period));
        int rule = rx_reset_rule(lane, rx_edge);
        hg_counter_t dropped;
        hg_counter_t missed;
        longint dropped_frames;
        longint missed_frames;
        string seen;
        env.api.read_counter(0, 16 * port + ReasonRxDropped, dropped);
        env.api.read_counter(0, 16 * port + ReasonMiss, missed);
        dropped_frames = longint'(dropped.frames - dropped_before[port].frames);
        missed_frames = longint'(missed.frames - missed_before[port].frames);
        seen = dropped_frames == 0 && missed_frames == 0 ? "not counted"
            : dropped_frames == 1 && missed_frames == 0 ? "RX_DROPPED"
            : dropped_frames == 0 && missed_frames == 1 ? "MISS"
            : $sformatf("%0d RX_DROPPED and %0d MISS", dropped_frames, missed_frames);
        tb_info($sformatf("port %0d: start on lane %0d sampled at receive edge %0d after the receive reset, %s",
                          port, lane, rx_edge, seen));
        if (lane != placement_lane[choice] || rx_edge != placement_edge[choice])
          tb_error($sformatf("port %0d: start placed on lane %0d at receive edge %0d after the receive reset, aimed at lane %0d edge %0d",
                             port, lane, rx_edge, placement_lane[choice], placement_edge[choice]));
        if ((rule == -1 && seen != "not counted") || (rule == 0 && seen != "RX_DROPPED")
            || (rule == 1 && seen != "RX_DROPPED" && seen != "MISS") || (rule == 2 && seen != "MISS"))
          tb_error($sformatf("port %0d: start on lane %0d sampled at receive edge %0d after the receive reset counted as %s, expected %s",
                             port, lane, rx_edge, seen,
                             rule == -1 ? "no count" : rule == 0 ? "RX_DROPPED"
                             : rule == 1 ? "RX_DROPPED or MISS" : "MISS"));
        outcomes[$sformatf("lane %0d edge %0d %s", lane, rx_edge, seen)]++;

        // a frame of the middle column is expected as it was counted
        if (rule == -1) continue;
        placed[port].before_ready = rule == 0 || (rule == 1 && seen == "RX_DROPPED");
        void'(env.model.predict(placed[port], port));
      end
    end
    env.predicting = 1'b1;
    text = "";
    foreach (outcomes[key]) text = {text, text == "" ? "" : ", ", $sformatf("%s %0d", key, outcomes[key])};
  endtask

  // the frame on each port's pins at the core reset, by its start time, ends
  // with an error character when enough of it is left to reach the pins after
  // the reset
  task check_cut_ends(bit checked[8], realtime starts[8], int ended_from, output int cut);
    cut = 0;
    foreach (checked[port]) begin
      bit found = 1'b0;
      if (!checked[port]) continue;
      for (int i = ended_from; i < env.error_ended.size(); i++) begin
        hg_frame frame = env.error_ended[i];
        if (frame.egress != port || frame.start_time != starts[port]) continue;
        found = 1'b1;
        if (frame.end_char != 8'hfe)
          tb_error($sformatf("port %0d: frame cut by the core reset ends with control 0x%02x after %0d bytes, expected an error character",
                             port, frame.end_char, frame.data.size()));
        else cut++;
      end
      if (!found)
        tb_error($sformatf("port %0d: frame on the pins at the core reset did not end with an error character",
                           port));
    end
  endtask

  // Every reset alone, with transfers in the first cycle after it. A core
  // reset in mid-traffic with a bus write, a bus read of STATUS and a host
  // frame waiting, core resets with frames on both sides of each receive
  // edge of the ready rule, and a receive reset with frames that arrive
  // while it is held. The transmit reset is tested alone by
  // reset_tx_first_cycle.
  task run_reset_first_access();
    int streams[$] = '{100, 101, 102, 103, 104, 105, 106, 107};
    bit checked[8];
    realtime starts[8];
    int ended_from;
    int near_end = 0;
    int early = 0;
    int cut;
    longint release_cycle;
    longint ready_cycles;
    longint host_after;
    longint read_after;
    bit [31:0] status;
    bit [31:0] value;
    bit [1:0] write_resp;
    bit [1:0] read_resp;
    hg_frame host_frame;
    hg_frame aimed[8];
    int placement_lane[6] = '{0, 0, 0, 4, 4, 4};
    int placement_edge[6] = '{1, 2, 3, 0, 1, 2};
    bit covered[8][6];
    int choice[8];
    int rounds = 0;
    bit all_covered = 1'b0;
    longint ready_offset;
    int dropped_at[2][6];
    int handled_at[2][6];
    int between_dropped = 0;
    int between_handled = 0;
    string placed_text = "";
    string rx_text;
    real ppm[8] = '{-200.0, -140.0, -80.0, -20.0, 40.0, 100.0, 160.0, 200.0};
    int rx_port = 6;
    virtual hg_xgmii_if link = rx_vif[rx_port];
    hg_frame rx_cut;
    hg_frame rx_inside;
    hg_frame rx_across;
    hg_frame rx_next;

    foreach (rx_vif[port]) rx_vif[port].period = 6400.0 * (1.0 + ppm[port] * 1.0e-6);
    tests.add_port_streams();
    tests.queue_traffic(5);
    env.drain(100000000.0);

    // core reset in mid-traffic, while most ports are early in a frame
    tests.queue_traffic(30, 1500);
    #(4000000.0);
    for (int polls = 0; polls < 1000 && early < 6; polls++) begin
      @(negedge ctrl_vif.clk_tx);
      #1;
      early = 0;
      foreach (env.monitors[port])
        if (env.monitors[port].state == hg_xgmii_monitor::Data && env.monitors[port].bytes.size() <= 1000)
          early++;
    end
    ended_from = env.error_ended.size();
    foreach (env.monitors[port]) begin
      hg_xgmii_monitor monitor = env.monitors[port];
      bit sending = monitor.state == hg_xgmii_monitor::Preamble || monitor.state == hg_xgmii_monitor::Data;
      checked[port] = sending && monitor.bytes.size() + 256 <= 1504;
      starts[port] = 0.0;
      if (sending) starts[port] = monitor.current.start_time;
      if (sending && !checked[port]) near_end++;
    end
    env.predicting = 1'b0;
    ctrl_vif.rst_core_n = 1'b0;
    host_frame = env.make_frame(stream_mac(103), HostPort, 100);
    env.bus.timeout_cycles = 40000;
    fork
      watch_ready_outputs(1'b1, 1'b1);
      env.bus.write_order(RegIrqEnable, 32'h0000_0400, AddressWithData, write_resp);
      env.bus.read_resp(RegStatus, status, read_resp);
      begin
        repeat (50) @(posedge ctrl_vif.clk_core);
        foreach (env.drivers[port]) env.drivers[port].pending.delete();
        #(2000000.0);
        env.model.forget_all();
        env.model.reset_config();
        foreach (env.monitors[port]) env.monitors[port].stray_characters = 0;
        env.predicting = 1'b1;
        env.host_driver.send(host_frame);
        repeat (8) @(negedge ctrl_vif.clk_core);
        if (axil_vif.awvalid !== 1'b1 || axil_vif.wvalid !== 1'b1 || axil_vif.arvalid !== 1'b1
            || host_in_vif.tvalid !== 1'b1)
          tb_error("bus write, bus read or host frame not waiting at the release");
        release_cycle = ctrl_vif.core_cycles;
        ctrl_vif.rst_core_n = 1'b1;
      end
    join
    env.bus.timeout_cycles = 20000;
    expect_ready_low("core reset in mid-traffic");
    ready_cycles = first_ready - release_cycle;
    host_after = host_cycle - first_ready;
    read_after = read_cycle - first_ready;
    if (ready_cycles > 8400)
      tb_error($sformatf("first ready output %0d core cycles after the release, expected at most 8,400",
                         ready_cycles));
    if (write_address_cycle != first_ready || write_data_cycle != first_ready)
      tb_error($sformatf("waiting write taken in core cycles %0d and %0d (address, data), the first ready output in %0d",
                         write_address_cycle, write_data_cycle, first_ready));
    if (write_resp != 2'b00 || read_resp != 2'b00)
      tb_error($sformatf("first write and read after the core reset: responses %0d and %0d", write_resp,
                         read_resp));
    if (!status[0])
      tb_error($sformatf("STATUS 0x%08x without READY, read taken %0d cycles after the first ready output",
                         status, read_after));
    env.api.calibrate_time();
    env.bus.read(RegIrqEnable, value);
    if (value != 32'h0000_0400)
      tb_error($sformatf("IRQ_ENABLE 0x%08x after the write of the first ready cycle", value));
    env.bus.write(RegIrqEnable, 32'h0);
    check_cut_ends(checked, starts, ended_from, cut);
    tests.add_port_streams();
    tests.queue_traffic(3);
    tests.finish_and_check(streams);

    // core reset alone, a frame on every port at a lane and receive edge
    // around the end of initialization, until every port has had each
    // placement; the READY edge is predicted from the reset before
    ready_offset = ready_cycles;
    while (!all_covered && rounds < 10) begin
      rounds++;
      foreach (choice[port])
        for (int step = 0; step < 6; step++) begin
          choice[port] = (rounds + port + step) % 6;
          if (!covered[port][choice[port]]) break;
        end
      env.predicting = 1'b0;
      ctrl_vif.rst_core_n = 1'b0;
      env.bus.timeout_cycles = 40000;
      fork
        watch_ready_outputs(1'b0, 1'b0);
        env.bus.write_order(RegIrqEnable, 32'h0, AddressWithData, write_resp);
        begin
          repeat (50) @(posedge ctrl_vif.clk_core);
          env.model.forget_all();
          env.model.reset_config();
          @(negedge ctrl_vif.clk_core);
          release_cycle = ctrl_vif.core_cycles;
          ctrl_vif.rst_core_n = 1'b1;
          foreach (aimed[port]) begin
            automatic int index = port;
            aimed[index] = env.make_frame(stream_mac(100 + index), index, 100);
            fork
              aim_rx_frame(index, release_cycle + ready_offset, placement_edge[choice[index]],
                           placement_lane[choice[index]], aimed[index]);
            join_none
          end
        end
      join
      env.bus.timeout_cycles = 20000;
      expect_ready_low("core reset alone");
      foreach (aimed[port]) wait (aimed[port].start_time != 0.0);
      #(1000000.0);
      env.api.calibrate_time();
      foreach (aimed[port]) begin
        int lane = aimed[port].start_lane;
        int rx_edge = ready_edge_of(port, aimed[port]);
        int rule = ready_rule(lane, rx_edge);
        real after_ps = aimed[port].start_time - (lane == 4 ? 3200.0 : 0.0) - bus_ready_edge;
        hg_counter_t dropped;
        hg_counter_t missed;
        bit was_dropped;
        string seen;
        env.api.read_counter(0, 16 * port + ReasonRxDropped, dropped);
        env.api.read_counter(0, 16 * port + ReasonMiss, missed);
        was_dropped = dropped.frames != 0;
        seen = dropped.frames == 1 && missed.frames == 0 ? "RX_DROPPED"
            : dropped.frames == 0 && missed.frames == 1 ? "MISS"
            : $sformatf("%0d RX_DROPPED and %0d MISS", dropped.frames, missed.frames);
        tb_info($sformatf("port %0d: start on lane %0d sampled at receive edge %0d, %.0f ps after the READY edge, %s",
                          port, lane, rx_edge, after_ps, seen));
        if (lane == placement_lane[choice[port]] && rx_edge == placement_edge[choice[port]])
          covered[port][choice[port]] = 1'b1;
        if (rx_edge >= -1 && rx_edge <= 4) begin
          if (was_dropped) dropped_at[lane / 4][rx_edge + 1]++;
          else handled_at[lane / 4][rx_edge + 1]++;
        end
        if (rule == 0 && seen != "RX_DROPPED")
          tb_error($sformatf("port %0d: start on lane %0d sampled at receive edge %0d after the READY edge counted as %s, expected RX_DROPPED",
                             port, lane, rx_edge, seen));
        if (rule == 2 && seen != "MISS")
          tb_error($sformatf("port %0d: start on lane %0d sampled at receive edge %0d after the READY edge counted as %s, expected MISS",
                             port, lane, rx_edge, seen));
        if (rule == 1 && seen != "RX_DROPPED" && seen != "MISS")
          tb_error($sformatf("port %0d: start on lane %0d sampled at receive edge %0d after the READY edge counted as %s, expected RX_DROPPED or MISS",
                             port, lane, rx_edge, seen));
        if (rule == 1 && was_dropped) between_dropped++;
        if (rule == 1 && !was_dropped) between_handled++;

        // a frame of the middle column is expected as it was counted
        aimed[port].before_ready = rule == 0 || (rule == 1 && was_dropped);
        void'(env.model.predict(aimed[port], port));
      end
      ready_offset = bus_ready - release_cycle;
      env.predicting = 1'b1;
      tests.add_port_streams();
      tests.queue_traffic(2);
      tests.finish_and_check(streams);
      all_covered = 1'b1;
      foreach (covered[port, placement]) if (!covered[port][placement]) all_covered = 1'b0;
    end
    if (!all_covered)
      tb_error($sformatf("frames not placed at every lane and edge of the ready rule on every port in %0d resets",
                         rounds));
    foreach (dropped_at[index, slot])
      if (dropped_at[index][slot] + handled_at[index][slot] != 0)
        placed_text = {placed_text, placed_text == "" ? "" : ", ",
                       $sformatf("lane %0d edge %0d %0d dropped %0d handled", 4 * index, slot - 1,
                                 dropped_at[index][slot], handled_at[index][slot])};

    // receive reset of one port in mid-traffic, while the others forward
    for (int other = 0; other < 8; other++) begin
      if (other == rx_port) continue;
      for (int i = 0; i < 12; i++)
        env.drivers[other].send(env.make_frame(stream_mac(100 + (other + 1) % 8), other,
                                               60 + $urandom_range(600)));
    end
    rx_cut = env.make_frame(stream_mac(100 + (rx_port + 1) % 8), rx_port, 1500);
    rx_cut.allow_extra = 16'(1 << ReasonTruncated);
    rx_inside = env.make_frame(stream_mac(100 + (rx_port + 1) % 8), rx_port, 100);
    rx_inside.unseen = 1'b1;
    rx_across = env.make_frame(stream_mac(100 + (rx_port + 1) % 8), rx_port, 1000);
    rx_across.unseen = 1'b1;
    rx_next = env.make_frame(stream_mac(100 + (rx_port + 1) % 8), rx_port, 200);
    env.drivers[rx_port].send(rx_cut);
    wait (rx_cut.start_time != 0.0);
    #(500000.0);
    link.rst_n = 1'b0;
    @(negedge link.clk);
    env.drivers[rx_port].lanes.delete();
    env.drivers[rx_port].send(rx_inside);
    env.drivers[rx_port].send(rx_across);
    wait (rx_across.start_time != 0.0);
    repeat (20) @(negedge link.clk);
    link.rst_n = 1'b1;
    env.drivers[rx_port].send(rx_next);
    tests.finish_and_check(streams);
    tests.check_link_errors();
    foreach (env.model.expects[i])
      if (env.model.expects[i].frame == rx_next && env.model.expects[i].delivered != 9'(1 << ((rx_port + 1) % 8)))
        tb_error($sformatf("port %0d: frame after the frames lost in its receive reset delivered to 0x%03x",
                           rx_port, env.model.expects[i].delivered));

    // receive resets of idle ports, frames around the end of the link-up
    run_rx_reset_rule(rx_text);
    tests.queue_traffic(2);
    tests.finish_and_check(streams);

    tests.results = $sformatf(
        "ready %0d cycles after the core release, bus read %0d and host beat %0d cycles after the waiting write, %0d cut frames ended with an error character (%0d near their end not checked), XGMII starts by lane and receive edge after the READY edge at -200 to +200 ppm: %s, middle column %0d dropped %0d handled, in %0d resets; after receive resets, by lane and receive edge: %s",
        ready_cycles, read_after, host_after, cut, near_end, placed_text, between_dropped,
        between_handled, rounds, rx_text);
  endtask

  // Shortest frames. With 0 to 2 bytes after the SFD and 5-byte gaps a frame
  // takes two words and keeps its start lane. With 3 to 6 bytes it takes two
  // and a half, and the next start moves to the other lane.
  function hg_frame tiny_frame(int port);
    hg_bytes_t bytes;
    hg_frame frame;
    int wire_bytes = $urandom_range(7) == 0 ? 3 + $urandom_range(3) : $urandom_range(2);
    for (int i = 0; i + 4 < wire_bytes; i++) bytes.push_back(8'($urandom));
    frame = new(bytes);
    frame.id = env.next_id++;
    frame.wire_length = wire_bytes;
    if ($urandom_range(9) == 0) frame.bad_preamble = 1'b1;
    else if ($urandom_range(29) == 0) frame.bad_sfd = 1'b1;
    return frame;
  endfunction

  // Shortest frames at 5-byte gaps on every port from the first receive edge
  // after a core reset to well after STATUS.READY. The RX_DROPPED count of each port
  // must match the frames sampled before the initialization edges of the table
  // of frames at the end of a reset, with those of its middle column taken
  // either way. The model judges every frame sampled after those edges.
  task run_rx_dropped_init();
    int ppm[8] = '{-200, -120, -40, 0, 30, 90, 160, 200};
    int streams[$] = '{100, 101, 102, 103, 104, 105, 106, 107};
    realtime after_ready = 3000000.0;
    hg_frame sent[8][$];
    realtime edges[8][$];
    realtime release_time;
    realtime ready_edge = 0.0;
    longint release_cycle;
    longint ready_cycle;
    bit feeding = 1'b1;
    bit recording = 1'b1;
    bit [31:0] status;
    bit [1:0] status_resp;
    int during[8];
    int dropped_low[8];
    int middle[8];
    int later[8];
    int fewest = -1;
    string counts = "";

    foreach (rx_vif[port]) rx_vif[port].period = 6400.0 * (1.0 + real'(ppm[port]) * 1.0e-6);
    #(1000000.0);

    env.predicting = 1'b0;
    ctrl_vif.rst_core_n = 1'b0;
    repeat (50) @(posedge ctrl_vif.clk_core);
    env.model.forget_all();
    env.model.reset_config();

    // the first start of each port is in the word sampled at the first
    // receive edge after the release, which may be driven inside the reset
    @(negedge ctrl_vif.clk_core);
    release_time = $realtime + 4.0 * ctrl_vif.core_period;
    foreach (env.drivers[port]) begin
      env.drivers[port].shortest_gaps = 1'b1;
      for (int i = 0; i < 6; i++) begin
        hg_frame frame = tiny_frame(port);
        if (i == 0)
          frame.not_before = release_time - rx_vif[port].period / 2.0 + 0.001 - env.drivers[port].link_delay;
        sent[port].push_back(frame);
        env.drivers[port].send(frame);
      end
    end
    foreach (env.drivers[index]) begin
      automatic int port = index;
      fork
        while (recording) begin
          @(posedge rx_vif[port].clk);
          edges[port].push_back($realtime);
          while (feeding && env.drivers[port].pending.size() < 4) begin
            hg_frame frame = tiny_frame(port);
            sent[port].push_back(frame);
            env.drivers[port].send(frame);
          end
        end
      join_none
    end
    repeat (4) @(negedge ctrl_vif.clk_core);
    release_cycle = ctrl_vif.core_cycles;
    ctrl_vif.rst_core_n = 1'b1;
    if ($realtime > release_time + 1.0 || $realtime < release_time - 1.0)
      tb_error($sformatf("core reset released at %.3f ps, planned for %.3f ps", $realtime, release_time));

    // a STATUS read waits through the initialization
    env.bus.timeout_cycles = 40000;
    fork
      env.bus.read_resp(RegStatus, status, status_resp);
      while (ready_edge == 0.0) begin
        realtime core_edge;
        @(posedge ctrl_vif.clk_core);
        core_edge = $realtime;
        @(negedge ctrl_vif.clk_core);
        #2;
        if (axil_vif.arready || axil_vif.awready || axil_vif.wready) begin
          ready_edge = core_edge;
          ready_cycle = ctrl_vif.core_cycles;
        end
      end
    join
    env.bus.timeout_cycles = 20000;
    if (status_resp != 2'b00 || !status[0])
      tb_error($sformatf("STATUS read through the initialization: 0x%08x, response %0d", status,
                         status_resp));
    while ($realtime < ready_edge + after_ready) @(negedge ctrl_vif.clk_core);
    feeding = 1'b0;
    while (!env.drivers_idle()) @(negedge ctrl_vif.clk_core);
    recording = 1'b0;
    foreach (env.drivers[port]) env.drivers[port].shortest_gaps = 1'b0;
    #(2000000.0);
    env.api.calibrate_time();

    foreach (sent[port]) begin
      realtime first_sampled = sent[port][0].start_time - (sent[port][0].start_lane == 4 ? 3200.0 : 0.0);
      int edge_one = 0;
      int nearest = 0;
      int middle_frame = -1;
      hg_counter_t counter;
      if (first_sampled <= release_time || first_sampled - rx_vif[port].period > release_time)
        tb_error($sformatf("port %0d: first start sampled %.0f ps after the core release, not at the first receive edge",
                           port, first_sampled - release_time));
      while (edge_one < edges[port].size() && edges[port][edge_one] <= ready_edge) edge_one++;

      // lane 0 is dropped up to edge 1 and either at edge 2, lane 4 is
      // dropped before edge 1 and either at edge 1
      foreach (sent[port][i]) begin
        hg_frame frame = sent[port][i];
        realtime sampled = frame.start_time - (frame.start_lane == 4 ? 3200.0 : 0.0);
        int last_dropped = frame.start_lane == 4 ? 0 : 1;
        int receive_edge;
        bit bad = frame.bad_preamble || frame.bad_sfd;
        while (nearest < edges[port].size() && edges[port][nearest] < sampled - 1.0) nearest++;
        if (nearest >= edges[port].size() || edges[port][nearest] > sampled + 1.0)
          tb_error($sformatf("port %0d: no receive edge recorded at %.3f ps for %s", port, sampled,
                             frame.describe()));
        receive_edge = nearest - edge_one + 1;
        frame.before_ready = receive_edge <= last_dropped;
        if (receive_edge <= last_dropped) begin
          during[port]++;
          dropped_low[port]++;
        end else if (receive_edge == last_dropped + 1) begin
          during[port]++;
          if (bad) dropped_low[port]++;
          else begin
            middle[port]++;
            middle_frame = i;
          end
        end else begin
          later[port]++;
          if (bad) dropped_low[port]++;
        end
      end

      env.api.read_counter(0, 16 * port + ReasonRxDropped, counter);
      if (counter.frames < dropped_low[port] || counter.frames > dropped_low[port] + middle[port]
          || counter.bytes != 0)
        tb_error($sformatf("port %0d: RX_DROPPED %0d frames %0d bytes, expected %0d to %0d frames and no bytes (%0d frames sampled in the initialization)",
                           port, counter.frames, counter.bytes, dropped_low[port],
                           dropped_low[port] + middle[port], during[port]));
      if (middle_frame >= 0) sent[port][middle_frame].before_ready = counter.frames > dropped_low[port];
      if (fewest < 0 || during[port] < fewest) fewest = during[port];
      if (port != 0) counts = {counts, ", "};
      counts = {counts, $sformatf("%0d/%0d/%0d/%0d", during[port], middle[port], later[port],
                                  counter.frames)};
      foreach (sent[port][i]) void'(env.model.predict(sent[port][i], port));
    end
    if (fewest < 512)
      tb_error($sformatf("only %0d frames on a port in the initialization, at least 512 wanted", fewest));
    env.predicting = 1'b1;
    tests.finish_and_check(streams);

    // forwarding after the runts
    tests.add_port_streams();
    tests.queue_traffic(3);
    tests.finish_and_check(streams);

    tests.results = $sformatf(
        "ready %0d core cycles after the release, per port frames in the initialization/in the middle column/after it/RX_DROPPED: %s",
        ready_cycle - release_cycle, counts);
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
