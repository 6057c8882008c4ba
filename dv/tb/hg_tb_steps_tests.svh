class hg_steps_tests extends hg_sync_tests;
  int          base_offsets[$];
  int          closes_extra;
  int          shorts_extra;
  int          closes_run;
  real         worst_move;
  string       visited = "";

  function new(hg_tests base);
    super.new(base);
  endfunction

  task run(string name);
    case (name)
      "sync_negative_step": run_sync_negative_step();
      "sync_step_collections": run_sync_step_collections();
      "sync_step_back_delay": run_sync_step_back_delay();
      "sync_step_below_zero": run_sync_step_below_zero();
      default: tb_error($sformatf("unknown test %s", name));
    endcase
  endtask

  // Every master keeps its send point in its own time, so a master moved back by
  // the bias sends later in true time.
  function void set_bias(real bias);
    foreach (sync.masters[i]) begin
      sync.masters[i].bias_ns = bias;
      sync.masters[i].send_offset_ns = base_offsets[i] - int'(bias);
    end
  endfunction

  // the masters' true time re-based on the switch's time as it now runs
  task align_masters();
    env.api.calibrate_time();
    sync.epoch_ns = env.model.ns_origin - env.model.time_origin / 1000.0;
  endtask

  // switch time less true time
  task switch_error(output real error);
    longint unsigned ns;
    realtime sampled;
    env.api.read_time(ns, sampled);
    error = real'(longint'(ns)) - sync.global_ns(sampled);
  endtask

  // The frames of master cycle m join the collection that is open in switch time
  // when they arrive, the one of the first close point after the arrival. A frame
  // within 2 us of a close point is an error of the test.
  task plan_frames(longint cycle, real error, output longint collection);
    real length = real'(sync.cycle_len);
    collection = -1;
    foreach (sync.masters[i]) begin
      hg_sync_master master = sync.masters[i];
      hg_sync_frame frame;
      real arrival = real'(cycle) * length + real'(master.send_offset_ns) + master.link_ns + 100.0
          + error;
      longint point = points.next_close;
      longint joined;
      real to_close;
      real from_close;
      if (!master.active) continue;
      while (real'(point) <= arrival) point += longint'(sync.cycle_len);
      joined = hg_sync_close_points::floor_div(point - longint'(sync.close_delay),
                                               longint'(sync.cycle_len));
      to_close = real'(point) - arrival;
      from_close = arrival - real'(point - longint'(sync.cycle_len));
      if (to_close < 2000.0 || from_close < 2000.0)
        tb_error($sformatf("cycle %0d: master %0d arrives %.0f ns from a close point", cycle,
                           master.id, to_close < from_close ? to_close : from_close));
      if (collection >= 0 && joined != collection)
        tb_error($sformatf("cycle %0d: the masters' frames straddle a close", cycle));
      collection = joined;
      frame = make_sync(
          stream_mac(master.stream), master.port, master.id, 32'(cycle), 64'h0, -1, -1, 72
      );
      frame.master = master;
      frame.not_before = sync.time_at(real'(cycle) * length + real'(master.send_offset_ns));
      cycle_frames[joined].push_back(frame);
      env.drivers[master.port].send(frame);
    end
  endtask

  // Each close that the model does not expect is reported once, and the later
  // checks continue from the count read.
  task check_closes(int unsigned expected, string when);
    bit [31:0] value;
    env.bus.read(RegSyncCloses, value);
    if (value != expected + closes_extra) begin
      mismatch($sformatf("%s: SYNC_CLOSES %0d, expected %0d", when, value - closes_extra, expected));
      closes_extra = value - expected;
    end
  endtask

  // One master cycle and the one close that must follow it. A negative tolerance
  // skips the step check, and a negative state the state check.
  task run_close(longint cycle, int expected, longint step_about, int tolerance, string label);
    real error;
    longint collection;
    longint unsigned ns;
    longint unsigned late_ns;
    realtime sampled;
    realtime late_at;
    realtime close_at;
    hg_sync_state_e previous = sync.state;
    longint rate_prior = sync.rate;
    int changes = sync.state_changes;
    int unsigned shorts_before;
    int accepted = 0;
    int active = 0;
    hg_sync_state_e planned = hg_sync_state_e'(expected < 0 ? 0 : expected);
    bit [31:0] value;
    bit [31:0] next_shown;
    longint next;
    string when = $sformatf("close %0d (%s)", closes_run, label);

    switch_error(error);
    plan_frames(cycle, error, collection);
    if (32'(collection) != points.open_collection())
      tb_error($sformatf("%s: the frames join collection %0d, the next close is that of %0d", when,
                         collection, points.open_collection()));
    close_at = sync.time_at(real'(points.next_close) - error);

    // nothing closes between the last close and the frames of this cycle
    wait_phase(cycle, 6500.0);
    env.api.read_time(ns, sampled);
    if (close_at - sampled < 1000000.0)
      tb_error($sformatf("%s: the close falls before the early sample", when));
    check_closes(sync.closes, {when, " before the close"});

    env.bus.read(RegSyncCloses + 4, value);
    shorts_before = value;
    foreach (sync.accepted[id]) accepted -= int'(sync.accepted[id]);
    foreach (sync.masters[i]) active += int'(sync.masters[i].active);

    // The next close is shown once a step of the close has taken effect, and before
    // any close point that a step forward passes over.
    if ($realtime > close_at + 800000.0)
      tb_error($sformatf("%s: SYNC_COLLECTION read late after the close", when));
    #(close_at + 1000000.0 - $realtime);
    env.bus.read(RegSyncCollection, next_shown);

    #(close_at + 5000000.0 - $realtime);
    env.api.read_time(late_ns, late_at);
    judge_cycle(collection, ns, sampled, 1'b1);
    next = longint'(points.open_collection());
    if (next_shown != 32'(next))
      mismatch($sformatf("%s: SYNC_COLLECTION %0d 1 us after the close of %0d with a step of %0d ns, expected %0d",
                         when, next_shown, collection, sync.last_step, next));
    check_closes(sync.closes, when);
    foreach (sync.accepted[id]) accepted += int'(sync.accepted[id]);

    // a collection that holds every master's reading is never short
    env.bus.read(RegSyncCloses + 4, value);
    if (value != sync.short_closes + shorts_extra) begin
      mismatch($sformatf("%s: SYNC_SHORT %0d, model %0d", when, value - shorts_extra,
                         sync.short_closes));
      shorts_extra = value - sync.short_closes;
    end
    if (accepted == active && value != shorts_before)
      mismatch($sformatf("%s: SYNC_SHORT rose from %0d to %0d with all %0d readings accepted",
                         when, shorts_before, value, active));
    check_irq(changes, when);

    // the time moves across the close by the step and by the rates before and after it
    begin
      longint unsigned close_ns = 64'(judged_point);
      real rate_before = (real'(ResetIncrement) + real'(rate_prior)) / 4294967296.0;
      real rate_after = (real'(ResetIncrement) + real'(sync.rate)) / 4294967296.0;
      real cycles = (late_at - sampled) / env.model.core_period;
      real expected_move = real'(close_ns - ns)
          + (cycles - real'(close_ns - ns) / rate_before) * rate_after + real'(sync.last_step);
      real move_error = real'(longint'(late_ns - ns)) - expected_move;
      if ((move_error < 0 ? -move_error : move_error) > (worst_move < 0 ? -worst_move : worst_move))
        worst_move = move_error;
      if (move_error > 4.0 || move_error < -4.0)
        mismatch($sformatf(
                 "%s: time moved by %0d ns across the close, expected %.1f ns with a step of %0d ns",
                 when,
                 longint'(late_ns - ns),
                 expected_move,
                 sync.last_step
                 ));
    end

    // the scenario itself
    if (expected >= 0 && sync.state != planned)
      tb_error($sformatf("%s: state %s, planned %s", when, sync.state.name(), planned.name()));
    if (tolerance >= 0 && (sync.last_step - step_about > tolerance
                           || step_about - sync.last_step > tolerance))
      tb_error($sformatf("%s: step %0d ns, planned about %0d ns", when, sync.last_step, step_about));

    visited = {visited, $sformatf(" %s/%0d", sync.state.name(), sync.last_step)};
    if (previous != sync.state) visited = {visited, "*"};
    cycle_frames.delete(collection);
    closes_run++;
  endtask

  // off at 20 us into the last master cycle, an optional set at 25 us, on at 40 us
  task restart(longint cycle, longint shift);
    longint unsigned ns;
    realtime sampled;
    int changes = sync.state_changes;
    wait_phase(cycle, 20000.0);
    sync_off();
    check_state("after SYNC_ENABLE was cleared");
    check_irq(changes, "after SYNC_ENABLE was cleared");
    if (shift != 0) begin
      wait_phase(cycle, 25000.0);
      env.api.read_time(ns, sampled);
      set_time(64'(longint'(ns) + shift));
      #(20.0 * env.model.core_period);
      env.api.calibrate_time();
    end
    wait_phase(cycle, 40000.0);
    sync_on();
  endtask

  task run_sync_negative_step();
    longint cycle;
    longint unsigned ns;
    realtime sampled;
    real ppm[4] = '{40.0, -30.0, 20.0, -50.0};
    real delay[4] = '{400.0, 900.0, 650.0, 1100.0};

    for (int id = 0; id < 4; id++) begin
      hg_sync_master master = new(sync, id, id, 300 + id, ppm[id], delay[id], 1000 + 300 * id);
      add_master(master);
      base_offsets.push_back(master.send_offset_ns);
    end
    env.bus.write(RegIrqEnable, 32'(1) << SyncIrqBit);
    env.bus.write(RegSyncWindow, 500);
    sync.window = 500;
    env.bus.write(RegSyncLimits, 32'h0002_0103);
    sync.sync_cycles = 1;
    sync.loss_cycles = 2;

    // switch 20 us ahead, enabled 45 us into a master cycle
    set_time(64'(longint'(sync.global_ns($realtime)) + 20000));
    #(20.0 * env.model.core_period);
    env.api.calibrate_time();
    cycle = longint'($floor(sync.global_ns($realtime) / real'(sync.cycle_len))) + 1;
    wait_phase(cycle, 45000.0);
    sync_on();
    cycle++;

    // coldstart, then steps back and forward while integrating
    run_close(cycle++, SyncIntegrating, -20000, 200, "coldstart, masters 20 us behind");
    set_bias(-75.0);
    run_close(cycle++, SyncIntegrating, -75, 25, "masters 75 ns behind");
    set_bias(0.0);
    run_close(cycle++, SyncIntegrating, 75, 25, "masters 75 ns ahead");
    set_bias(-115.0);
    run_close(cycle++, SyncIntegrating, -115, 25, "masters 115 ns behind");
    set_bias(0.0);
    run_close(cycle++, SyncIntegrating, 115, 25, "masters 115 ns ahead");
    for (int extra = 0; sync.state != SyncSynchronized; extra++) begin
      if (extra == 4) begin
        tb_error("not SYNCHRONIZED after four aligned closes");
        break;
      end
      run_close(cycle++, -1, 0, 20, "aligned");
    end

    // A set 41 us into the cycle puts the switch 20 us ahead past its next close
    // point, and the records that follow are more than 8,192 ns after it.
    wait_phase(cycle - 1, 41000.0);
    env.api.read_time(ns, sampled);
    set_time_followed(64'(ns + 20000));
    #(20.0 * env.model.core_period);
    env.api.calibrate_time();
    run_close(cycle++, SyncSynchronized, 0, 0, "synchronized, masters 20 us behind");
    run_close(cycle++, SyncLost, 0, 0, "synchronized, masters 20 us behind");
    run_close(cycle++, SyncIntegrating, -20000, 200, "lost, masters 20 us behind");
    run_close(cycle++, -1, 0, 20, "aligned");

    // coldstart with the masters 1 us behind
    restart(cycle - 1, 0);
    set_bias(-1000.0);
    run_close(cycle++, SyncIntegrating, -1000, 25, "coldstart, masters 1 us behind");

    // Coldstart with the switch set 20 us back. The close point falls 31 us into
    // the cycle, so synchronization is enabled after it.
    restart(cycle - 1, -20000);
    run_close(cycle++, SyncIntegrating, 20000, 200, "coldstart, masters 20 us ahead");
    run_close(cycle++, -1, 0, 20, "aligned");

    // Coldstart with the switch set 48 us back, more than L - D. The first close holds
    // the frames of the next master cycle, and its step passes over that cycle's close
    // point 2 us later, so the close after it has the number of the cycle after.
    restart(cycle - 1, -48000);
    run_close(cycle++, SyncIntegrating, 48000, 200, "coldstart, masters 48 us ahead");
    run_close(cycle++, -1, 0, 20, "aligned");
    predict_idle_closes();

    if (closes_extra != 0 || shorts_extra != 0)
      tb_error($sformatf("%0d closes and %0d short closes that no master cycle accounts for",
                         closes_extra, shorts_extra));
    check_sync_counters();
    tests.finish_and_check('{300, 301, 302, 303});
    tests.results = $sformatf(
        {
          "%0d closes, one per master cycle, as state/step in ns (* state changed):%s; ",
          "SYNC_CLOSES %0d, SYNC_SHORT %0d, SYNC_STEPS %0d; worst time move error %.1f ns"
        },
        closes_run,
        visited,
        sync.closes,
        sync.short_closes,
        sync.steps,
        worst_move
    );
  endtask

  // With D at 30 us, a step back by 12 us is followed by the close of c + 1 and a step
  // forward by 32 us passes over c + 1. In both cases the next close point lies beyond a
  // time read 5 us after the close. The last closes follow a set near 0, with marks below D.
  task run_sync_step_collections();
    longint cycle;
    longint first;
    int changes;
    string shown = "";
    real ppm[4] = '{25.0, -40.0, 10.0, -20.0};
    real delay[4] = '{600.0, 850.0, 450.0, 1000.0};

    for (int id = 0; id < 4; id++) begin
      hg_sync_master master = new(sync, id, id, 300 + id, ppm[id], delay[id], 1000 + 300 * id);
      add_master(master);
      base_offsets.push_back(master.send_offset_ns);
    end
    env.bus.write(RegIrqEnable, 32'(1) << SyncIrqBit);
    env.bus.write(RegSyncWindow, 500);
    sync.window = 500;
    env.bus.write(RegSyncLimits, 32'h0002_0103);
    sync.sync_cycles = 1;
    sync.loss_cycles = 2;
    env.bus.write(RegSyncCloseDelay, 30000);
    sync.close_delay = 30000;

    // switch 12 us ahead, enabled 40 us into a master cycle
    set_time(64'(longint'(sync.global_ns($realtime)) + 12000));
    #(20.0 * env.model.core_period);
    env.api.calibrate_time();
    cycle = longint'($floor(sync.global_ns($realtime) / real'(sync.cycle_len))) + 1;
    wait_phase(cycle, 40000.0);
    sync_on();
    cycle++;

    // step back by 12 us, then forward by 32 us from a restart with the switch behind
    first = closes_run;
    run_close(cycle++, SyncIntegrating, -12000, 200, "coldstart, masters 12 us behind");
    shown = {shown, $sformatf(" %0d", points.open_collection() - judged_collection)};
    run_close(cycle++, -1, 0, 20, "aligned after a step back of 12 us");
    restart(cycle++, -32000);
    run_close(cycle++, SyncIntegrating, 32000, 200, "coldstart, masters 32 us ahead");
    shown = {shown, $sformatf(" %0d", points.open_collection() - judged_collection)};
    run_close(cycle++, -1, 0, 20, "aligned after a step forward of 32 us");

    // off, the switch set to 2 us and the masters re-based on it 12 us behind, on at 5 us
    wait_phase(cycle, 20000.0);
    changes = sync.state_changes;
    sync_off();
    check_state("after SYNC_ENABLE was cleared");
    check_irq(changes, "after SYNC_ENABLE was cleared");
    set_time(64'd2000);
    #(20.0 * env.model.core_period);
    align_masters();
    set_bias(-12000.0);
    wait_phase(0, 5000.0);
    sync_on();
    if (points.next_close != 30000)
      tb_error($sformatf("close point model: %0d ns after an enable at 5 us", points.next_close));
    run_close(0, SyncIntegrating, -12000, 200, "coldstart at D, masters 12 us behind");
    shown = {shown, $sformatf(" %0d", points.open_collection() - judged_collection)};
    run_close(1, -1, 0, 20, "aligned after a step back of 12 us at D");

    // A set to 1 us, 15 us after the close of collection 1, gives m = 16 us. The masters
    // send 9 us later from here on, so their frames reach the unit after the STEP period.
    align_masters();
    set_bias(0.0);
    wait_phase(1, 45000.0);
    set_time_followed(64'd1000);
    #(20.0 * env.model.core_period);
    align_masters();
    if (points.next_close != 30000)
      tb_error($sformatf("close point model: %0d ns after a set to 1 us", points.next_close));
    foreach (base_offsets[i]) base_offsets[i] += 9000;
    set_bias(0.0);
    run_close(0, -1, 0, 20, "set to 1 us, 15 us after a close");
    run_close(1, -1, 0, 20, "aligned after the set");
    predict_idle_closes();

    if (closes_extra != 0 || shorts_extra != 0)
      tb_error($sformatf("%0d closes and %0d short closes that no master cycle accounts for",
                         closes_extra, shorts_extra));
    check_sync_counters();
    tests.finish_and_check('{300, 301, 302, 303});
    tests.results = $sformatf(
        {
          "D 30 us, L 50 us; %0d closes, one per master cycle, as state/step in ns ",
          "(* state changed):%s; next collection less the stepped one after -12 us, +32 us and ",
          "-12 us at D:%s; SYNC_CLOSES %0d, SYNC_SHORT %0d, SYNC_STEPS %0d; worst time move ",
          "error %.1f ns"
        },
        closes_run - first,
        visited,
        shown,
        sync.closes,
        sync.short_closes,
        sync.steps,
        worst_move
    );
  endtask

  task add_four_masters(int extra_offset_ns);
    real ppm[4] = '{25.0, -40.0, 10.0, -20.0};
    real delay[4] = '{600.0, 850.0, 450.0, 1000.0};
    for (int id = 0; id < 4; id++) begin
      hg_sync_master master = new(
          sync, id, id, 300 + id, ppm[id], delay[id], 1000 + 300 * id + extra_offset_ns
      );
      add_master(master);
      base_offsets.push_back(master.send_offset_ns);
    end
    env.bus.write(RegIrqEnable, 32'(1) << SyncIrqBit);
    env.bus.write(RegSyncWindow, 500);
    sync.window = 500;
    env.bus.write(RegSyncLimits, 32'h0002_0103);
    sync.sync_cycles = 1;
    sync.loss_cycles = 2;
    env.bus.write(RegSyncCloseDelay, 30000);
    sync.close_delay = 30000;
  endtask

  // The time read must lie within 1 us of the masters and the cluster cycle position latched
  // with it must be that of the 64-bit value, floor(t / L) modulo 2^32 and t mod L.
  task check_position(string when, output longint unsigned ns);
    bit [31:0] low;
    bit [31:0] high;
    bit [31:0] number;
    bit [31:0] offset_in_cycle;
    realtime sampled;
    real spread;
    real offset;
    longint unsigned length;
    env.bus.read(RegCycleLen, number);
    length = longint'(number[29:0]);
    env.bus.read(RegTimeNsLo, low);
    sampled = env.bus.last_address_time + env.model.core_period;
    env.bus.read(RegTimeNsHi, high);
    env.bus.read(RegTimeCycleNum, number);
    env.bus.read(RegTimeCycleNs, offset_in_cycle);
    ns = {high, low};
    offset = real'(longint'(ns)) - sync.midpoint(sampled, spread);
    if (offset > 1000.0 || offset < -1000.0)
      mismatch($sformatf("%s: time 0x%016x is %.0f ns from the masters", when, ns, offset));
    if (number != 32'(ns / length) || offset_in_cycle != 32'(ns % length))
      mismatch($sformatf(
               "%s: cycle %0d at %0d ns of %0d at time 0x%016x, expected cycle %0d at %0d ns",
               when,
               number,
               offset_in_cycle,
               length,
               ns,
               32'(ns / length),
               ns % length
               ));
  endtask

  // With D at 30 us and L at 50 us, a coldstart close with the masters 40 us behind steps back
  // by more than D and less than L + D, and the next close has the same number. After a restart
  // with the switch set 100 us ahead, a step back by more than L + D is followed by the close
  // of the number below.
  task run_sync_step_back_delay();
    longint cycle;
    longint first;
    string shown = "";

    add_four_masters(0);

    // switch 40 us ahead, enabled 45 us into a master cycle
    set_time(64'(longint'(sync.global_ns($realtime)) + 40000));
    #(20.0 * env.model.core_period);
    env.api.calibrate_time();
    cycle = longint'($floor(sync.global_ns($realtime) / real'(sync.cycle_len))) + 1;
    wait_phase(cycle, 45000.0);
    sync_on();
    cycle++;

    first = closes_run;
    run_close(cycle++, SyncIntegrating, -40000, 200, "coldstart, masters 40 us behind");
    shown = {shown, $sformatf(" %0d", signed'(points.open_collection() - judged_collection))};
    run_close(cycle++, -1, 0, 20, "aligned after a step back of 40 us");
    restart(cycle++, 100000);
    run_close(cycle++, SyncIntegrating, -100000, 200, "coldstart, masters 100 us behind");
    shown = {shown, $sformatf(" %0d", signed'(points.open_collection() - judged_collection))};
    run_close(cycle++, -1, 0, 20, "aligned after a step back of 100 us");
    run_close(cycle++, -1, 0, 20, "aligned");
    predict_idle_closes();

    if (closes_extra != 0 || shorts_extra != 0)
      tb_error($sformatf("%0d closes and %0d short closes that no master cycle accounts for",
                         closes_extra, shorts_extra));
    check_sync_counters();
    tests.finish_and_check('{300, 301, 302, 303});
    tests.results = $sformatf(
        {
          "D 30 us, L 50 us; %0d closes as state/step in ns (* state changed):%s; ",
          "next collection less the stepped one after -40 us and -100 us:%s; ",
          "SYNC_CLOSES %0d, SYNC_SHORT %0d, SYNC_STEPS %0d; worst time move error %.1f ns"
        },
        closes_run - first,
        visited,
        shown,
        sync.closes,
        sync.short_closes,
        sync.steps,
        worst_move
    );
  endtask

  // The switch is set to 2 us and the masters run 75 us behind it, so their time is just below
  // 2^64. The coldstart close at D steps back by 75 us to about 2^64 - 45 us. L is 65,536 ns,
  // which divides 2^64, so the integration cycles of the masters and the switch agree across
  // 2^64. The close point of the next mark lies past 2^64 and is not reached, and the wrap of
  // the time base places the close of collection 0 at D. The masters send 9 us later than in
  // the other tests, so their frames reach the unit after the STEP period of the wrap.
  task run_sync_step_below_zero();
    longint unsigned ns;
    longint first;
    string shown = "";

    add_four_masters(9000);
    foreach (sync.masters[i]) env.api.add_stream(stream_mac(300 + i), 12'd1, 300 + i, 0, 9'h040);
    env.bus.write(RegSyncCycleLen, 65536);
    sync.cycle_len = 65536;

    set_time(64'd2000);
    #(20.0 * env.model.core_period);
    align_masters();
    set_bias(-75000.0);
    wait_phase(0, 5000.0);
    sync_on();
    if (points.next_close != 30000)
      tb_error($sformatf("close point model: %0d ns after an enable at 5 us", points.next_close));

    first = closes_run;
    run_close(-1, SyncIntegrating, -75000, 200, "coldstart at D, masters 75 us behind");
    if (points.next_close != 30000)
      tb_error($sformatf("close point model: %0d ns after the step below 0", points.next_close));
    check_position("after the step below 0", ns);
    if (ns < 64'hFFFF_FFFF_FFFF_0000)
      mismatch($sformatf("time 0x%016x after the step below 0, expected just below 2^64", ns));
    shown = {shown, $sformatf(" %0d", points.open_collection())};
    run_close(0, -1, 0, 20, "aligned across the wrap");
    check_position("after the wrap", ns);
    shown = {shown, $sformatf(" %0d", points.open_collection())};
    run_close(1, -1, 0, 20, "aligned after the wrap");
    predict_idle_closes();

    if (closes_extra != 0 || shorts_extra != 0)
      tb_error($sformatf("%0d closes and %0d short closes that no master cycle accounts for",
                         closes_extra, shorts_extra));
    check_sync_counters();
    tests.finish_and_check('{300, 301, 302, 303});
    tests.results = $sformatf(
        {
          "D 30 us, L 65,536 ns; %0d closes as state/step in ns (* state changed):%s; ",
          "next collection after the step below 0 and after the wrap:%s; ",
          "SYNC_CLOSES %0d, SYNC_SHORT %0d, SYNC_STEPS %0d; worst time move error %.1f ns"
        },
        closes_run - first,
        visited,
        shown,
        sync.closes,
        sync.short_closes,
        sync.steps,
        worst_move
    );
  endtask
endclass
