// TT dispatch and commits while sync masters drive the servo
class hg_sync_reconfig_tests extends hg_reconfig_tests;
  hg_sync_tests masters;
  hg_sync_model sync;

  // the servo's rate while synchronized with the schedule running, in 2^-32 ns per core cycle
  longint       rate_low   = 64'sh7fff_ffff;
  longint       rate_high  = -64'sh8000_0000;
  int           rate_moves;
  int           pending_moves;
  longint       last_rate;

  function new(hg_tests base);
    super.new(base);
    masters = new(base);
    sync    = masters.sync;
  endfunction

  // the time map follows the servo: the time base adds INCREMENT + SYNC_RATE every core
  // cycle, and the fraction is read so that the map carries no truncation
  task follow_rate();
    bit [31:0] rate;
    bit [31:0] low;
    bit [31:0] high;
    bit [31:0] fraction;
    realtime sampled;
    bus.read(RegSyncRate, rate);
    bus.read(RegTimeNsLo, low);
    sampled = bus.last_address_time + env.model.core_period;
    bus.read(RegTimeNsHi, high);
    bus.read(RegTimeFrac, fraction);
    env.model.time_origin  = sampled;
    env.model.ns_origin    = real'({high, low}) + real'(fraction) / 4294967296.0;
    env.model.core_period  = ctrl_vif.core_period;
    env.model.ns_per_cycle = (real'(TimeIncrement) + real'(longint'(signed'(rate)))) / 4294967296.0;
    if (tt.running && sync.enabled && sync.state == SyncSynchronized) begin
      longint value = longint'(signed'(rate));
      if (value < rate_low) rate_low = value;
      if (value > rate_high) rate_high = value;
      if (value != last_rate) begin
        bit [31:0] status;
        rate_moves++;
        api.read_status(status);
        if (status[2]) pending_moves++;
      end
    end
    last_rate = longint'(signed'(rate));
  endtask

  // switch time against the map, in ns
  task time_error(output real error);
    longint unsigned ns;
    realtime sampled;
    env.api.read_time(ns, sampled);
    error = real'(ns) - env.model.ns_at(sampled);
  endtask

  task plan_masters(longint cycle);
    masters.wait_phase(cycle, 11000.0);
    masters.plan_cycle(cycle);
  endtask

  task judge(longint cycle, longint unsigned ns, realtime sampled, real phase = 21000.0);
    masters.wait_phase(cycle, phase);
    masters.judge_cycle(cycle, ns, sampled, 1'b1);
    tt.synced = !sync.enabled || sync.state == SyncSynchronized;
    follow_rate();
  endtask

  // frames planned shortly before they leave, so the BE feed of a master's port pauses only
  // briefly, then the switch time sampled while they arrive and the close judged
  task integration_cycle(longint cycle, real judge_phase = 21000.0);
    longint unsigned ns;
    realtime sampled;
    plan_masters(cycle);
    masters.wait_phase(cycle, 16000.0);
    masters.sample_target(1'b0, ns, sampled);
    judge(cycle, ns, sampled, judge_phase);
  endtask

  task expect_synchronized(string when);
    if (sync.state != SyncSynchronized)
      tb_error($sformatf("%s: the model left SYNCHRONIZED (%s)", when, sync.state.name()));
  endtask

  task load_shadow(int plan, string what);
    int  shadow = 1 - tt.bank_of(api.cycle_now());
    real seen_ns;
    wait_writable(shadow, seen_ns);
    api.load(shadow, schedules[plan], union_streams);
    api.validate_expect(shadow, 1'b1, 1 - shadow, $sformatf(
                        "%s: %s in bank %0d", what, schedules[plan].name, shadow));
  endtask

  task run_sync_reconfig();
    int common[$] = '{700, 701, 702, 703, 704, 705};
    int streams[$];
    int code;
    int sent;
    int lost;
    int be_offered;
    int be_forwarded;
    int be_refused;
    int be_copies;
    int plan = 0;
    int synchronized_after = 0;
    bit long_frames[int];
    bit [31:0] value;
    longint cycle;
    longint boundary;
    longint last_activated;
    longint unsigned steps_before;
    longint step;
    real before_flip;
    real after_flip;

    // five masters on ports 0 to 4, sending 12.5 us later than in the sync tests so that
    // a close falls between a commit point and its boundary
    masters.setup_masters(MasterArbitrary);
    foreach (sync.masters[i]) sync.masters[i].send_offset_ns += 12500;
    bus.write(RegSyncCloseDelay, 32'd20000);
    sync.close_delay = 20000;

    dispatch.setup(25000);
    build_target_schedules();
    tests.add_port_streams();
    for (int port = 0; port < AllPorts; port++) streams.push_back(100 + port);
    for (int id = 0; id < 5; id++) streams.push_back(300 + id);
    foreach (streams[i]) begin
      env.api.write_stream(1, streams[i], env.model.streams[0][streams[i]], code);
      if (code != TblOk)
        tb_error($sformatf("STREAM_WRITE %0d bank 1: status %0d", streams[i], code));
    end
    foreach (union_streams[i]) begin
      env.api.insert_key(dispatch.tt_mac(union_streams[i]), 12'd1, union_streams[i], code);
      if (code != TblOk)
        tb_error($sformatf("INSERT stream %0d: status %0d", union_streams[i], code));
      streams.push_back(union_streams[i]);
    end

    // every egress port has entries in some schedule, whose guards can hold back any BE0 load
    env.model.buffer_may_drop = 1'b1;
    api.load(0, schedules[0], union_streams);
    api.validate_expect(0, 1'b0, 0, "maintenance in bank 0");
    first_schedule = 0;

    // the switch 240 us ahead of the masters, so the coldstart close falls at 30 us into
    // their cycle and every later close at 20 us
    begin
      bit [63:0] target = 64'(longint'(sync.global_ns($realtime)) + 240000);
      bus.write(RegTimeSetLo, target[31:0]);
      bus.write(RegTimeSetHi, target[63:32]);
      #(2000000.0);
      follow_rate();
    end

    // coldstart and integration up to SYNCHRONIZED, with two good closes to shorten the run
    bus.write(RegSyncLimits, 32'h0003_0203);
    sync.sync_cycles = 2;
    cycle = longint'($floor(sync.global_ns($realtime) / real'(sync.cycle_len)));
    if (sync.global_ns($realtime) > real'(cycle) * real'(sync.cycle_len) + 33000.0) cycle++;
    masters.wait_phase(cycle, 35000.0);
    masters.sync_on();
    tt.synced = 1'b0;
    cycle++;
    for (int index = 0; sync.state != SyncSynchronized; index++) begin
      if (index == 10) begin
        tb_error("not SYNCHRONIZED after 10 closes");
        break;
      end
      integration_cycle(cycle, index == 0 ? 40000.0 : 21000.0);
      synchronized_after = index + 1;
      cycle++;
    end
    cycle--;

    // schedule started with synchronization left on and BE at line rate, port p to port p + 1
    for (int port = 0; port < MacPorts; port++) begin
      dispatch.feeds[port].be_mac = stream_mac(100 + (port + 1) % MacPorts);
      dispatch.feeds[port].be_on  = 1'b1;
    end
    sched.wait_until(cycle_start(2 * cycle + 1) + 10000.0);
    sched.write_control(1'b1, 0, 1'b1);
    env.model.active_bank = 0;
    tt.active_bank = 0;
    tt.start(cycle_start(2 * cycle + 1) + 10000.0);
    api.expect_result(SchedResultStarted, "schedule start");
    traffic_until = 64'h7fff_ffff;
    fork
      traffic(2 * cycle + 2, long_frames);
    join_none

    // two commits, each activated 5 us after the close whose rate update crosses it
    for (int k = 1; k <= 2; k++) begin
      if (k > 1) begin
        integration_cycle(cycle);
        expect_synchronized($sformatf("cycle before commit %0d", k));
        dispatch.wait_ns(cycle_start(boundary) + 600.0);
        check_activation(boundary, tt.bank_of(boundary), $sformatf("commit %0d", k - 1));
      end
      plan = k;
      load_shadow(plan, $sformatf("commit %0d", k));
      boundary = 2 * (cycle + 1) + 1;
      commit_plan(plan, boundary, $sformatf("commit %0d (%s)", k, schedules[plan].name));
      cycle++;
    end

    // master 0 stops, so the close 17.7 us before the next commit point holds four readings
    integration_cycle(cycle);
    expect_synchronized("cycle before commit 3");
    dispatch.wait_ns(cycle_start(boundary) + 600.0);
    check_activation(boundary, tt.bank_of(boundary), "commit 2");
    sync.masters[0].active = 1'b0;
    plan = 0;
    load_shadow(plan, "commit 3");
    boundary = 2 * (cycle + 2);
    commit_plan(plan, boundary, "commit 3 (maintenance) with master 0 stopped");
    cycle++;
    integration_cycle(cycle);
    expect_synchronized("close without master 0");
    api.expect_result(SchedResultArmed, "commit 3 after the close without master 0");
    dispatch.wait_ns(cycle_start(boundary) + 600.0);
    check_activation(boundary, tt.bank_of(boundary), "commit 3 with master 0 stopped");
    last_activated = boundary;
    traffic_until = boundary + 1;
    cycle++;

    // every master stops and LOSS_CYCLES is 1, so the next close leaves SYNCHRONIZED 17.7 us
    // before the commit point
    integration_cycle(cycle);
    expect_synchronized("cycle before the loss of sync");
    plan = 1;
    load_shadow(plan, "commit 4");
    boundary = 2 * (cycle + 2);
    api.expect_commit(boundary, SchedResultArmed, "commit 4 before the loss of sync");
    bus.write(RegSyncLimits, 32'h0001_0203);
    sync.loss_cycles = 1;
    foreach (sync.masters[i]) sync.masters[i].active = 1'b0;
    cycle++;
    integration_cycle(cycle);
    if (sync.state != SyncLost)
      tb_error($sformatf("model state %s after the empty close", sync.state.name()));
    wait_result(RefuseSyncLost, 3000.0, "loss of sync before the commit point");
    api.expect_irq(IrqCommitRefused, 1'b1, "loss of sync before the commit point");
    api.expect_status("refused commit", 1, tt.bank_of(api.cycle_now()), 0, 0);

    // synchronization off counts as synchronized, so the next commit arms on the validated
    // state that the refusal left; it is switched on after the commit point, and the coldstart
    // close then requests a step 5 us before the boundary
    sched.write_control(1'b0, tt.bank_of(api.cycle_now()), 1'b1);
    masters.points.disabled();
    tt.synced = 1'b1;
    follow_rate();
    commit_plan(plan, 2 * (cycle + 1) + 1, "commit 5 (flight) before a held step");
    dispatch.wait_ns(cycle_start(boundary) + 600.0);
    api.expect_status("no flip at the refused boundary", 1, tt.bank_of(boundary), 1, 0);
    bus.read(RegActivatedCycle, value);
    if (value != 32'(last_activated))
      tb_error($sformatf("ACTIVATED_CYCLE %0d after the refused commit, expected %0d", value,
                         last_activated));
    cycle++;
    boundary = 2 * cycle + 1;
    foreach (sync.masters[i]) begin
      sync.masters[i].active  = 1'b1;
      sync.masters[i].bias_ns = 1000.0;
    end
    plan_masters(cycle);
    dispatch.wait_ns(cycle_start(boundary) - real'(RcMarginNs) + 300.0);
    api.expect_result(SchedResultPending, "commit 5 past its commit point");
    bus.read(RegSyncSteps, value);
    steps_before = value;
    sched.write_control(1'b1, tt.bank_of(api.cycle_now()), 1'b1);
    sync.enabled = 1'b1;
    masters.points.enabled();
    tt.synced = 1'b0;
    begin
      longint unsigned ns;
      realtime sampled;
      masters.wait_phase(cycle, 16000.0);
      masters.sample_target(1'b0, ns, sampled);

      // the step is held until the flip at the boundary
      masters.step_delay_ns = longint'(cycle_start(boundary)) - masters.points.next_close;
      judge(cycle, ns, sampled);
    end
    if (sync.state != SyncIntegrating)
      tb_error($sformatf("model state %s after the coldstart close", sync.state.name()));
    bus.read(RegSyncOffset, value);
    step = (longint'(signed'(value)) + 128) >>> 8;
    if (step < 900 || step > 1100)
      tb_error($sformatf("coldstart close offset %0d ns, the masters moved by 1,000 ns", step));
    dispatch.wait_ns(cycle_start(boundary) - 150.0);
    time_error(before_flip);
    dispatch.wait_ns(cycle_start(boundary) + 150.0);
    time_error(after_flip);
    if (before_flip < -3.0 || before_flip > 2.0)
      tb_error($sformatf("time %.1f ns off the unstepped time 150 ns before the flip",
                         before_flip));
    if (after_flip - real'(step) < -3.0 || after_flip - real'(step) > 2.0)
      tb_error($sformatf("time %.1f ns off the unstepped time 150 ns after the flip, step %0d ns",
                         after_flip, step));
    check_activation(boundary, tt.bank_of(boundary), "commit 5 with a held step");
    bus.read(RegSyncSteps, value);
    if (value != 32'(steps_before + 1))
      tb_error($sformatf("SYNC_STEPS %0d after the held step, %0d before it", value,
                         steps_before));
    masters.check_sync_counters();
    foreach (dispatch.feeds[port]) dispatch.feeds[port].be_on = 1'b0;

    // no master sends again, so every later close is empty and short
    env.api.sync_prediction = masters.points;

    // the dispatcher seeks again after the step; the first flight entry is 4 us in
    tt.advance_all(cycle_start(boundary) + 200.0);
    follow_rate();
    api.wait_cycle_valid();
    tt.seek(cycle_start(boundary) + real'(step) + 200.0);

    // stopping the schedule also clears SYNC_ENABLE, after which the unit closes nothing
    sched.stop(cycle_start(boundary) + 23500.0);
    masters.points.disabled();
    dispatch.stop_feeds();
    dispatch.finish(streams);
    tests.check_link_errors();
    count_common(common, sent, lost);
    tests.stream_figures('{100, 101, 102, 103, 104, 105, 106, 107, 108}, be_offered, be_forwarded,
                         be_refused, be_copies);
    tests.check_captured(be_copies + int'(tt.launched.sum()), "BE copies and TT frames");
    tests.results = $sformatf(
        {
          "SYNCHRONIZED after %0d closes, core clock %.0f ppm; %0d activations (one with master 0 ",
          "stopped, one with a step held across it), one commit refused as SYNC_LOST; SYNC_RATE ",
          "%0d to %0d while synchronized with the schedule running, changed at %0d closes, %0d of ",
          "them with a commit ",
          "pending; TT frames sent %0d, of streams in every schedule sent %0d and lost %0d; ",
          "worst start error per port (frames early/late ns) %s; guard checked at %0d entries; ",
          "held step %0d ns, time %.1f ns and %.1f ns off the unstepped time 150 ns before and ",
          "after the flip; BE frames offered %0d, forwarded %0d"
        },
        synchronized_after,
        (env.model.core_period / 1739.1304347826087 - 1.0) * 1.0e6,
        boundaries.size(),
        rate_low,
        rate_high,
        rate_moves,
        pending_moves,
        tt.launched.sum(),
        sent,
        lost,
        tt.accuracy_text(),
        tt.guard_checked,
        step,
        before_flip,
        after_flip,
        be_offered,
        be_forwarded
    );
    if (lost != 0) tb_error($sformatf("%0d TT frames of streams in every schedule lost", lost));
    if (pending_moves == 0) tb_error("the rate never changed while a commit was pending");
    if (boundaries.size() != 4) tb_error($sformatf("%0d activations, planned 4", boundaries.size()));
  endtask
endclass
