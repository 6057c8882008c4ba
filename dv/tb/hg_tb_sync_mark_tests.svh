// marks below SYNC_CLOSE_DELAY
class hg_sync_mark_tests;
  hg_tests             tests;
  hg_env               env;
  hg_sync_tests        masters;
  hg_sync_model        sync;
  hg_sync_close_points closes;
  string               reached;

  function new(hg_tests base);
    tests   = base;
    env     = base.env;
    masters = new(base);
    sync    = masters.sync;
    closes  = masters.points;
  endfunction

  // masters re-aligned to the switch's time as it now runs
  task align_masters();
    env.api.calibrate_time();
    sync.epoch_ns = env.model.ns_origin - env.model.time_origin / 1000.0;
  endtask

  task wait_switch(real at_ns);
    realtime target = env.model.time_origin
        + (at_ns - env.model.ns_origin) / env.model.ns_per_cycle * env.model.core_period;
    if (target > $realtime) #(target - $realtime);
  endtask

  task check_collection(int unsigned collection, int unsigned closes_expected, string when);
    bit [31:0] value;
    bit [31:0] count;
    longint unsigned ns;
    realtime sampled;
    env.api.read_time(ns, sampled);
    env.bus.read(RegSyncCollection, value);
    env.bus.read(RegSyncCloses, count);
    if (value != collection || count != closes_expected)
      masters.mismatch($sformatf(
                       "%s: SYNC_COLLECTION %0d and SYNC_CLOSES %0d at %0d ns, expected %0d and %0d",
                       when,
                       value,
                       count,
                       ns,
                       collection,
                       closes_expected
                       ));
  endtask

  // Collections 0 to last, each judged 10 us after its close. The collection and the close
  // count are read 2 us before and 1.5 us after every close point c x L + D.
  task run_cycles(int last, string name);
    bit [31:0] value;
    int unsigned drops = sync.verdicts[DropCycle];
    longint unsigned ns;
    realtime sampled;
    masters.cycle_frames.delete();
    env.api.read_time(ns, sampled);
    masters.plan_cycle(0);
    for (int cycle = 0; cycle <= last; cycle++) begin
      real point = real'(sync.close_delay);
      if (cycle > 0) begin
        masters.wait_phase(cycle, -20000.0);
        masters.plan_cycle(cycle);
        masters.wait_phase(cycle, 6500.0);
        env.api.read_time(ns, sampled);
      end
      masters.wait_phase(cycle, point - 2000.0);
      check_collection(cycle, sync.closes, $sformatf("%s, 2 us before close %0d", name, cycle));
      masters.wait_phase(cycle, point + 1500.0);
      check_collection(cycle + 1, sync.closes + 1,
                       $sformatf("%s, 1.5 us after close %0d", name, cycle));
      masters.wait_phase(cycle, point + 10000.0);
      masters.judge_cycle(cycle, ns, sampled, 1'b1);
      if (masters.judged_point != longint'(cycle) * longint'(sync.cycle_len)
          + longint'(sync.close_delay))
        tb_error($sformatf("%s: close %0d judged at %0d ns", name, cycle, masters.judged_point));
      env.api.calibrate_time();
      reached = {reached, $sformatf(" %0d:%s", cycle, sync.state.name())};
    end

    // readings of every master accepted in their own cycles
    if (sync.verdicts[DropCycle] != drops)
      masters.mismatch($sformatf("%s: %0d records of the masters counted as CYCLE", name,
                                 sync.verdicts[DropCycle] - drops));
    env.bus.read(RegSyncDropStep + 16'(4 * DropCycle), value);
    if (value != 0) masters.mismatch($sformatf("%s: SYNC_DROP_CYCLE %0d", name, value));
    if (sync.state != SyncSynchronized)
      masters.mismatch($sformatf("%s: state %s after collection %0d", name, sync.state.name(),
                                 last));
  endtask

  task run_sync_mark_below_delay();
    real ppm[4] = '{30.0, -30.0, 15.0, -15.0};
    real delay[4] = '{500.0, 800.0, 1100.0, 650.0};
    int unsigned accepted[SyncMasters];
    for (int id = 0; id < 4; id++) begin
      hg_sync_master master = new(sync, id, id, 300 + id, ppm[id], delay[id], 12000 + 500 * id);
      masters.add_master(master);
    end
    env.bus.write(RegSyncCloseDelay, 20000);
    sync.close_delay = 20000;

    // enabled at 5 us after a set to 2 us, so m is below D
    masters.set_time(64'd2000);
    #(20.0 * env.model.core_period);
    align_masters();
    wait_switch(5000.0);
    env.bus.write(RegControl, 32'h1);
    sync.enabled = 1'b1;
    closes.enabled();
    if (closes.next_close != 20000)
      tb_error($sformatf("close point model: %0d ns after an enable at 5 us", closes.next_close));
    run_cycles(5, "enabled below D");

    // cleared and set again, then a set to 3 us before the first close leaves m = t
    masters.wait_phase(5, 35000.0);
    env.bus.write(RegControl, 32'h0);
    closes.disabled();
    masters.wait_phase(5, 40000.0);
    env.bus.write(RegControl, 32'h1);
    sync.enabled = 1'b1;
    closes.enabled();
    masters.wait_phase(5, 45000.0);
    closes.moved(closes.now_ns(), 3000);
    masters.set_time(64'd3000);
    #(20.0 * env.model.core_period);
    align_masters();
    run_cycles(5, "set before the first close");

    // a set to 1 us, 15 us after a close, gives m = 1 + (20 - 15) us
    masters.wait_phase(5, 35000.0);
    closes.moved(closes.now_ns(), 1000);
    masters.set_time(64'd1000);
    #(20.0 * env.model.core_period);
    align_masters();
    run_cycles(2, "set 15 us after a close");

    masters.wait_phase(2, 40000.0);
    env.bus.write(RegControl, 32'h0);
    closes.disabled();
    env.api.sync_prediction = closes;
    accepted = sync.accepted;
    tests.finish_and_check('{300, 301, 302, 303});
    tests.results = $sformatf(
        {
          "D 20 us, L 50 us; first close at D as collection 0 after an enable at 5 us, after a set ",
          "to 3 us before the first close and after a set to 1 us 15 us after a close; accepted ",
          "%0d %0d %0d %0d, steps %0d; states at close%s"
        },
        accepted[0],
        accepted[1],
        accepted[2],
        accepted[3],
        sync.steps,
        reached
    );
  endtask
endclass
