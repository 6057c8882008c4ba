class hg_edge_tests;
  hg_tests        tests;
  hg_env          env;
  hg_tt_tests     cases;
  hg_tt_model     tt;
  hg_tt_api       sched;
  hg_reconfig_api api;

  function new(hg_tests owner);
    tests = owner;
    env   = owner.env;
    cases = new(owner);
    tt    = cases.tt;
    sched = cases.sched;
    api   = new(env, sched);
  endfunction

  task run(string name);
    case (name)
      "cycle_one_second": run_cycle_one_second();
      "tt_window_edges": run_window_edges();
      default: tb_error($sformatf("unknown edge test %s", name));
    endcase
  endtask

  // the model's verdict must name the planned port and index before the switch is asked
  task expect_check(int bank, bit running, hg_check_e code, int port, int index, string what);
    hg_check_result_t planned = api.validator.check(bank, running, 0);
    if (code != CheckOk && (planned.port != port || planned.index != index))
      tb_error($sformatf(
               "%s: the model reports port %0d index %0d, the case was built for port %0d index %0d",
               what,
               planned.port,
               planned.index,
               port,
               index
               ));
    api.validate_expect(bank, running, 0, what, code);
  endtask

  task set_switch_time(longint unsigned ns);
    env.bus.write(RegTimeSetLo, ns[31:0]);
    env.bus.write(RegTimeSetHi, ns[63:32]);
    #(20.0 * env.model.core_period);
    env.api.calibrate_time();
  endtask

  // a 1 s cycle

  task run_cycle_one_second();
    int unsigned cycle_ns = 1000000000;
    longint cycle = 4;
    int streams[$] = '{700, 701, 702, 703, 705, 706, 707};
    int keyed[$] = '{700, 701, 702, 703, 707};
    hg_schedule plan;
    hg_schedule next;
    hg_schedule trial;
    longint unsigned wrap_gap;
    real base;
    bit [31:0] value;
    int code;
    cases.setup(cycle_ns);

    // entries at both ends of the cycle, 700 with an interval that wraps past the end
    plan = new("one second");
    plan.add_stream(700, 9'h001, cycle_ns - 20000, cycle_ns - 1500);
    plan.add_stream(701, 9'h001, cycle_ns - 60000, cycle_ns - 50000);
    plan.add_stream(702, 9'h001, cycle_ns - 45000, cycle_ns - 40000);
    plan.add_stream(703, 9'h002, cycle_ns - 60000, cycle_ns - 50000);
    plan.add_stream(705, 9'h004, 400000000, 400001000);
    plan.add_stream(706, 9'h004, 400002000, 400003000);
    plan.add_stream(707, 9'h008, cycle_ns - 60000, cycle_ns - 50000);
    plan.add_entry(0, 493, 700);
    plan.add_entry(0, cycle_ns - 30000, 701);
    plan.add_entry(0, cycle_ns - 3000, 702);
    plan.add_entry(1, cycle_ns - 1000, 703);
    plan.add_entry(2, 500000000, 705);
    plan.add_entry(2, 500100000, 706);
    plan.add_entry(3, cycle_ns - 1, 707);
    foreach (keyed[i]) begin
      env.api.insert_key(cases.tt_mac(keyed[i]), 12'd1, keyed[i], code);
      if (code != TblOk) tb_error($sformatf("INSERT of stream %0d: status %0d", keyed[i], code));
    end

    // the new bank serves 703 from offset 236, where the old entry's frame ends
    next = plan.copy("one second, next");
    next.tables[1][0].offset = 236;

    // limits of each rule, one ns either side, while stopped
    api.load(1, next, streams);
    trial = next.copy("wrapped interval end");
    trial.tables[0][0].offset = 492;
    api.load(1, trial, streams);
    expect_check(1, 1'b0, CheckInterval, 0, 0, "entry at the end of the wrapped interval");

    trial = next.copy("window open");
    trial.tables[0].delete();
    trial.add_entry(0, cycle_ns - 30000, 701);
    trial.add_entry(0, cycle_ns - 20000, 700);
    trial.add_entry(0, cycle_ns - 3000, 702);
    api.load(1, trial, streams);
    expect_check(1, 1'b0, CheckInterval, 0, 1, "entry at window_open of the wrapped interval");
    trial.tables[0][1].offset = cycle_ns - 20001;
    api.load(1, trial, streams);
    expect_check(1, 1'b0, CheckOk, 0, 0, "entry 1 ns before the wrapped interval");

    trial = next.copy("spacing");
    trial.tables[0][2].offset = cycle_ns - 30000 + 1236 - 1;
    api.load(1, trial, streams);
    expect_check(1, 1'b0, CheckSpacing, 0, 2, "entry 1 ns inside the spacing");
    trial.tables[0][2].offset = cycle_ns - 30000 + 1236;
    api.load(1, trial, streams);
    expect_check(1, 1'b0, CheckOk, 0, 0, "entry at the spacing");

    trial = next.copy("wrap");
    trial.tables[0][2].offset = cycle_ns - 742;
    api.load(1, trial, streams);
    expect_check(1, 1'b0, CheckWrap, 0, 2, "last entry 1 ns inside the wrap spacing");
    trial.tables[0][2].offset = cycle_ns - 743;
    api.load(1, trial, streams);
    expect_check(1, 1'b0, CheckOk, 0, 0, "last entry at the wrap spacing");

    trial = next.copy("offset");
    trial.tables[3][0].offset = cycle_ns;
    api.load(1, trial, streams);
    expect_check(1, 1'b0, CheckOffset, 3, 0, "offset equal to the cycle length");

    trial = next.copy("window close");
    trial.records[700].window_close = cycle_ns;
    api.load(1, trial, streams);
    expect_check(1, 1'b0, CheckWindow, 0, 0, "window_close equal to the cycle length");

    api.load(1, next, streams);
    expect_check(1, 1'b0, CheckOk, 0, 0, "new bank");

    // 705 and 706 leave a wrap gap whose sum of offset and cycle length is above 2^30
    wrap_gap = 64'd500000000 + cycle_ns - 500100000 - api.validator.spacing(1, 706);
    if (tt.largest_gap[1][2] != wrap_gap)
      tb_error($sformatf("model LARGEST_GAP of port 2 %0d, expected %0d", tt.largest_gap[1][2],
                         wrap_gap));

    api.load(0, plan, streams);
    sched.validate_and_compare(0);
    if (!tt.tables[0][0][0].next_cycle || tt.tables[0][0][1].next_cycle)
      tb_error("model next_cycle of port 0 differs from the plan");

    // time set 120 us before the end of cycle 4, past 2^32 ns
    set_switch_time(64'(cycle + 1) * cycle_ns - 120000);
    api.wait_cycle_valid();
    base = cases.cycle_start(cycle);
    sched.start(0, base + real'(cycle_ns) - 118000.0);

    // two frames of 703 at its full length, one for each bank's entry
    cases.send_tt_at(4, env.make_frame(cases.tt_mac(703), 4, 1518), base + cycle_ns - 58000.0);
    cases.send_tt_at(4, env.make_frame(cases.tt_mac(703), 4, 1518), base + cycle_ns - 52000.0);
    cases.send_tt_at(5, env.make_frame(cases.tt_mac(701), 5, 800), base + cycle_ns - 55000.0);
    cases.send_tt_at(6, env.make_frame(cases.tt_mac(707), 6, 300), base + cycle_ns - 54000.0);
    cases.send_tt_at(5, env.make_frame(cases.tt_mac(702), 5, 1000), base + cycle_ns - 42000.0);
    cases.send_tt_at(7, env.make_frame(cases.tt_mac(700), 7, 1518), base + cycle_ns - 10000.0);

    // boundary against the active bank, then the commit of cycle 5
    trial = next.copy("boundary");
    trial.tables[1][0].offset = 235;
    api.load(1, trial, streams);
    expect_check(1, 1'b1, CheckBoundary, 1, 0, "first entry 1 ns inside the boundary spacing");
    api.load(1, next, streams);
    expect_check(1, 1'b1, CheckOk, 0, 0, "first entry at the boundary spacing");
    if (sched.now_ns() > base + real'(cycle_ns) - 20000.0)
      tb_error($sformatf("validation ended %.0f ns before the boundary, too late to commit",
                         base + real'(cycle_ns) - sched.now_ns()));
    api.expect_commit(cycle + 1, SchedResultArmed, "commit of cycle 5");
    tt.activations.push_back(cycle + 1);

    cases.wait_ns(base + real'(cycle_ns) + 3000.0);
    api.expect_result(SchedResultActivated, "after the boundary");
    env.bus.read(RegActivatedCycle, value);
    if (value != 32'(cycle + 1))
      tb_error($sformatf("ACTIVATED_CYCLE %0d, expected %0d", value, cycle + 1));
    api.expect_irq(IrqCommitActivated, 1'b1, "after the boundary");
    api.expect_status("after the boundary", 1, 1, 0, 0);

    sched.stop(base + real'(cycle_ns) + 20000.0);
    cases.stop_feeds();
    cases.finish(streams);
    tests.check_link_errors();
    if (tt.launched.sum() != 6 || tt.launched[1] != 2)
      tb_error($sformatf("%0d TT frames on time, %0d of them on port 1, expected 6 and 2",
                         tt.launched.sum(), tt.launched[1]));
    tests.results = $sformatf(
        {
          "cycle of %0d ns, port 2 LARGEST_GAP %0d, %0d TT frames around the end of cycle %0d ",
          "and the activation of cycle %0d, worst start error (frames early/late ns) %s"
        },
        cycle_ns,
        tt.largest_gap[1][2],
        tt.launched.sum(),
        cycle,
        cycle + 1,
        tt.accuracy_text()
    );
  endtask

  // TT frames 20 ns either side of the window edges

  // the start character leaves 3.2 to 16 ns after the due time, 3.2 ns more on lane 4
  task send_edge(int source, int stream, int length, int lane, real start_ns);
    hg_frame frame = env.make_frame(cases.tt_mac(stream), source, length);
    frame.force_lane = lane;
    cases.send_tt_at(source, frame, start_ns - 9.6 - (lane == 4 ? 3.2 : 0.0));
  endtask

  task run_window_edges();
    int unsigned open = 20000;
    int unsigned close = 40000;
    int streams[$] = '{720, 721};
    int lengths[2] = '{60, 1496};
    longint first_cycle;
    int admitted = 0;
    int refused = 0;
    real closest_inside = 1.0e9;
    real closest_outside = 1.0e9;
    real farthest = 0.0;
    cases.setup(100000);

    sched.add_tt_stream(0, 720, 9'h002, 1522, open, close, cases.tt_mac(720));
    sched.add_tt_stream(0, 721, 9'h004, 1522, open, close, cases.tt_mac(721));
    tt.tables[0][1].push_back('{offset: 50000, stream: 720, next_cycle: 1'b0});
    tt.tables[0][2].push_back('{offset: 50000, stream: 721, next_cycle: 1'b0});
    sched.load_tables(0);
    sched.validate_and_compare(0);
    first_cycle = tt.cycle_of(sched.now_ns()) + 1;
    sched.start(0, cases.cycle_start(first_cycle) + 1000.0);

    // lane 0 and 4 with 64-byte frames, then with 1,500-byte frames
    for (int round = 0; round < 4; round++) begin
      real base = cases.cycle_start(first_cycle + round);
      int  lane = 4 * (round % 2);
      int  length = lengths[round/2];
      send_edge(3, 720, length, lane, base + real'(open) - 20.0);
      send_edge(4, 720, length, lane, base + real'(open) + 20.0);
      send_edge(5, 721, length, lane, base + real'(close) - 20.0);
      send_edge(6, 721, length, lane, base + real'(close) + 20.0);
    end

    cases.wait_ns(cases.cycle_start(first_cycle + 4) + 60000.0);
    sched.stop(cases.cycle_start(first_cycle + 4) + 60000.0);
    cases.stop_feeds();
    cases.finish(streams);
    tests.check_link_errors();

    foreach (env.model.expects[i]) begin
      hg_expect outcome = env.model.expects[i];
      real offset_ns;
      real to_open;
      real to_close;
      real distance;
      if (outcome.stream != 720 && outcome.stream != 721) continue;
      offset_ns = outcome.arrival_ns - cases.cycle_start(tt.cycle_of(outcome.arrival_ns));
      to_open = offset_ns > real'(open) ? offset_ns - real'(open) : real'(open) - offset_ns;
      to_close = offset_ns > real'(close) ? offset_ns - real'(close) : real'(close) - offset_ns;
      distance = to_open < to_close ? to_open : to_close;
      if (distance > farthest) farthest = distance;
      if (offset_ns >= real'(open) && offset_ns <= real'(close)) begin
        admitted++;
        if (distance < closest_inside) closest_inside = distance;
      end else begin
        refused++;
        if (distance < closest_outside) closest_outside = distance;
      end
    end
    if (admitted != 8 || refused != 8 || farthest > 30.0)
      tb_error($sformatf(
               "arrivals %0d inside and %0d outside the window, up to %.1f ns from an edge, planned 8, 8 and 20",
               admitted,
               refused,
               farthest
               ));
    if (tt.launched.sum() != 8 || env.model.count_final(ReasonTtWindow) != 8)
      tb_error($sformatf("%0d TT frames sent and %0d refused as TT_WINDOW, expected 8 and 8",
                         tt.launched.sum(), env.model.count_final(ReasonTtWindow)));
    tests.results = $sformatf(
        {
          "%0d frames inside the window (closest %.1f ns from an edge) sent, %0d outside ",
          "(closest %.1f ns) counted as TT_WINDOW, worst start error (frames early/late ns) %s"
        },
        admitted,
        closest_inside,
        refused,
        closest_outside,
        tt.accuracy_text()
    );
  endtask
endclass
