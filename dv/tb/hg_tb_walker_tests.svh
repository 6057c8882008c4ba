localparam int unsigned WalkerCycleNs = 14000;
localparam int WalkerFirstStream = 960;
localparam int WalkerStreams = 3;
localparam int unsigned WalkerMaxLen = 300;
localparam int WalkerEgress = 3;
localparam int WalkerSecondEgress = 5;

// stream windows and arrivals
localparam int unsigned WalkerOpen[WalkerStreams] = '{1000, 2000, 8400};
localparam int unsigned WalkerClose[WalkerStreams] = '{2500, 3500, 8600};
localparam int unsigned WalkerArrival[WalkerStreams] = '{1700, 2700, 8500};

// entry offsets by bank, port and stream, with stream 1 first in bank 1
localparam int unsigned WalkerOffsets[2][2][WalkerStreams] = '{
    '{'{6000, 8000, 10000}, '{5700, 7700, 9700}},
    '{'{8800, 4700, 11000}, '{8500, 4600, 10700}}
};

// 3 x 2^29 cycles put since (2^30 behind the old cycle number outside a retire interval)
// ahead of the new cycle number as a signed 32-bit difference
localparam longint WalkerFarCycles = 64'd3 << 29;

// set instant, ahead of every entry
localparam int unsigned WalkerSetNs = 1500;

// landings past two bank 0 entries, or past the first entry of either bank
localparam int unsigned WalkerLandLate = 7900;
localparam int unsigned WalkerLandEarly = 6400;

