localparam bit [63:0] ResetIncrement = 64'h1_bd37_a6f5;

class hg_servo_tests extends hg_sync_tests;
  int unsigned kept_closes[7];
  int          synchronized_at = -1;
  int          bias_at = -1;
  int          lost_at = -1;
  int          stepped_at = -1;
  longint      jump_step;
  real         jump_error;
  string       visited = "";

  // increment in use, the one it replaced and the end of the write's cycle w
  bit   [63:0] increment_now = ResetIncrement;
  bit   [63:0] increment_before = ResetIncrement;
  realtime     increment_written;
  bit          offsets_read[int];

  function new(hg_tests base);
    super.new(base);
  endfunction

  task run(string name);
    case (name)
      "sync_eight_masters": run_sync_eight_masters();
      "sync_lost_step": run_sync_lost_step();
      "time_increment": run_time_increment();
      default: tb_error($sformatf("unknown test %s", name));
    endcase
  endtask

  // seven correct masters on ports 0 to 6, an arbitrary one on port 7
  task add_eight_masters();
    real ppm[7] = '{100.0, -100.0, 60.0, -35.0, 85.0, -70.0, 10.0};
    real delay[7] = '{500.0, 1000.0, 2050.0, 777.0, 1500.0, 320.0, 1210.0};
    hg_sync_master master;
    for (int id = 0; id < 7; id++) begin
      master = new(sync, id, id, 300 + id, ppm[id], delay[id], 1000 + 300 * id);
      add_master(master);
    end
    master = new(sync, 7, 7, 307, -80.0, 640.0, 3200);
    master.mode = MasterArbitrary;
    add_master(master);
  endtask

  // Spread of the correct masters. The extremes are masters 2 and 3, and the others
  // average to their midpoint, so the target holds while the sums of the average
  // are large enough to expose a wrong reciprocal.
  task run_masters(int phases[$], bit [7:0] masks[$], int spread_from, int bias_from);
    longint cycle;
    real spread[7] = '{-120.0, 80.0, -200.0, 200.0, 80.0, -40.0, 0.0};
    int plan[$];

    add_eight_masters();
    start_switch_ahead();
    enable_sync(cycle);
    foreach (phases[p]) for (int i = 0; i < phases[p]; i++) plan.push_back(p);

    for (int index = 0; index < plan.size(); index++) begin
      int phase = plan[index];
      bit judge = index >= 9 && (bias_from < 0 || phase < bias_from);
      hg_sync_state_e previous = sync.state;
      int unsigned steps_before = sync.steps;
      longint rate_prior = sync.rate;
      longint unsigned ns;
      longint unsigned late_ns;
      realtime sampled;
      realtime late_at;

      if (phase == spread_from && plan[index-1] != phase)
        foreach (spread[id]) sync.masters[id].bias_ns = spread[id];

      // all correct masters a further 400 ns ahead
      if (phase == bias_from && bias_at < 0) begin
        if (sync.state != SyncSynchronized)
          tb_error($sformatf("state %s before the masters were biased", sync.state.name()));
        foreach (spread[id]) sync.masters[id].bias_ns = spread[id] + 400.0;
        bias_at = index;
      end
      foreach (sync.masters[id]) sync.masters[id].active = masks[phase][id];
      plan_cycle(cycle);
      wait_phase(cycle, 6500.0);
      sample_target(judge, ns, sampled);
      wait_phase(cycle, 40000.0);
      judge_cycle(cycle, ns, sampled, 1'b1);
      sample_target(judge, late_ns, late_at);
      if (sync.last_kept > 0) kept_closes[sync.last_kept]++;

      if (sync.state != previous) visited = {visited, $sformatf(" %0d:%s", index, sync.state.name())};
      if (sync.state == SyncSynchronized && synchronized_at < 0) synchronized_at = index;
      if (previous == SyncSynchronized && sync.state == SyncLost) lost_at = index;

      // the time moves across the close by its step alone, on top of the rate before and after it
      begin
        longint unsigned close_ns = 64'(judged_point);
        real rate_before = (real'(ResetIncrement) + real'(rate_prior)) / 4294967296.0;
        real rate_after = (real'(ResetIncrement) + real'(sync.rate)) / 4294967296.0;
        real cycles = (late_at - sampled) / env.model.core_period;
        real expected = real'(close_ns - ns)
            + (cycles - real'(close_ns - ns) / rate_before) * rate_after + real'(sync.last_step);
        real error = real'(longint'(late_ns - ns)) - expected;
        if (error > 4.0 || error < -4.0)
          mismatch($sformatf(
                   "cycle %0d: time moved by %0d ns across the close, expected %.1f ns with a step of %0d ns",
                   cycle,
                   longint'(late_ns - ns),
                   expected,
                   sync.last_step
                   ));
        if (previous == SyncLost && sync.state == SyncIntegrating) begin
          stepped_at = index;
          jump_step  = sync.last_step;
          jump_error = error;
          if (sync.steps != steps_before + 1 || jump_step == 0)
            tb_error("the close that left LOST made no step");
        end
      end
      cycle++;
    end
    predict_idle_closes();
    check_sync_counters();
    tests.finish_and_check('{300, 301, 302, 303, 304, 305, 306, 307});
  endtask

  task run_sync_eight_masters();
    run_masters('{10, 3, 3}, '{8'hff, 8'h3f, 8'h7f}, 1, -1);
    if (synchronized_at < 0 || synchronized_at >= 9) tb_error("not SYNCHRONIZED by the tenth close");
    for (int kept = 4; kept <= 6; kept++)
      if (kept_closes[kept] == 0) tb_error($sformatf("no usable close kept %0d readings", kept));
    tests.results = $sformatf(
        {
          "8 masters (one arbitrary) for 10 cycles, 6 and 7 correct ones spread over 400 ns for 3 ",
          "each; usable closes keeping 3/4/5/6 readings %0d/%0d/%0d/%0d; state changes at close%s; ",
          "%0d steps; from cycle 10 on %0d samples, worst offset %.1f ns (bound 20)"
        },
        kept_closes[3],
        kept_closes[4],
        kept_closes[5],
        kept_closes[6],
        visited,
        sync.steps,
        target_samples,
        worst_offset
    );
  endtask

  task run_sync_lost_step();
    run_masters('{6, 4}, '{8'hff, 8'hff}, 1, 1);
    if (lost_at != bias_at + int'(sync.loss_cycles) - 1 || stepped_at != lost_at + 1)
      tb_error($sformatf(
               "biased from close %0d: LOST at %0d and stepped at %0d, expected LOST after %0d closes",
               bias_at,
               lost_at,
               stepped_at,
               sync.loss_cycles
               ));
    tests.results = $sformatf(
        {
          "8 masters (one arbitrary), the correct ones spread and 400 ns ahead from close %0d; ",
          "state changes at close%s; %0d steps, the one leaving LOST %0d ns with %.1f ns error"
        },
        bias_at,
        visited,
        sync.steps,
        jump_step,
        jump_error
    );
  endtask

  // synchronized time with its fraction, latched in the cycle the read is performed
  task read_time_fraction(output bit [95:0] value, output realtime sampled);
    bit [31:0] low;
    bit [31:0] high;
    bit [31:0] fraction;
    env.bus.read(RegTimeNsLo, low);
    sampled = env.bus.last_address_time + env.model.core_period;
    env.bus.read(RegTimeNsHi, high);
    env.bus.read(RegTimeFrac, fraction);
    value = {high, low, fraction};
  endtask

  // core cycle of a read less the cycle w of the last INCREMENT_NS write
  function longint cycles_after_write(realtime sampled);
    return longint'((sampled - increment_written) / env.model.core_period);
  endfunction

  // The cycles up to w + 7 add the old increment and the later ones the new.
  function bit [95:0] advance(realtime first_at, realtime last_at);
    longint first = cycles_after_write(first_at);
    longint last = cycles_after_write(last_at);
    longint old_cycles = (last < 7 ? last : 7) - first;
    longint new_cycles = last - (first > 7 ? first : 7);
    if (old_cycles < 0) old_cycles = 0;
    if (new_cycles < 0) new_cycles = 0;
    return 96'(old_cycles) * 96'(increment_before) + 96'(new_cycles) * 96'(increment_now);
  endfunction

  task check_advance(bit [95:0] first, realtime first_at, bit [95:0] last, realtime last_at,
                     string when);
    bit [95:0] expected = advance(first_at, last_at);
    if (last - first != expected)
      mismatch($sformatf(
               "%s: time advanced by 0x%0h from cycle w + %0d to w + %0d, expected 0x%0h (increment 0x%0h, before 0x%0h)",
               when,
               last - first,
               cycles_after_write(first_at),
               cycles_after_write(last_at),
               expected,
               increment_now,
               increment_before
               ));
  endtask

  // the first read follows the last write at once, the second 20 us later
  task check_rate(bit [63:0] increment, string when);
    bit [95:0] first;
    bit [95:0] last;
    realtime first_at;
    realtime last_at;
    if (increment != increment_now)
      tb_error($sformatf("%s: increment 0x%0h planned, 0x%0h written", when, increment, increment_now));
    read_time_fraction(first, first_at);
    #(20000000.0);
    read_time_fraction(last, last_at);
    check_advance(first, first_at, last, last_at, when);
  endtask

  // address and data together, so that the write is performed at a fixed distance
  // from its start
  task write_increment_ns(bit [63:0] increment);
    bit [1:0] response;
    env.bus.write_order(RegIncrementNs, increment[63:32], AddressWithData, response);
    if (response != 2'b00) mismatch($sformatf("INCREMENT_NS write: response %0d", response));
    increment_before = increment_now;
    increment_now = increment;
    increment_written = env.bus.last_response_time - env.model.core_period;
  endtask

  // One new increment per delay. The middle time read starts that many cycles after
  // the INCREMENT_NS write, so the reads land on either side of w + 7 and w + 8.
  task check_latency(bit [63:0] increments[$], int delays);
    for (int delay = 0; delay < delays; delay++) begin
      bit [63:0] increment = increments[delay % increments.size()];
      bit [95:0] values[3];
      realtime sampled[3];
      string when = $sformatf("increment 0x%0h after 0x%0h", increment, increment_now);
      env.bus.write(RegIncrementFrac, increment[31:0]);
      read_time_fraction(values[0], sampled[0]);
      fork
        write_increment_ns(increment);
        begin
          repeat (delay) @(negedge env.bus.vif.clk);
          read_time_fraction(values[1], sampled[1]);
        end
      join
      read_time_fraction(values[2], sampled[2]);
      check_advance(values[0], sampled[0], values[1], sampled[1], when);
      check_advance(values[1], sampled[1], values[2], sampled[2], when);
      check_advance(values[0], sampled[0], values[2], sampled[2], when);
      offsets_read[int'(cycles_after_write(sampled[1]))] = 1'b1;
    end
    for (int offset = 6; offset <= 9; offset++)
      if (!offsets_read.exists(offset))
        tb_error($sformatf("no time read performed in cycle w + %0d of an INCREMENT_NS write", offset));
  endtask

  task write_increment(bit [63:0] increment);
    bit [31:0] value;
    env.bus.write(RegIncrementFrac, increment[31:0]);
    write_increment_ns(increment);
    env.bus.read(RegIncrementFrac, value);
    if (value != increment[31:0]) mismatch($sformatf("INCREMENT_FRAC reads 0x%08x", value));
    env.bus.read(RegIncrementNs, value);
    if (value != increment[63:32]) mismatch($sformatf("INCREMENT_NS reads 0x%08x", value));
  endtask

  // stamps of one frame per port, sent 10 us after a time read so that they depend
  // on the increment
  task check_stamps(bit [63:0] increment, int round, inout real lowest, inout real highest);
    bit [95:0] origin;
    realtime origin_at;
    hg_frame frames[8];
    read_time_fraction(origin, origin_at);
    for (int port = 0; port < 8; port++) begin
      frames[port] = env.make_frame(stream_mac(100 + (port + 3) % 8), port, 60 + 91 * round + 13 * port);
      frames[port].force_lane = (round + port) % 2 == 0 ? 0 : 4;
      frames[port].not_before = origin_at + 10000000.0 + real'(port) * 300000.0;
      env.drivers[port].send(frames[port]);
    end
    #(origin_at + 15000000.0 - $realtime);
    for (int port = 0; port < 8; port++) begin
      longint unsigned arrival;
      real expected;
      real error;
      env.api.read_arrival(port, arrival);
      expected = real'(origin[95:32]) + real'(origin[31:0]) / 4294967296.0
          + (frames[port].start_time - origin_at) / env.model.core_period
          * real'(increment) / 4294967296.0;
      error = real'(arrival) - expected;
      if (error < lowest) lowest = error;
      if (error > highest) highest = error;

      // 5.2 ns stamp error, and the register holds whole ns
      if (error > 5.2 + 1.0 || error < -5.2 - 1.0)
        mismatch($sformatf(
                 "increment 0x%0h, port %0d lane %0d: arrival %0d ns, start character at %.2f ns",
                 increment,
                 port,
                 frames[port].start_lane,
                 arrival,
                 expected
                 ));
    end
  endtask

  task run_time_increment();
    real ppm[8] = '{-100.0, -60.0, -20.0, 0.0, 20.0, 50.0, 80.0, 100.0};
    bit [63:0] faster = 64'h1_c000_0000;
    bit [63:0] slower = 64'h1_b851_eb85;
    bit [63:0] whole = 64'h2_0000_0000;
    real lowest = 1.0e9;
    real highest = -1.0e9;
    bit [31:0] value;
    string offsets = "";

    foreach (rx_vif[port]) rx_vif[port].period = 6400.0 * (1.0 + ppm[port] * 1.0e-6);
    tests.add_port_streams();
    env.api.calibrate_time();
    env.bus.read(RegIncrementFrac, value);
    if (value != ResetIncrement[31:0]) mismatch($sformatf("INCREMENT_FRAC 0x%08x after reset", value));
    env.bus.read(RegIncrementNs, value);
    if (value != ResetIncrement[63:32]) mismatch($sformatf("INCREMENT_NS 0x%08x after reset", value));
    check_rate(ResetIncrement, "reset increment");

    // a fraction alone is staged until INCREMENT_NS is written
    env.bus.write(RegIncrementFrac, faster[31:0]);
    env.bus.read(RegIncrementFrac, value);
    if (value != faster[31:0]) mismatch($sformatf("staged INCREMENT_FRAC reads 0x%08x", value));
    check_rate(ResetIncrement, "fraction staged");
    write_increment_ns(faster);
    check_rate(faster, "1.75 ns");
    check_stamps(faster, 0, lowest, highest);
    check_latency('{slower, whole, faster}, 14);

    write_increment(slower);
    check_rate(slower, "1.72 ns");
    check_stamps(slower, 1, lowest, highest);
    write_increment(whole);
    check_rate(whole, "2 ns");

    // back to the reset increment
    write_increment(ResetIncrement);
    check_rate(ResetIncrement, "restored");
    check_stamps(ResetIncrement, 2, lowest, highest);
    tests.finish_and_check('{100, 101, 102, 103, 104, 105, 106, 107});
    foreach (offsets_read[offset]) offsets = {offsets, $sformatf(" %0d", offset)};
    tests.results = $sformatf(
        {
          "rate exact over 20 us at 0x%0h (reset, and with a staged fraction), 0x%0h, 0x%0h, ",
          "0x%0h and restored; new increment exact from cycle w + 8, reads in w +%s; ",
          "24 stamps at three increments, error %.2f to %.2f ns (bound 6.2)"
        },
        ResetIncrement,
        faster,
        slower,
        whole,
        offsets,
        lowest,
        highest
    );
  endtask
endclass
