localparam int LaunchChainWrites = 622;
localparam real LaunchChainApartNs = 8000.0;

// The residence in a correction may differ from the wire's by the arrival error of XGMII
// receive and the start error that TT frames are allowed.
localparam real LaunchResidenceNs = 5.2 + TtAccuracyNs;

// frames for the next port, sync frames among them, at the smallest gap or at gaps drawn
// from a range of bytes
class hg_launch_feed;
  hg_env                 env;
  hg_xgmii_driver        driver;
  hg_tt_tests            factory;
  int                    port;
  bit                    running;
  bit                    on;
  bit             [47:0] mac;
  int                    sync_percent;
  int                    tight_percent;
  int                    tight_bases    [$] = '{68, 73};
  int                    gap_min        = -1;
  int                    gap_max;
  hg_frame               last;
  hg_frame               syncs          [$];
  int unsigned           sent;

  function new(hg_env environment, hg_tt_tests tt_cases, int port_index);
    int base;
    env     = environment;
    factory = tt_cases;
    port    = port_index;
    driver  = environment.drivers[port_index];
    if ($value$plusargs("TIGHT_BASE=%d", base)) tight_bases = '{base};
  endfunction

  // After 68, 88 and 108 bytes the earliest start that the gap rules allow is at a 12-byte
  // gap, 3 bytes ahead of the projected spacing W + G, the least of any length. After 73,
  // 93 and 113 bytes W + G is exactly the wire time with a 15-byte gap.
  function int pick_length();
    if ($urandom_range(99) >= tight_percent) return 60 + $urandom_range(4);
    return tight_bases[$urandom_range(tight_bases.size() - 1)] + 20 * $urandom_range(2);
  endfunction

  task run();
    running = 1'b1;
    while (running) begin
      hg_frame frame;
      int length;
      @(negedge driver.vif.clk);
      if (!on || driver.pending.size() != 0) continue;
      if (gap_min >= 0 && last != null && last.start_time == 0.0) continue;
      length = pick_length();
      if ($urandom_range(99) < sync_percent) begin
        frame = factory.sync_frame(mac, port, length, {$urandom, $urandom});
        syncs.push_back(frame);
      end else frame = env.make_frame(mac, port, length);

      // the driver starts a frame on the next lane 0 or 4 after not_before
      if (gap_min >= 0 && last != null)
        frame.not_before = last.start_time - driver.link_delay
            + real'(last.data.size() + 12 + $urandom_range(gap_max, gap_min)) * 800.0;
      driver.send(frame);
      last = frame;
      sent++;
    end
  endtask
endclass