class hg_walker_tests extends hg_set_burst_tests;
  int    egress_ports  [$];
  int    walker_streams[$];
  int    far_sets;
  int    back_sets;
  string landings;
  int    checks;

  function new(hg_tests base);
    super.new(base);
  endfunction

  task run(string name);
    case (name)
      "walker_far_set": run_far_set();
      "walker_far_sets": run_far_sets();
      default: tb_error($sformatf("unknown walker test %s", name));
    endcase
  endtask

  function int walker_stream(int k);
    return WalkerFirstStream + k;
  endfunction

  function real walker_start(longint cycle);
    return tt_cases.tt.cycle_start(cycle);
  endfunction

  // model table in offset order
  function void walker_table(int bank, int port);
    int slot = port == WalkerEgress ? 0 : 1;
    hg_tt_entry_t entries[$];
    for (int k = 0; k < WalkerStreams; k++) begin
      hg_tt_entry_t entry = '{
          offset: WalkerOffsets[bank][slot][k],
          stream: walker_stream(k),
          next_cycle: 1'b0
      };
      int index = entries.size();
      while (index > 0 && entries[index-1].offset > entry.offset) index--;
      entries.insert(index, entry);
    end
    tt_cases.tt.tables[bank][port] = entries;
  endfunction

  // streams, records and bank 0 tables
  task walker_setup(int ports[$]);
    bit [8:0] mask = '0;
    egress_ports = ports;
    foreach (ports[i]) mask[ports[i]] = 1'b1;
    tt_cases = new(tests);
    tt_cases.setup(WalkerCycleNs);
    clock.measure_delays();
    clock.calibrate();
    mark_edges();
    env.model.exact_clock = clock;

    for (int bank = 0; bank < 2; bank++)
      for (int k = 0; k < WalkerStreams; k++)
        tt_cases.sched.add_tt_stream(bank, walker_stream(k), mask, WalkerMaxLen, WalkerOpen[k],
                                     WalkerClose[k], stream_mac(walker_stream(k)));
    for (int k = 0; k < WalkerStreams; k++) walker_streams.push_back(walker_stream(k));
    foreach (ports[i]) walker_table(0, ports[i]);
    tt_cases.sched.load_tables(0);
    tt_cases.sched.validate_and_compare(0);
  endtask

  // one frame per chosen stream
  function void send_cycle(longint cycle, bit [WalkerStreams-1:0] chosen);
    for (int k = 0; k < WalkerStreams; k++) begin
      hg_frame frame;
      if (!chosen[k]) continue;
      frame = env.make_frame(stream_mac(walker_stream(k)), k, 80 + 40 * k);
      tt_cases.send_tt_at(k, frame, walker_start(cycle) + real'(WalkerArrival[k]));
    end
  endfunction

  // set from cycle from to offset ns into cycle to
  task land(longint from, longint to, int unsigned offset, string what);
    longint unsigned target = 64'(to) * WalkerCycleNs + offset;
    longint performed;
    if (env.model.ns_at($realtime) > walker_start(from) + 1000.0)
      tb_error($sformatf("%s: the set is due in cycle %0d, already %.0f ns in", what, from,
                         env.model.ns_at($realtime) - walker_start(from)));
    tt_cases.wait_ns(walker_start(from) + 1000.0);
    tt_cases.tt.advance_all(env.model.ns_at($realtime));

    // the model's cursors stay invalid until its seek, because an egress event in between
    // would advance them across the whole jump
    foreach (tt_cases.tt.cursor_valid[port]) tt_cases.tt.cursor_valid[port] = 1'b0;
    performed = clock.cycle_reaching(64'(from) * WalkerCycleNs + WalkerSetNs);
    tb_info($sformatf("%s: cycle %0d to %0d ns into cycle %0d (number 0x%08x)", what, from,
                      offset, to, tt_cases.tt.cycle_number(to)));
    set_time_at(target, performed, what);
    tt_cases.tt.seek(real'(target) + 200.0);
    wait_cycle_valid(what);
  endtask

  // far set, landing cycle returned
  task far_set(longint from, int ahead, int unsigned offset, string what, output longint to);
    to = from + WalkerFarCycles + ahead;
    land(from, to, offset, what);
    landings = {landings, landings == "" ? "" : ", ", $sformatf("3 x 2^29 + %0d", ahead)};
    far_sets++;
  endtask

  // TT_EMPTY of every egress port against the model, outside the handling of any entry
  task check_empty(string what);
    tt_cases.tt.advance_all(env.model.ns_at($realtime));
    foreach (egress_ports[i]) begin
      hg_counter_t counter;
      int port = egress_ports[i];
      env.api.read_counter(1, EgressKinds * port + KindTtEmpty, counter);
      if (counter.frames != tt_cases.tt.empty[port].frames)
        tb_error($sformatf("%s: port %0d TT_EMPTY %0d, expected %0d", what, port, counter.frames,
                           tt_cases.tt.empty[port].frames));
    end
    checks++;
  endtask

  // frames of the third stream in the landing cycle and of the chosen ones in the next,
  // TT_EMPTY checked before the entries of the next
  task after_landing(longint landed, bit [WalkerStreams-1:0] chosen, string what);
    send_cycle(landed, 3'b100);
    send_cycle(landed + 1, chosen);
    tt_cases.wait_ns(walker_start(landed + 1) + 500.0);
    check_empty(what);
  endtask

  task walker_finish();
    tt_cases.stop_feeds();
    tt_cases.finish(walker_streams);
    tests.check_link_errors();
    if (tt_cases.tt.launched.sum() != copies_expected() || late_frames() != 0)
      tb_error($sformatf("%0d TT frames sent and %0d counted as TT_LATE, %0d copies admitted",
                         tt_cases.tt.launched.sum(), late_frames(), copies_expected()));
  endtask

  // admitted copies, one per egress port
  function int copies_expected();
    int count = 0;
    foreach (env.model.expects[i])
    if (env.model.expects[i].class_code == ClassTt
        && env.model.expects[i].final_reason == ReasonForwarded)
      count += $countones(env.model.expects[i].mask);
    return count;
  endfunction

  function string port_counts();
    string text = "";
    foreach (egress_ports[i]) begin
      int port = egress_ports[i];
      text = {
        text,
        i == 0 ? "" : "; ",
        $sformatf(
            "port %0d SENT %0d, TT_EMPTY %0d, TT_LATE %0d",
            port,
            tt_cases.tt.launched[port],
            tt_cases.tt.empty[port].frames,
            tt_cases.tt.late[port].frames
        )
      };
    end
    return text;
  endfunction

  // one far set, bank 1 empty
  task run_far_set();
    longint cycle;
    longint landed;
    walker_setup('{WalkerEgress});
    cycle = tt_cases.tt.cycle_of(env.model.ns_at($realtime)) + 2;
    tt_cases.sched.start(0, walker_start(cycle) + 1000.0);
    send_cycle(cycle + 1, 3'b111);
    send_cycle(cycle + 2, 3'b101);
    far_set(cycle + 3, 2, WalkerLandLate, "far set", landed);
    after_landing(landed, 3'b111, "far set");
    send_cycle(landed + 2, 3'b110);
    tt_cases.sched.stop(walker_start(landed + 3) + real'(WalkerSetNs));
    walker_finish();
    tests.results = $sformatf(
        {
          "%0d-ns cycle, one far set of %s cycles to 0x%08x; %s; TT_EMPTY checked after %0d ",
          "landing; worst start error (frames early/late ns) %s"
        },
        WalkerCycleNs,
        landings,
        tt_cases.tt.cycle_number(landed),
        port_counts(),
        checks,
        tt_cases.tt.accuracy_text()
    );
  endtask

  // far sets, then sets back before a commit's boundary inside and after its retire interval
  task run_far_sets();
    hg_reconfig_api api;
    int ahead[3] = '{1, 3, 4};
    longint cycle;
    longint landed;
    longint boundary;
    longint since_end;
    real since_end_ns;
    walker_setup('{WalkerEgress, WalkerSecondEgress});
    api = new(env, tt_cases.sched);
    cycle = tt_cases.tt.cycle_of(env.model.ns_at($realtime)) + 2;
    tt_cases.sched.start(0, walker_start(cycle) + 1000.0);
    send_cycle(cycle + 1, 3'b111);
    cycle += 2;
    foreach (ahead[i]) begin
      string what = $sformatf("far set %0d", i + 1);
      far_set(cycle, ahead[i], WalkerLandLate, what, landed);
      after_landing(landed, i == 1 ? 3'b011 : 3'b111, what);
      cycle = landed + 2;
    end

    // bank 1 in its own order
    tt_cases.wait_ns(walker_start(cycle) + 1000.0);
    foreach (egress_ports[i]) walker_table(1, egress_ports[i]);
    tt_cases.sched.load_tables(1);
    tt_cases.sched.validate_and_compare(1);
    commit_next(api, 0, boundary, since_end);
    send_cycle(boundary - 1, 3'b111);

    // set back, retire interval
    land(boundary, boundary - 1, WalkerLandEarly, "set back in the retire interval");
    back_sets++;

    // retire interval ends after the entries of the landing cycle
    since_end_ns = env.model.ns_at(edge_at(since_end));
    if (since_end_ns < walker_start(boundary) + 3000.0
        || since_end_ns > walker_start(boundary) + 7900.0)
      tb_error($sformatf("the retire interval ends %.0f ns into the boundary cycle after the set",
                         since_end_ns - walker_start(boundary)));
    after_landing(boundary - 1, 3'b111, "set back in the retire interval");
    api.expect_result(SchedResultActivated, "commit");

    // set back after it
    land(boundary + 1, boundary - 1, WalkerLandEarly, "set back after the retire interval");
    back_sets++;
    after_landing(boundary - 1, 3'b101, "set back after the retire interval");

    // far set, bank 1 active
    far_set(boundary + 1, 2, WalkerLandEarly, "far set after the retire interval", landed);
    after_landing(landed, 3'b111, "far set after the retire interval");
    tt_cases.sched.stop(walker_start(landed + 2) + real'(WalkerSetNs));
    walker_finish();
    tests.results = $sformatf(
        {
          "%0d-ns cycle, %0d far sets of %s cycles, the last to 0x%08x, %0d sets back before ",
          "the boundary of a commit; %s; TT_EMPTY checked after %0d landings; worst start ",
          "error (frames early/late ns) %s"
        },
        WalkerCycleNs,
        far_sets,
        landings,
        tt_cases.tt.cycle_number(landed),
        back_sets,
        port_counts(),
        checks,
        tt_cases.tt.accuracy_text()
    );
  endtask
endclass
