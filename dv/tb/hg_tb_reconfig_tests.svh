class hg_reconfig_tests;
  hg_tests        tests;
  hg_env          env;
  hg_tt_tests     dispatch;
  hg_tt_model     tt;
  hg_tt_api       sched;
  hg_reconfig_api api;
  hg_axil_bfm     bus;

  // schedule of every cycle: the first one, then one per activation
  hg_schedule     schedules      [$];
  int             first_schedule;
  longint         boundaries     [$];
  int             boundary_plan  [$];
  int             union_streams  [$];
  longint         traffic_until;
  longint         quiet_cycles   [$];

  function new(hg_tests base);
    tests    = base;
    env      = base.env;
    dispatch = new(base);
    tt       = dispatch.tt;
    sched    = dispatch.sched;
    bus      = env.bus;
    api      = new(env, sched);
  endfunction

  task run(string name);
    case (name)
      "reconfig_target": run_target();
      "reconfig_corners": run_corners();
      "reconfig_refusals": run_refusals();
      default: tb_error($sformatf("unknown test %s", name));
    endcase
  endtask

  function real cycle_start(longint cycle);
    return real'(cycle) * real'(tt.cycle_len);
  endfunction

  function int schedule_of(longint cycle);
    int plan = first_schedule;
    foreach (boundaries[i]) if (cycle >= boundaries[i]) plan = boundary_plan[i];
    return plan;
  endfunction

  function bit quiet(longint cycle);
    foreach (quiet_cycles[i]) if (quiet_cycles[i] == cycle) return 1'b1;
    return 1'b0;
  endfunction

  task clear_irq();
    bit [31:0] value;
    api.take_irq(value);
  endtask

  // one frame per stream of the cycle's schedule, inside its window, sent by a port that
  // the stream does not leave on and that has no other TT frame to send at the time
  task traffic(longint first_cycle, bit long_frames[int]);
    for (longint cycle = first_cycle; cycle <= traffic_until; cycle++) begin
      hg_schedule plan;
      real busy[MacPorts];
      dispatch.wait_ns(cycle_start(cycle) - 3000.0);
      if (cycle > traffic_until) break;
      // cycles left behind by a forward time set get no frames
      if (quiet(cycle) || cycle_start(cycle) < api.now_ns() + 1000.0) continue;
      plan = schedules[schedule_of(cycle)];
      foreach (busy[port]) busy[port] = 0.0;
      foreach (plan.records[stream]) begin
        hg_stream_rec_t record = plan.records[stream];
        int length = long_frames.exists(stream) ? 1500 : $urandom_range(1500, 60);
        real earliest = cycle_start(
            cycle
        ) + real'(record.window_open) + 200.0 + real'($urandom_range(
            record.window_close - record.window_open - 1700
        ));
        // a BE frame may be on the wire ahead of the TT frame
        real latest = cycle_start(cycle) + real'(record.window_close) - 1400.0;
        int source = -1;
        real due = 0.0;
        for (int k = 0; k < MacPorts && source < 0; k++) begin
          int  port = (stream + 3 + k) % MacPorts;
          real start = busy[port] > earliest ? busy[port] : earliest;
          if (record.port_mask[port] || start > latest) continue;
          source = port;
          due = start;
        end
        if (source < 0) begin
          tb_error($sformatf("no source port for stream %0d in cycle %0d", stream, cycle));
          continue;
        end
        busy[source] = due + 0.8 * real'(length + 12) + 1400.0;
        dispatch.send_tt_at(source, env.make_frame(dispatch.tt_mac(stream), source, length, 1),
                            due);
      end
    end
  endtask

  // the slots of streams that the new bank no longer routes are emptied by the scrubber
  task scrub_after(longint boundary);
    dispatch.wait_ns(cycle_start(boundary) + 3000.0);
    tt.advance_all(api.now_ns());
    foreach (union_streams[i])
      tt.scrub(union_streams[i], env.model.streams[tt.bank_of(boundary)][union_streams[i]]);
  endtask

  // a commit of the next schedule into the shadow bank, armed so that it activates
  task commit_plan(int plan, longint boundary, string what, bit scrub = 1'b1);
    api.expect_commit(boundary, SchedResultArmed, what);
    tt.activations.push_back(boundary);
    boundaries.push_back(boundary);
    boundary_plan.push_back(plan);
    if (scrub)
      fork
        scrub_after(boundary);
      join_none
  endtask

  // returns when the bank was first seen writable
  task wait_writable(int bank, output real seen_ns);
    bit [31:0] value;
    int unsigned polls = 0;
    do begin
      api.read_status(value);
      polls++;
    end while (!value[8+bank] && polls < 20000);
    seen_ns = api.now_ns();
    if (!value[8+bank]) tb_error($sformatf("bank %0d never becomes writable", bank));
  endtask

  task check_activation(longint boundary, int bank, string what);
    bit [31:0] value;
    api.expect_result(SchedResultActivated, what);
    bus.read(RegActivatedCycle, value);
    if (value != 32'(boundary))
      tb_error($sformatf("%s: ACTIVATED_CYCLE %0d, expected %0d", what, value, boundary));
    bus.read(RegSchedStatus, value);
    if (value[5] != bank[0])
      tb_error($sformatf("%s: active bank %0d after the activation", what, value[5]));
    api.expect_irq(IrqCommitActivated, 1'b1, what);
  endtask

  // copies of the frames of streams in every schedule, sent and lost
  function void count_common(int streams[$], output int sent, output int lost);
    sent = 0;
    lost = 0;
    foreach (env.model.expects[i]) begin
      hg_expect outcome = env.model.expects[i];
      bit common = 1'b0;
      foreach (streams[j]) if (streams[j] == outcome.stream) common = 1'b1;
      if (!common) continue;
      if (outcome.final_reason != ReasonForwarded || (outcome.mask & ~outcome.delivered) != 0)
        tb_info($sformatf(
                "%s of stream %0d arriving at %.1f ns (cycle %0d): %s, sent on 0x%03x of 0x%03x",
                outcome.frame.describe(),
                outcome.stream,
                outcome.arrival_ns,
                tt.cycle_of(
                    outcome.arrival_ns
                ),
                hg_reason_e'(outcome.final_reason),
                outcome.delivered,
                outcome.mask
                ));
      if (outcome.final_reason != ReasonForwarded) begin
        lost++;
        continue;
      end
      sent += $countones(outcome.delivered);
      lost += $countones(outcome.mask & ~outcome.delivered);
    end
  endfunction

  // the requirements' reconfiguration target

  function void build_target_schedules();
    hg_schedule maintenance = new("maintenance");
    hg_schedule flight = new("flight");
    hg_schedule degraded = new("degraded");

    // in every schedule, 700 unchanged, 701 and 702 with windows moved across the cycle
    // (702 sent in the cycle after its window), 703 on two ports, 704 on changing ports
    // and 705 before its window
    maintenance.add_stream(700, 9'h001, 3000, 5500);
    flight.add_stream(700, 9'h001, 3000, 5500);
    degraded.add_stream(700, 9'h001, 3000, 5500);
    maintenance.add_entry(0, 9000, 700);
    flight.add_entry(0, 9000, 700);
    degraded.add_entry(0, 9000, 700);

    maintenance.add_stream(701, 9'h002, 4000, 6500);
    flight.add_stream(701, 9'h002, 14000, 16500);
    degraded.add_stream(701, 9'h002, 8000, 10500);
    maintenance.add_entry(1, 10000, 701);
    flight.add_entry(1, 20000, 701);
    degraded.add_entry(1, 14000, 701);

    maintenance.add_stream(702, 9'h004, 15000, 17500);
    flight.add_stream(702, 9'h004, 19000, 21500);
    degraded.add_stream(702, 9'h004, 10000, 12500);
    maintenance.add_entry(2, 2000, 702);
    flight.add_entry(2, 5000, 702);
    degraded.add_entry(2, 3000, 702);

    maintenance.add_stream(703, 9'h018, 6000, 8500);
    flight.add_stream(703, 9'h018, 6000, 8500);
    degraded.add_stream(703, 9'h018, 6000, 8500);
    maintenance.add_entry(3, 11000, 703);
    maintenance.add_entry(4, 12000, 703);
    flight.add_entry(3, 16000, 703);
    flight.add_entry(4, 19000, 703);
    degraded.add_entry(3, 21000, 703);
    degraded.add_entry(4, 14000, 703);

    maintenance.add_stream(704, 9'h020, 8000, 10500);
    flight.add_stream(704, 9'h060, 8000, 10500);
    degraded.add_stream(704, 9'h040, 12000, 14500);
    maintenance.add_entry(5, 15000, 704);
    flight.add_entry(5, 17000, 704);
    flight.add_entry(6, 19000, 704);
    degraded.add_entry(6, 20000, 704);

    maintenance.add_stream(705, 9'h080, 18000, 20500);
    flight.add_stream(705, 9'h080, 18000, 20500);
    degraded.add_stream(705, 9'h080, 18000, 20500);
    maintenance.add_entry(7, 1500, 705);
    flight.add_entry(7, 4000, 705);
    degraded.add_entry(7, 2500, 705);

    // streams added and removed: 710 in maintenance and degraded, 711 in flight, 712 in
    // degraded, and 713 in maintenance, sent in the cycle after its window
    maintenance.add_stream(710, 9'h040, 2000, 4500);
    degraded.add_stream(710, 9'h040, 2000, 4500);
    maintenance.add_entry(6, 7000, 710);
    degraded.add_entry(6, 7000, 710);
    flight.add_stream(711, 9'h081, 11000, 13500);
    flight.add_entry(0, 17000, 711);
    flight.add_entry(7, 16000, 711);
    degraded.add_stream(712, 9'h004, 16000, 18500);
    degraded.add_entry(2, 22000, 712);
    maintenance.add_stream(713, 9'h002, 19000, 21500);
    maintenance.add_entry(1, 1000, 713);

    // the outer PCP of 702 and 705 is rewritten differently in each schedule, so a frame
    // that waits across an activation shows the record of its own epoch
    maintenance.records[702].pcp_rewrite = 1'b1;
    maintenance.records[702].pcp = 3'd5;
    flight.records[702].pcp_rewrite = 1'b1;
    flight.records[702].pcp = 3'd3;
    maintenance.records[705].pcp_rewrite = 1'b1;
    maintenance.records[705].pcp = 3'd6;
    degraded.records[705].pcp_rewrite = 1'b1;
    degraded.records[705].pcp = 3'd1;

    schedules = '{maintenance, flight, degraded};
    union_streams = '{700, 701, 702, 703, 704, 705, 710, 711, 712, 713};
  endfunction

  task run_target();
    int commits;
    real retire_min = 1.0e9;
    real retire_max = 0.0;
    real validate_max = 0.0;
    int plan = 0;
    int common[$] = '{700, 701, 702, 703, 704, 705};
    int streams[$];
    int code;
    int sent;
    int lost;
    int scrubbed = 0;
    int be_offered;
    int be_forwarded;
    int be_refused;
    int be_copies;
    bit long_frames[int];
    longint first_cycle;
    longint stop_cycle;
    if (!$value$plusargs("COMMITS=%d", commits)) commits = 20;
    dispatch.setup(25000);
    build_target_schedules();

    // best effort at line rate, port p to port p + 1, with the same record in both banks
    tests.add_port_streams();
    for (int port = 0; port < AllPorts; port++) begin
      env.api.write_stream(1, 100 + port, env.model.streams[0][100+port], code);
      if (code != TblOk)
        tb_error($sformatf("STREAM_WRITE %0d bank 1: status %0d", 100 + port, code));
      streams.push_back(100 + port);
    end
    foreach (union_streams[i]) begin
      env.api.insert_key(dispatch.tt_mac(union_streams[i]), 12'd1, union_streams[i], code);
      if (code != TblOk)
        tb_error($sformatf("INSERT stream %0d: status %0d", union_streams[i], code));
      streams.push_back(union_streams[i]);
    end

    // every egress port has entries in some schedule, whose guards and TT frames can hold back
    // the BE0 load of its source
    env.model.buffer_may_drop = 1'b1;

    // maintenance in bank 0 to start with
    api.load(0, schedules[0], union_streams);
    api.validate_expect(0, 1'b0, 0, "maintenance in bank 0");
    first_schedule = 0;
    first_cycle = api.cycle_now() + 2;
    for (int port = 0; port < MacPorts; port++) begin
      dispatch.feeds[port].be_mac = stream_mac(100 + (port + 1) % MacPorts);
      dispatch.feeds[port].be_on  = 1'b1;
    end
    // every entry of the first cycle lies inside the start's margin
    sched.start(0, cycle_start(first_cycle) + 10000.0);
    traffic_until = 64'h7fff_ffff;
    fork
      traffic(first_cycle + 1, long_frames);
    join_none

    // maintenance, flight, degraded and round again, each loaded into the shadow bank once
    // the retire interval of the last activation is over
    for (int k = 0; k < commits; k++) begin
      int shadow = 1 - tt.bank_of(api.cycle_now());
      longint now_cycle;
      longint boundary;
      real position;
      real seen_ns;
      plan = (plan + 1) % 3;
      wait_writable(shadow, seen_ns);
      if (k > 0) begin
        real retire_ns = seen_ns - cycle_start(boundaries[$]);
        if (retire_ns < retire_min) retire_min = retire_ns;
        if (retire_ns > retire_max) retire_max = retire_ns;
        if (retire_ns < real'(RcRetireNs) - 10.0 || retire_ns > real'(RcRetireNs) + 400.0)
          tb_error($sformatf("bank %0d writable %.1f ns after the activation", shadow, retire_ns));
      end
      api.load(shadow, schedules[plan], union_streams);
      api.validate_expect(shadow, 1'b1, 1 - shadow, $sformatf(
                          "%s in bank %0d", schedules[plan].name, shadow));
      if (api.validate_ns > validate_max) validate_max = api.validate_ns;
      now_cycle = api.cycle_now();
      position  = api.now_ns() - cycle_start(now_cycle);
      boundary  = now_cycle + (position < real'(tt.cycle_len) - 8000.0 ? 1 : 2);
      commit_plan(plan, boundary, $sformatf("commit %0d (%s)", k + 1, schedules[plan].name));
      dispatch.wait_ns(cycle_start(boundary) + 600.0);
      check_activation(boundary, shadow, $sformatf("commit %0d", k + 1));
    end

    // two more cycles of traffic, then stop after the last frames sent a cycle late
    traffic_until = api.cycle_now() + 2;
    stop_cycle = traffic_until + 2;
    sched.stop(cycle_start(stop_cycle) + 23500.0);
    dispatch.stop_feeds();
    dispatch.finish(streams);
    tests.check_link_errors();
    count_common(common, sent, lost);
    foreach (tt.scrubbed[port]) scrubbed += int'(tt.scrubbed[port].frames);
    tests.stream_figures('{100, 101, 102, 103, 104, 105, 106, 107, 108}, be_offered, be_forwarded,
                         be_refused, be_copies);
    tests.check_captured(be_copies + int'(tt.launched.sum()), "BE copies and TT frames");
    tests.results = $sformatf(
        {
          "%0d commits among 3 schedules; BE frames offered %0d, forwarded %0d, refused by buffer ",
          "admission %0d; TT frames sent %0d, of streams in every schedule sent %0d and lost %0d; ",
          "unexpected frames (duplicates included) %0d; TT frames away from their entry time %0d; ",
          "TT frames scrubbed %0d; worst start error per port (frames early/late ns) %s; ",
          "retired bank writable %.0f to %.0f ns after the activation (polled); ",
          "longest validation %.1f us"
        },
        boundaries.size(),
        be_offered,
        be_forwarded,
        be_refused,
        tt.launched.sum(),
        sent,
        lost,
        env.model.unexpected,
        tt.off_time,
        scrubbed,
        tt.accuracy_text(),
        retire_min,
        retire_max,
        validate_max / 1000.0
    );
    if (lost != 0) tb_error($sformatf("%0d TT frames of streams in every schedule lost", lost));
    if (boundaries.size() != commits) tb_error("not every commit was activated");
  endtask

  // activation under a frame in flight, a held time set, a deleted stream and loss of sync

  function void build_corner_schedules();
    hg_schedule first = new("first");
    hg_schedule second = new("second");

    // 720 sends a 1,500-byte frame at 24,000 ns that is still on the wire at the boundary,
    // and the first entry of the other schedule (721) is placed at the spacing limit
    first.add_stream(720, 9'h001, 10000, 12500);
    second.add_stream(720, 9'h001, 10000, 12500);
    first.add_entry(0, 24000, 720);
    second.add_entry(0, 15000, 720);
    first.add_stream(721, 9'h001, 18000, 20500);
    second.add_stream(721, 9'h001, 18000, 20500);
    first.add_entry(0, 2000, 721);
    second.add_entry(0, 236, 721);

    // 722 waits in its slots for the next cycle, and the other schedule deletes it
    first.add_stream(722, 9'h018, 15000, 17500);
    first.add_entry(3, 1000, 722);
    first.add_entry(4, 3000, 722);

    // 725 is handled before the start of its cycle in both schedules
    first.add_stream(725, 9'h040, 12000, 14500);
    second.add_stream(725, 9'h040, 12000, 14500);
    first.add_entry(6, 100, 725);
    second.add_entry(6, 100, 725);

    // the same pair at the spacing limit inside one table, 726 sending 1,500-byte frames
    first.add_stream(726, 9'h080, 2000, 4500);
    second.add_stream(726, 9'h080, 2000, 4500);
    first.add_stream(727, 9'h080, 3000, 5500);
    second.add_stream(727, 9'h080, 3000, 5500);
    first.add_entry(7, 10000, 726);
    second.add_entry(7, 10000, 726);
    first.add_entry(7, 11236, 727);
    second.add_entry(7, 11236, 727);

    first.add_stream(724, 9'h020, 5000, 7500);
    second.add_stream(724, 9'h020, 5000, 7500);
    first.add_entry(5, 12000, 724);
    second.add_entry(5, 12000, 724);
    schedules = '{first, second};
    union_streams = '{720, 721, 722, 724, 725, 726, 727};
  endfunction

  // loads the plan into the shadow bank once the last retire interval is over
  task prepare(int plan, string what);
    int  shadow = 1 - tt.bank_of(api.cycle_now());
    real seen_ns;
    wait_writable(shadow, seen_ns);
    api.load(shadow, schedules[plan], union_streams);
    api.validate_expect(shadow, 1'b1, 1 - shadow, what);
  endtask

  task set_sync(bit enable);
    sched.write_control(enable, tt.bank_of(api.cycle_now()), 1'b1);
    tt.synced = !enable;
  endtask

  task run_corners();
    int streams[$];
    int code;
    bit long_frames[int];
    longint first_cycle;
    longint boundary;
    longint stop_cycle;
    longint unsigned set_ns;
    real flip_sim;
    real held_error;
    bit [31:0] value;
    int scrubbed_722;
    hg_sync_close_points closes = new(env.model);
    dispatch.setup(25000);
    build_corner_schedules();
    long_frames[720] = 1'b1;
    long_frames[726] = 1'b1;

    tests.add_port_streams();
    for (int port = 0; port < AllPorts; port++) begin
      env.api.write_stream(1, 100 + port, env.model.streams[0][100+port], code);
      if (code != TblOk)
        tb_error($sformatf("STREAM_WRITE %0d bank 1: status %0d", 100 + port, code));
      streams.push_back(100 + port);
    end
    foreach (union_streams[i]) begin
      env.api.insert_key(dispatch.tt_mac(union_streams[i]), 12'd1, union_streams[i], code);
      if (code != TblOk)
        tb_error($sformatf("INSERT stream %0d: status %0d", union_streams[i], code));
      streams.push_back(union_streams[i]);
    end

    // the guards of an egress port's entries, or of its empty table before each cycle start,
    // can hold back the BE0 load of its source
    env.model.buffer_may_drop = 1'b1;
    api.load(0, schedules[0], union_streams);
    api.validate_expect(0, 1'b0, 0, "first schedule in bank 0");
    first_schedule = 0;
    first_cycle = api.cycle_now() + 2;
    for (int port = 0; port < MacPorts; port++) begin
      dispatch.feeds[port].be_mac = stream_mac(100 + (port + 1) % MacPorts);
      dispatch.feeds[port].be_on  = 1'b1;
    end
    sched.start(0, cycle_start(first_cycle) + 20000.0);
    traffic_until = 64'h7fff_ffff;
    fork
      traffic(first_cycle + 1, long_frames);
    join_none

    // a frame of 720 in flight at the boundary, and two frames of 722 left in each of their
    // slots when the new bank deletes the stream
    prepare(1, "second schedule, 722 deleted");
    boundary = api.cycle_now() + 2;
    dispatch.send_tt_at(6, env.make_frame(dispatch.tt_mac(722), 6, 300), cycle_start(boundary - 1
                        ) + 15500.0);
    commit_plan(1, boundary, "commit with a frame in flight at the boundary");
    dispatch.wait_ns(cycle_start(boundary) + 600.0);
    check_activation(boundary, 1, "activation with a frame in flight");
    dispatch.wait_ns(cycle_start(boundary) + 120000.0);
    scrubbed_722 = int'(tt.scrubbed[3].frames + tt.scrubbed[4].frames);
    for (int port = 3; port <= 4; port++) begin
      hg_counter_t counter;
      env.api.read_counter(1, EgressKinds * port + KindScrubbed, counter);
      if (counter.frames != tt.scrubbed[port].frames)
        tb_error($sformatf(
                 "port %0d: SCRUBBED %0d frames 120 us after the activation, expected %0d",
                 port,
                 counter.frames,
                 tt.scrubbed[port].frames
                 ));
    end

    // a time set requested after the commit point is applied after the flip
    prepare(0, "first schedule again");
    boundary = api.cycle_now() + 2;
    quiet_cycles.push_back(boundary - 1);
    quiet_cycles.push_back(boundary);
    commit_plan(0, boundary, "commit with a time set after its commit point", 1'b0);
    set_ns = longint'(boundary + 3) * longint'(tt.cycle_len) + 20000;
    sched.wait_until(cycle_start(boundary) - 2000.0);
    api.expect_result(SchedResultPending, "time set after the commit point");
    api.set_time(set_ns);
    flip_sim = dispatch.sim_at(cycle_start(boundary));
    dispatch.wait_ns(cycle_start(boundary) + 300.0);
    tt.advance_all(cycle_start(boundary) + 200.0);
    env.api.calibrate_time();
    held_error = env.model.ns_origin - (real'(set_ns) + (env.model.time_origin - flip_sim)
        / env.model.core_period * env.model.ns_per_cycle);
    if (held_error > 40.0 || held_error < -40.0)
      tb_error($sformatf(
               "the held time set took effect %.1f ns away from the flip (time %.0f ns)",
               -held_error,
               env.model.ns_origin
               ));
    api.wait_cycle_valid();
    tt.seek(real'(set_ns) + 200.0);
    check_activation(boundary, 0, "activation with a held time set");

    // loss of sync 500 ns before the commit point refuses the commit
    prepare(1, "second schedule again");
    boundary = api.cycle_now() + 2;
    quiet_cycles.push_back(boundary - 1);
    api.expect_commit(boundary, SchedResultArmed, "commit before a loss of sync");
    sched.wait_until(cycle_start(boundary) - real'(RcMarginNs) - 500.0);
    clear_irq();
    set_sync(1'b1);
    closes.enabled();
    wait_result(RefuseSyncLost, 3000.0, "loss of sync before the commit point");
    api.expect_irq(IrqCommitRefused, 1'b1, "loss of sync before the commit point");
    sched.wait_until(cycle_start(boundary) - real'(RcMarginNs) + 1500.0);
    set_sync(1'b0);
    closes.disabled();
    dispatch.wait_ns(cycle_start(boundary) + 600.0);
    api.expect_status("no activation after the refusal", 1, 0, 0, 0, -1, -1, 0);

    // loss of sync 500 ns after the commit point does not stop the activation
    api.validate_expect(1, 1'b1, 0, "second schedule, after the refusal");
    boundary = api.cycle_now() + 2;
    quiet_cycles.push_back(boundary - 1);
    commit_plan(1, boundary, "commit before a loss of sync past its commit point");
    sched.wait_until(cycle_start(boundary) - real'(RcMarginNs) + 500.0);
    set_sync(1'b1);
    closes.enabled();
    dispatch.wait_ns(cycle_start(boundary) + 600.0);
    check_activation(boundary, 1, "activation with sync lost after the commit point");
    set_sync(1'b0);
    closes.disabled();
    env.api.sync_prediction = closes;

    traffic_until = api.cycle_now() + 2;
    stop_cycle = traffic_until + 2;
    sched.stop(cycle_start(stop_cycle) + 20000.0);
    dispatch.stop_feeds();
    dispatch.finish(streams);
    tests.check_link_errors();
    tests.results = $sformatf(
        {
          "%0d activations, TT frames %0d, worst start error per port (frames early/late ns) %s, ",
          "deleted stream frames scrubbed %0d, held time set applied %.1f ns after the flip, ",
          "guard checked at %0d entries"
        },
        boundaries.size(),
        tt.launched.sum(),
        tt.accuracy_text(),
        scrubbed_722,
        env.model.time_origin - flip_sim < 0.0 ? 0.0 : -held_error,
        tt.guard_checked
    );
    if (scrubbed_722 != 4)
      tb_error($sformatf("model scrubs %0d frames of 722, planned 4", scrubbed_722));
  endtask

  // refusal codes, validator rules and write locks

  function hg_schedule refusal_base();
    hg_schedule base = new("base");
    base.add_stream(800, 9'h001, 5000, 8000);
    base.add_stream(801, 9'h021, 20000, 24000);
    base.add_stream(802, 9'h020, 10000, 12000);
    base.add_stream(803, 9'h004, 25000, 27000);
    base.add_stream(806, 9'h080, 20000, 22000);
    base.add_entry(0, 12000, 800);
    base.add_entry(0, 30000, 801);
    base.add_entry(5, 2000, 801);
    base.add_entry(5, 16000, 802);
    base.add_entry(2, 35000, 803);
    base.add_entry(7, 39500, 806);
    return base;
  endfunction

  task try_rule(hg_schedule changed, hg_check_e intended, string what, int bank = 1,
                bit running = 1'b0, int active = 0);
    api.load(bank, changed, union_streams);
    api.validate_expect(bank, running, active, what, intended);
  endtask

  task expect_resp(bit [1:0] resp, bit [1:0] expected, string what);
    if (resp != expected)
      tb_error($sformatf("%s: response %0d, expected %0d", what, resp, expected));
  endtask

  task wait_result(int expected, real timeout_ns, string what);
    int  code;
    real deadline = api.now_ns() + timeout_ns;
    do api.read_result(code); while (code != expected && api.now_ns() < deadline);
    if (code != expected)
      tb_error($sformatf("%s: SCHED_RESULT %0d, expected %0d", what, code, expected));
  endtask

  task read_control(output bit [31:0] value);
    bus.read(RegControl, value);
  endtask

  // a start 10,000 ns into a cycle, so that its seek ends between the entries of the base
  // schedule, with the model started at the same instant
  task start_running(int bank);
    sched.start(bank, cycle_start(api.cycle_now() + 1) + 10000.0);
  endtask

  // a stop 20,000 ns into a cycle, between the handling times of the base schedule
  task stop_running(int bank);
    real at_ns = cycle_start(api.cycle_now()) + 20000.0;
    if (at_ns < api.now_ns() + 1000.0) at_ns += real'(tt.cycle_len);
    sched.wait_until(at_ns);
    sched.write_control(1'b0, bank, 1'b0);
    tt.stop(at_ns);
  endtask

  // holds a time set back while an entry is handled within 400 ns of it, because the model
  // cannot tell on which side of the set such an entry falls
  task wait_clear();
    bit near;
    do begin
      real at_ns = api.now_ns() + 100.0;
      near = 1'b0;
      tt.advance_all(api.now_ns());
      for (int port = 0; port < MacPorts; port++) begin
        real handle_ns;
        if (!tt.cursor_valid[port]) continue;
        if (tt.tables[tt.bank_of(tt.cursor_cycle[port])][port].size() == 0) continue;
        handle_ns = tt.entry_time(port, tt.cursor_cycle[port], tt.cursor_index[port]) - TtLeadNs;
        if (handle_ns > at_ns - 400.0 && handle_ns < at_ns + 400.0) near = 1'b1;
      end
      if (near) dispatch.wait_ns(api.now_ns() + 200.0);
    end while (near);
  endtask

  task run_refusals();
    hg_schedule base;
    hg_schedule changed;
    hg_stream_rec_t record;
    bit [31:0] value;
    bit [31:0] result;
    bit [1:0] resp;
    int code;
    int checks = 0;
    longint cycle;
    longint boundary;
    longint unsigned set_ns;
    real base_validate_ns;
    int empty = 0;
    hg_sync_close_points closes = new(env.model);
    env.api.calibrate_time();
    sched.set_cycle_len(40000);
    union_streams = '{800, 801, 802, 803, 804, 805, 806, 810, 811};

    // reset state, commands while stopped and a start on a bank that was never validated
    api.expect_status("after reset", 0, 0, 0, 0, 0, 3, 0);
    api.expect_result(SchedResultNone, "after reset");
    bus.read(RegValidateResult, value);
    if (value != 0) tb_error($sformatf("VALIDATE_RESULT 0x%08x after reset", value));
    clear_irq();
    api.expect_commit(api.cycle_now() + 5, RefuseNotStarted, "commit while stopped");
    api.expect_irq(IrqCommitRefused, 1'b1, "commit while stopped");
    api.command(SchedAbort, 0, resp);
    expect_resp(resp, 2'b10, "abort with no commit");
    api.expect_result(RefuseNotStarted, "abort with no commit");
    sched.write_control(1'b0, 1, 1'b1);
    api.expect_result(RefuseNotValidated, "start on bank 1, never validated");
    api.expect_irq(IrqCommitRefused, 1'b1, "start on bank 1, never validated");
    read_control(value);
    if (value[2:1] != 2'b00) tb_error($sformatf("CONTROL 0x%08x after a refused start", value));
    checks += 4;

    // an empty bank validates; the cluster cycle length bounds a commit
    api.validate_expect(0, 1'b0, 0, "empty bank 0");
    api.expect_status("empty bank 0 validated", 0, 0, 0, 0, 1, 3, 0);
    sched.write_control(1'b0, 0, 1'b1);
    api.expect_result(SchedResultStarted, "start on empty bank 0");
    api.expect_status("started on empty bank 0", 1, 0, 0, 0, 1, 2, 0);
    api.validate_expect(1, 1'b1, 0, "empty shadow bank");
    sched.set_cycle_len(12351);
    api.wait_cycle_valid();
    api.expect_status("cycle length changed", 1, 0, 0, 0, 0, 2, 0);
    api.expect_commit(api.cycle_now() + 3, RefuseNotValidated,
                      "commit after a cycle length change");
    api.validate_expect(1, 1'b1, 0, "empty shadow bank, cycle of 12,351 ns");
    api.expect_commit(api.cycle_now() + 3, RefuseShortCycle, "cycle of 12,351 ns");
    sched.set_cycle_len(12352);
    api.wait_cycle_valid();
    api.validate_expect(1, 1'b1, 0, "empty shadow bank, cycle of 12,352 ns");
    api.expect_commit(api.cycle_now() + 3, SchedResultArmed, "cycle of 12,352 ns");
    clear_irq();
    api.command(SchedAbort, 0, resp);
    expect_resp(resp, 2'b00, "abort of an armed commit");
    api.expect_result(SchedResultAborted, "abort of an armed commit");
    api.expect_irq(IrqCommitRefused, 1'b0, "abort of an armed commit");
    api.expect_status("after the abort", 1, 0, 0, 0, 2, 2, 0);
    sched.write_control(1'b0, 0, 1'b0);
    api.expect_status("stopped", 0, 0, 0, 0, -1, 3, 0);
    sched.set_cycle_len(40000);
    api.wait_cycle_valid();
    checks += 6;

    // the base schedule in both banks
    base = refusal_base();
    api.load(0, base, union_streams);
    api.load(1, base, union_streams);
    api.validate_expect(0, 1'b0, 0, "base schedule in bank 0");
    base_validate_ns = api.validate_ns;
    for (int port = 0; port < MacPorts; port++)
      foreach (tt.tables[0][port][i]) begin
        hg_tt_entry_t entry;
        sched.read_entry(0, port, i, entry);
        if (entry != tt.tables[0][port][i])
          tb_error($sformatf(
                   "port %0d entry %0d reads %0d/%0d/%0d, expected next_cycle %0d",
                   port,
                   i,
                   entry.offset,
                   entry.stream,
                   entry.next_cycle,
                   tt.tables[0][port][i].next_cycle
                   ));
      end

    // every rule failing alone, in bank 1 with the schedule stopped
    changed = base.copy("offset");
    changed.tables[2][0].offset = 40000;
    try_rule(changed, CheckOffset, "offset at the cycle length");
    changed = base.copy("order");
    changed.tables[5][1].offset = 2000;
    try_rule(changed, CheckOrder, "offset equal to the one before");
    changed.tables[5][1].offset = 3235;
    try_rule(changed, CheckSpacing, "spacing 1 ns short");
    changed.tables[5][1].offset = 3236;
    try_rule(changed, CheckOk, "spacing exact");
    changed = base.copy("invalid");
    changed.tables[0][1].stream = 810;
    try_rule(changed, CheckStreamInvalid, "entry of an invalid stream");
    changed = base.copy("not tt");
    changed.records[811] = '{
        valid: 1'b1,
        class_code: 0,
        port_mask: 9'h004,
        max_len: 1522,
        default: 0
    };
    changed.tables[2][0].stream = 811;
    try_rule(changed, CheckNotTt, "entry of a best-effort stream");
    changed = base.copy("not routed");
    changed.tables[2][0].stream = 800;
    try_rule(changed, CheckNotRouted, "entry on a port outside the mask");
    changed = base.copy("window close");
    changed.records[803].window_close = 40000;
    try_rule(changed, CheckWindow, "window closing at the cycle length");
    changed.records[803].window_close = 27000;
    changed.records[803].window_open  = 27001;
    try_rule(changed, CheckWindow, "window opening after its close");
    changed = base.copy("duplicate");
    changed.tables[0][1].stream = 800;
    try_rule(changed, CheckDuplicate, "two entries of one stream");
    changed = base.copy("interval");
    changed.tables[0][0].offset = 9992;
    try_rule(changed, CheckInterval, "entry at the end of its interval");
    changed.tables[0][0].offset = 9993;
    try_rule(changed, CheckOk, "entry just after its interval");
    changed = base.copy("wrapped interval");
    changed.records[803].window_open = 37000;
    changed.records[803].window_close = 39000;
    changed.tables[2][0].offset = 992;
    try_rule(changed, CheckInterval, "entry at the end of a wrapped interval");
    changed.tables[2][0].offset = 993;
    try_rule(changed, CheckOk, "entry after a wrapped interval");
    changed = base.copy("wrap");
    changed.tables[5][0].offset = 100;
    changed.tables[5][1].offset = 39000;
    try_rule(changed, CheckWrap, "last entry too close to the first of the next cycle");
    changed = base.copy("host");
    changed.records[802].port_mask = 9'h120;
    try_rule(changed, CheckHostRouted, "TT stream routed to the host");
    changed = base.copy("missing");
    changed.add_stream(804, 9'h048, 1000, 2000);
    try_rule(changed, CheckMissing, "TT stream with no entry on ports 3 and 6");
    changed = base.copy("stream window");
    changed.add_stream(805, 9'h002, 3000, 2000);
    try_rule(changed, CheckWindow, "window of a stream without entries");
    changed = base.copy("two faults");
    changed.tables[5][1].offset = 3000;
    changed.tables[2][0].stream = 800;
    try_rule(changed, CheckNotRouted, "faults on ports 2 and 5");
    try_rule(base, CheckOk, "base schedule in bank 1");
    checks += 20;

    // a write during a validation, and a validation while one runs
    clear_irq();
    api.command(SchedValidate, 1, resp);
    expect_resp(resp, 2'b00, "validation of bank 1");
    api.command(SchedValidate, 1, resp);
    expect_resp(resp, 2'b10, "validation while one runs");
    bus.write(reg_table_length(1, 0), 32'(base.tables[0].size()));
    do api.read_status(value); while (value[0]);
    bus.read(RegValidateResult, result);
    if (result != 32'h8000_010f)
      tb_error($sformatf(
               "validation with a write: VALIDATE_RESULT 0x%08x, expected 0x8000010f", result));
    api.expect_status("interrupted validation", 0, 0, 0, 0, 1, 3, 0);
    checks += 2;

    // the validated state falls with every accepted write to the bank
    for (int kind = 0; kind < 5; kind++) begin
      api.validate_expect(1, 1'b0, 0, $sformatf("before write kind %0d", kind));
      api.expect_status($sformatf("before write kind %0d", kind), 0, 0, 0, 0, 3, 3, 0);
      case (kind)
        0: sched.write_entry(1, 2, 0, base.tables[2][0].offset, base.tables[2][0].stream);
        1: bus.write(reg_table_length(1, 2), 32'(base.tables[2].size()));
        2: bus.write(reg_be_rate(1, 3), 32'(env.model.be_rate[1][3]));
        3: bus.write(reg_be_burst(1, 3), 32'(env.model.be_burst[1][3]));
        default: begin
          env.api.write_stream(1, 803, env.model.streams[1][803], code);
          if (code != TblOk) tb_error($sformatf("STREAM_WRITE 803: status %0d", code));
        end
      endcase
      api.expect_status(
          $sformatf("after write kind %0d (entry, TABLE_LENGTH, BE_RATE, BE_BURST, stream)", kind),
          0, 0, 0, 0, 1, 3, 0);
    end
    api.validate_expect(1, 1'b0, 0, "bank 1 again");
    sched.set_cycle_len(40001);
    api.wait_cycle_valid();
    api.expect_status("after a cycle length change", 0, 0, 0, 0, 0, 3, 0);
    sched.set_cycle_len(40000);
    api.wait_cycle_valid();
    api.validate_expect(0, 1'b0, 0, "bank 0 again");
    checks += 6;

    // a start clears the shadow bank's validated state and locks the active bank
    api.validate_expect(1, 1'b0, 0, "bank 1 before the start");
    start_running(0);
    api.expect_result(SchedResultStarted, "start on bank 0");
    api.expect_status("started on bank 0", 1, 0, 0, 0, 1, 2, 0);
    clear_irq();
    api.write_entry_resp(0, 0, 0, 12000, 800, resp);
    expect_resp(resp, 2'b10, "entry write to the active bank");
    api.expect_irq(IrqWriteRefused, 1'b1, "entry write to the active bank");
    api.write_length_resp(0, 0, 2, resp);
    expect_resp(resp, 2'b10, "TABLE_LENGTH write to the active bank");
    env.api.write_stream(0, 800, base.records[800], code);
    if (code != TblLocked) tb_error($sformatf("STREAM_WRITE to the active bank: status %0d", code));
    bus.write_order(reg_be_rate(0, 3), 32'h0, AddressWithData, resp);
    expect_resp(resp, 2'b10, "BE_RATE write to the active bank");
    bus.write_order(reg_be_burst(0, 3), 32'd16384, AddressWithData, resp);
    expect_resp(resp, 2'b10, "BE_BURST write to the active bank");
    api.expect_irq(IrqWriteRefused, 1'b1, "writes to the active bank");
    checks += 6;

    // while running, VALIDATE checks the shadow bank whatever it names
    sched.validate(0, result);
    if (result[8] != 1'b1 || result[3:0] != 0)
      tb_error($sformatf("VALIDATE naming bank 0 while running: VALIDATE_RESULT 0x%08x", result));
    tt.validate(1);
    checks++;

    // the DR-07 pair across the activation boundary, refused 1 ns short and taken at the limit
    changed = base.copy("boundary");
    changed.tables[7][0].offset = 735;
    try_rule(changed, CheckBoundary, "first entry 1 ns too close to the active last entry", 1,
             1'b1);
    changed.tables[7][0].offset = 736;
    try_rule(changed, CheckOk, "first entry at the boundary limit", 1, 1'b1);

    // the R2-2 transition: the old window late with its entry ahead of it, the new window
    // early with its entry after it
    changed = base.copy("transition");
    changed.records[801].window_open = 3000;
    changed.records[801].window_close = 6000;
    changed.tables[5].delete();
    changed.add_entry(5, 16000, 802);
    changed.add_entry(5, 25000, 801);
    try_rule(changed, CheckTransition, "stream moved from after to before its entry", 1, 1'b1);
    changed = base.copy("window later");
    changed.records[801].window_open = 26000;
    changed.records[801].window_close = 28000;
    try_rule(changed, CheckOk, "stream still sent in the cycle after its window", 1, 1'b1);
    checks += 4;

    // a later shadow write clears the validated state in time for the commit
    try_rule(base, CheckOk, "base schedule in the shadow bank", 1, 1'b1);
    api.expect_status("shadow validated", 1, 0, 0, 0, 3, 2, 0);
    sched.write_entry(1, 2, 0, base.tables[2][0].offset, base.tables[2][0].stream);
    api.expect_status("after a shadow write", 1, 0, 0, 0, 1, 2, 0);
    api.expect_commit(api.cycle_now() + 2, RefuseNotValidated, "commit after a shadow write");
    checks += 2;

    // late commits
    api.validate_expect(1, 1'b1, 0, "shadow bank for the commits");
    cycle = api.cycle_now();
    api.expect_commit(cycle, RefuseLate, "commit of the current cycle");
    api.expect_commit(cycle - 1, RefuseLate, "commit of the last cycle");
    cycle = api.cycle_now() + 1;
    sched.wait_until(cycle_start(cycle) - 3000.0);
    api.expect_commit(cycle, RefuseLate, "commit of the next cycle 3,000 ns before it");
    checks += 3;

    // not synchronized
    sched.write_control(1'b1, 0, 1'b1);
    closes.enabled();
    bus.read(RegStatus, value);
    if (value[1]) tb_error("STATUS.SYNCED with synchronization on and no master");
    api.expect_commit(api.cycle_now() + 2, RefuseUnsync, "commit while not synchronized");
    sched.write_control(1'b0, 0, 1'b1);
    closes.disabled();
    bus.read(RegStatus, value);
    if (!value[1]) tb_error("STATUS.SYNCED low with synchronization off");
    checks++;

    // a commit written while the cycle position is worked out again after a time set
    cycle  = api.cycle_now() + 20;
    set_ns = longint'(cycle) * longint'(tt.cycle_len) + 15000;
    wait_clear();
    api.set_time(set_ns);
    tt.advance_all(api.now_ns());
    api.commit(cycle + 2, code);
    if (code != RefuseStepped)
      tb_error($sformatf(
               "commit just after a time set: SCHED_RESULT %0d, expected %0d", code, RefuseStepped
               ));
    if (code == SchedResultArmed) api.command(SchedAbort, 0, resp);
    env.api.calibrate_time();
    api.wait_cycle_valid();
    tt.seek(real'(set_ns) + 200.0);
    checks++;

    // an armed commit locks the shadow bank and refuses a second commit
    api.validate_expect(1, 1'b1, 0, "shadow bank again");
    boundary = api.cycle_now() + 2;
    api.expect_commit(boundary, SchedResultArmed, "commit two cycles ahead");
    api.expect_status("armed", 1, 0, 1, 0, 3, 0, 0);
    clear_irq();
    api.write_entry_resp(1, 2, 0, base.tables[2][0].offset, 803, resp);
    expect_resp(resp, 2'b10, "entry write while armed");
    api.write_length_resp(1, 2, 1, resp);
    expect_resp(resp, 2'b10, "TABLE_LENGTH write while armed");
    bus.write_order(reg_be_rate(1, 3), 32'h0, AddressWithData, resp);
    expect_resp(resp, 2'b10, "BE_RATE write while armed");
    bus.write_order(reg_be_burst(1, 3), 32'd16384, AddressWithData, resp);
    expect_resp(resp, 2'b10, "BE_BURST write while armed");
    env.api.write_stream(1, 803, base.records[803], code);
    if (code != TblLocked) tb_error($sformatf("STREAM_WRITE while armed: status %0d", code));
    api.expect_irq(IrqWriteRefused, 1'b1, "shadow writes while armed");
    api.command(SchedValidate, 1, resp);
    expect_resp(resp, 2'b10, "VALIDATE while armed");
    api.expect_status("after refused writes", 1, 0, 1, 0, 3, 0, 0);
    api.expect_commit(boundary + 1, RefuseBusy, "second commit");
    api.expect_irq(IrqCommitRefused, 1'b1, "second commit");
    api.expect_status("after a second commit", 1, 0, 1, 0, 3, 0, 0);
    api.command(SchedAbort, 0, resp);
    expect_resp(resp, 2'b00, "abort");
    api.expect_result(SchedResultAborted, "abort");
    api.expect_irq(IrqCommitRefused, 1'b0, "abort");
    api.expect_status("aborted", 1, 0, 0, 0, 3, 2, 0);
    checks += 9;

    // refusals of an armed commit: time set, loss of synchronization, stop
    boundary = api.cycle_now() + 2;
    api.expect_commit(boundary, SchedResultArmed, "commit before a time set");
    clear_irq();
    set_ns = longint'(boundary + 20) * longint'(tt.cycle_len) + 15000;
    wait_clear();
    api.set_time(set_ns);
    tt.advance_all(api.now_ns());
    wait_result(RefuseStepped, 2000.0, "time set while armed");
    api.expect_irq(IrqCommitRefused, 1'b1, "time set while armed");
    env.api.calibrate_time();
    api.wait_cycle_valid();
    tt.seek(real'(set_ns) + 200.0);
    api.expect_status("refused after a time set", 1, 0, 0, 0, 3, 2, 0);
    boundary = api.cycle_now() + 2;
    api.expect_commit(boundary, SchedResultArmed, "commit before the loss of sync");
    sched.write_control(1'b1, 0, 1'b1);
    closes.enabled();
    wait_result(RefuseSyncLost, 2000.0, "loss of sync while armed");
    api.expect_irq(IrqCommitRefused, 1'b1, "loss of sync while armed");
    sched.write_control(1'b0, 0, 1'b1);
    closes.disabled();
    env.api.sync_prediction = closes;
    boundary = api.cycle_now() + 2;
    api.expect_commit(boundary, SchedResultArmed, "commit before a stop");
    stop_running(0);
    api.expect_result(SchedResultAborted, "stop while armed");
    api.expect_status("stopped while armed", 0, 0, 0, 0, 3, 3, 0);
    checks += 3;

    // an activation at the next boundary, committed late in the cycle
    start_running(0);
    api.expect_result(SchedResultStarted, "second start on bank 0");
    api.validate_expect(1, 1'b1, 0, "shadow bank for the activation");
    boundary = api.cycle_now() + 2;
    sched.wait_until(cycle_start(boundary) - 20000.0);
    clear_irq();
    api.expect_commit(boundary, SchedResultArmed, "commit 20,000 ns before the boundary");
    tt.activations.push_back(boundary);
    sched.wait_until(cycle_start(boundary) - 2000.0);
    api.expect_status("past the commit point", 1, 0, 0, 1, 3, 0, 0);
    api.expect_result(SchedResultPending, "past the commit point");
    api.command(SchedAbort, 0, resp);
    expect_resp(resp, 2'b10, "abort after the commit point");
    sched.wait_until(cycle_start(boundary) + 2000.0);
    check_activation(boundary, 1, "activation");
    api.expect_status("retiring", 1, 1, 0, 0, 2, 0, 1);
    api.write_length_resp(0, 0, 2, resp);
    expect_resp(resp, 2'b10, "write of the retired bank");
    sched.wait_until(cycle_start(boundary) + real'(RcRetireNs) + 2000.0);
    api.expect_status("retired", 1, 1, 0, 0, 2, 1, 0);
    sched.write_control(1'b0, 0, 1'b1);
    read_control(value);
    if (value[2:1] != 2'b11)
      tb_error($sformatf("CONTROL 0x%08x after a write of ACTIVE_BANK 0", value));
    stop_running(1);
    api.expect_status("stopped on bank 1", 0, 1, 0, 0, -1, 3, 0);
    checks += 6;

    // every entry handled while running found its slot empty
    tests.finish_and_check(union_streams);
    foreach (tt.empty[port]) empty += int'(tt.empty[port].frames);
    tests.results = $sformatf(
        {
          "%0d groups of checks, refusal codes 8 to 15, validation codes 1 to 15, ",
          "validation of 6 entries and 4,096 streams %.2f us, empty entries %0d"
        },
        checks,
        base_validate_ns / 1000.0,
        empty
    );
  endtask
endclass