class hg_sync_launch_tests extends hg_recv_chain_tests;
  hg_launch_feed feeds          [MacPorts];
  int            chain_rounds   = 2;
  int            sync_percent   = 100;
  int            tight_percent  = 75;
  int            backlog_sets   = 12;
  int            sync_checked;
  int            sync_outside;
  real           residence_worst;
  int            tight_pairs;
  int            exact_pairs;
  real           pair_short_worst = 1.0e9;
  longint        late_launch;
  longint        sync_late;
  longint        refused;
  int            stubs;
  int            lost;

  function new(hg_tests base);
    super.new(base);
    void'($value$plusargs("CHAIN_ROUNDS=%d", chain_rounds));
    void'($value$plusargs("SYNC_PERCENT=%d", sync_percent));
    void'($value$plusargs("TIGHT_PERCENT=%d", tight_percent));
    void'($value$plusargs("BACKLOG_SETS=%d", backlog_sets));
  endfunction

  task run(string name);
    case (name)
      "sync_launch_backlog": run_backlog();
      default: tb_error($sformatf("unknown sync launch test %s", name));
    endcase
  endtask

  // setup

  // CYCLE_LEN at its reset value and the schedule started on empty tables in both banks
  task begin_launch(ref int streams[$]);
    real start_ns;
    tt_cases = new(tests);
    env.api.calibrate_time();
    tt_cases.read_free(tt_cases.idle_free);
    clock.measure_delays();
    measure_spacing();
    clock.calibrate();
    mark_edges();
    env.model.exact_clock = clock;
    timelines.push_back('{cycle: clock.base_cycle, value: clock.base_time});
    bursts++;
    api = new(env, tt_cases.sched);
    env.keep_captures = 1'b1;

    tests.add_port_streams();
    for (int port = 0; port < MacPorts; port++) streams.push_back(100 + port);
    foreach (feeds[port]) begin
      automatic int index = port;
      feeds[index] = new(env, tt_cases, index);
      feeds[index].mac = stream_mac(100 + (index + 1) % MacPorts);
      fork
        feeds[index].run();
      join_none
    end
    tt_cases.sched.validate_and_compare(0);
    start_ns = tt_cases.sched.now_ns() + 2000.0;
    tt_cases.sched.start(0, start_ns);
    tt_cases.wait_ns(start_ns + 3000.0);
  endtask

  task load(bit on);
    foreach (feeds[port]) feeds[port].on = on;
  endtask

  task shape(bit least, int sync_percent, int tight_percent, int gap_min, int gap_max);
    foreach (feeds[port]) begin
      env.drivers[port].least_gaps = least;
      feeds[port].sync_percent = sync_percent;
      feeds[port].tight_percent = tight_percent;
      feeds[port].gap_min = gap_min;
      feeds[port].gap_max = gap_max;
      feeds[port].last = null;
    end
  endtask

  // rounds

  // one TIME_SET 2 us ahead, to a whole ns 500 ns later, followed by the model
  task set_ahead();
    real now_ns = tt_cases.sched.now_ns();
    longint unsigned values[$] = '{64'(longint'(now_ns)) + 2500};
    bit [15:0] addresses[$];
    bit [31:0] words[$];
    longint cycles[$];
    longint effects[$];
    plan_sets(clock.cycle_reaching(64'(longint'(now_ns + 2000.0))), values, addresses, words,
              cycles, effects);
    write_burst(addresses, words, cycles, effects, values);
    note_chain(edge_at(effects[0]), edge_at(effects[$]), 1);
    tt_cases.wait_ns(real'(values[0]) + 300.0);
    tt_cases.tt.seek(real'(values[0]) + 150.0);
  endtask

  // Every link at the smallest gap, faster than an egress port sends, so each port stays
  // backlogged with sync frames and its lower-class sync frames take S = P. A time set
  // ends each stretch, because after a set the fractions of synchronized and continuous
  // time differ and the launch times carried into continuous time can come 1 ns earlier.
  // The load pauses for 2.5 us after each set, about the time that lower classes wait for
  // it, so the backlog does not grow from one stretch to the next.
  task backlog_round();
    tb_info($sformatf("backlog of sync frames in %0d stretches, each ended by a set",
                      backlog_sets));
    shape(1'b1, sync_percent, tight_percent, -1, 0);
    for (int set = 0; set < backlog_sets; set++) begin
      load(1'b1);
      tt_cases.wait_ns(tt_cases.sched.now_ns() + 3000.0);
      set_ahead();
      load(1'b0);
      tt_cases.wait_ns(tt_cases.sched.now_ns() + 2500.0);
    end
    tt_cases.wait_ns(tt_cases.sched.now_ns() + 12000.0);
  endtask

  // Frames of 60 to 64 bytes at gaps of about 20 to 40 bytes, half of them sync frames.
  // A frozen chain of TIME_SET_HI writes starts 500 ns after the load and the same chain
  // follows 8 us after its last write. Lower classes wait through each chain and its seek,
  // and the ports send their backlog after it.
  task chain_round(int round);
    real now_ns = tt_cases.sched.now_ns();
    longint unsigned value = 64'(longint'(now_ns)) + 4000;
    longint first = clock.cycle_reaching(64'(longint'(now_ns + 2500.0)));
    tb_info($sformatf("round %0d: two chains of %0d sets under 70 %% load", round,
                      LaunchChainWrites));
    shape(1'b0, 50, 0, 20, 32);
    for (int chain = 0; chain < 2; chain++) begin
      longint unsigned values[$];
      bit [15:0] addresses[$];
      bit [31:0] words[$];
      longint cycles[$];
      longint effects[$];
      repeat (LaunchChainWrites) values.push_back(value);
      plan_sets(first, values, addresses, words, cycles, effects);
      if (chain == 0)
        fork
          begin
            #(edge_at(first) - $realtime - 500000.0);
            load(1'b1);
          end
        join_none
      write_burst(addresses, words, cycles, effects, values);
      note_chain(edge_at(effects[0]), edge_at(effects[$]), values.size());
      tt_cases.wait_ns(real'(value) + 300.0);
      tt_cases.tt.seek(real'(value) + 150.0);
      first = cycles[$] + longint'($ceil(LaunchChainApartNs / env.model.ns_per_cycle));
    end
    tt_cases.wait_ns(real'(value) + 20000.0);
    load(1'b0);
    tt_cases.wait_ns(real'(value) + 30000.0);
  endtask

  // checks

  // Each sync copy's correction against the wire in continuous time, and each pair of sync
  // copies against the projected spacing of the first, W(len) + G.
  function void check_copies();
    hg_frame originals[int];
    hg_frame ahead[MacPorts];
    hg_frame wire_ahead[MacPorts];
    foreach (feeds[port])
      foreach (feeds[port].syncs[i]) originals[feeds[port].syncs[i].id] = feeds[port].syncs[i];
    foreach (env.captures[i]) begin
      hg_frame copy = env.captures[i];
      int payload = hg_model::sync_payload(copy.data);
      int unsigned id;
      hg_frame original;
      real expected;
      real seen;
      real error;
      if (copy.egress >= MacPorts) continue;
      if (copy.error_char || !copy.fcs_ok) begin
        hg_frame previous = wire_ahead[copy.egress];
        string kind = "ordinary";
        if (copy.data.size() == 0) stubs++;
        if (previous != null && hg_model::sync_payload(previous.data) >= 0) kind = "sync";
        if (copy.data.size() == 0 && previous != null)
          tb_info($sformatf(
                  {
                    "port %0d: sync frame cut after its SFD at %.1f ns, %.1f ns after the ",
                    "start of the %0d-byte %s frame ahead, whose W + G is %0d ns"
                  },
                  copy.egress, copy.start_time / 1000.0,
                  (copy.start_time - previous.start_time) / 1000.0, previous.data.size(), kind,
                  tt_wire_ns(previous.data.size()) + TtGapNs));
        ahead[copy.egress] = null;
        wire_ahead[copy.egress] = copy;
        continue;
      end
      wire_ahead[copy.egress] = copy;
      if (payload < 0) begin
        ahead[copy.egress] = null;
        continue;
      end
      id = {copy.data[payload+4], copy.data[payload+5], copy.data[payload+6], copy.data[payload+7]};
      if (!originals.exists(id)) begin
        tb_error($sformatf("port %0d: sync copy %0d was never sent", copy.egress, id));
        continue;
      end
      original = originals[id];
      expected = (copy.start_time - original.start_time) / env.model.core_period
          * env.model.ns_per_cycle;
      seen = real'(longint'(hg_sync_frame::get64(copy.data, payload + 16)
                            - hg_sync_frame::get64(original.data, payload + 16))) / 65536.0;
      error = seen - expected;
      sync_checked++;
      if ((error < 0 ? -error : error)
          > (residence_worst < 0 ? -residence_worst : residence_worst))
        residence_worst = error;
      if (error > LaunchResidenceNs || error < -LaunchResidenceNs) begin
        sync_outside++;
        if (sync_outside <= 5)
          tb_error($sformatf(
                   "port %0d: sync frame %0d with residence %.2f ns in its correction, %.2f ns on the wire",
                   copy.egress, id, seen, expected));
      end
      if (ahead[copy.egress] != null) begin
        hg_frame previous = ahead[copy.egress];
        real projected = real'(tt_wire_ns(previous.data.size()) + TtGapNs);
        real spacing = (copy.start_time - previous.start_time) / 1000.0;
        if (spacing < projected + 1.6) begin
          tight_pairs++;
          if ((previous.data.size() + 12) % 5 == 0 && (previous.data.size() + 27) % 4 == 0)
            exact_pairs++;
        end
        if (spacing - projected < pair_short_worst) pair_short_worst = spacing - projected;
        if ($test$plusargs("TRACE_PAIRS"))
          tb_info($sformatf("pair port %0d len %0d spacing %.1f projected %.1f gap %0d",
                            copy.egress, previous.data.size(), spacing, projected,
                            int'(spacing / 0.8) - previous.data.size() - 12));
      end
      ahead[copy.egress] = copy;
    end
  endfunction

  // no launch found late, no frame refused, every frame sent once and every sync frame whole
  task check_counts();
    int offered = 0;
    int syncs = 0;
    int whole = 0;
    for (int port = 0; port < MacPorts; port++) begin
      hg_counter_t counter;
      env.api.read_counter(1, EgressKinds * port + KindLateLaunch, counter);
      late_launch += longint'(counter.frames);
      env.api.read_counter(1, EgressKinds * port + KindSyncLate, counter);
      sync_late += longint'(counter.frames);
      env.api.read_counter(0, 16 * port + ReasonBuffer, counter);
      refused += longint'(counter.frames);
      offered += feeds[port].sent;
      syncs += feeds[port].syncs.size();
    end
    foreach (env.captures[i])
      if (env.captures[i].egress < MacPorts && !env.captures[i].error_char && env.captures[i].fcs_ok)
        whole++;
    lost = offered - whole;
    if (late_launch != 0 || sync_late != 0)
      tb_error($sformatf("%0d launches counted as LATE_LAUNCH and %0d as SYNC_LATE, expected none",
                         late_launch, sync_late));
    if (stubs != 0) tb_error($sformatf("%0d sync frames cut after their SFD", stubs));
    if (refused != 0) tb_error($sformatf("%0d frames refused as BUFFER", refused));
    if (lost != 0)
      tb_error($sformatf("%0d frames offered and %0d copies left whole", offered, whole));
    if (sync_checked != syncs)
      tb_error($sformatf("%0d sync frames left whole, %0d sent", sync_checked, syncs));
  endtask

  // tests

  task run_backlog();
    int streams[$];
    int offered = 0;
    int syncs = 0;
    longint receive_errors;
    string receive_text;
    begin_launch(streams);
    backlog_round();
    for (int round = 0; round < chain_rounds; round++) chain_round(round);
    tt_cases.sched.stop(tt_cases.sched.now_ns() + 1000.0);
    foreach (feeds[port]) feeds[port].running = 1'b0;
    tt_cases.stop_feeds();
    tt_cases.finish(streams);
    tests.check_link_errors();
    check_receive(receive_errors, receive_text);
    check_copies();
    check_counts();
    foreach (feeds[port]) begin
      offered += feeds[port].sent;
      syncs += feeds[port].syncs.size();
    end
    if (tight_pairs < 1000)
      tb_error($sformatf("only %0d pairs of sync frames at their projected spacing", tight_pairs));
    tests.results = $sformatf(
        {
          "%0d stretches of backlog, each ended by a time set, with sync frames of 60 to 64, ",
          "68 to 108 and 73 to 113 bytes at the smallest gap, then %0d rounds of two chains of ",
          "%0d sets under 60 to 64-byte frames at 20 to 40-byte gaps; frames offered %0d, %0d ",
          "of them sync frames; sync frames whole %0d, residence error worst %.2f ns (bound ",
          "%.1f), %0d outside; pairs of sync frames at the projected spacing %0d, %0d of them ",
          "after 73, 93 or 113 bytes, closest %.2f ns against W + G; ",
          "LATE_LAUNCH %0d, SYNC_LATE %0d, cut %0d, refused %0d, offered less whole copies %0d; ",
          "receive errors %0d (%s); frames the model did not expect %0d"
        },
        backlog_sets,
        chain_rounds,
        LaunchChainWrites,
        offered,
        syncs,
        sync_checked,
        residence_worst,
        LaunchResidenceNs,
        sync_outside,
        tight_pairs,
        exact_pairs,
        pair_short_worst,
        late_launch,
        sync_late,
        stubs,
        refused,
        lost,
        receive_errors,
        receive_text,
        env.model.unexpected
    );
  endtask
endclass
