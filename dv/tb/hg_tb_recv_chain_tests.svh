localparam int RecvFirstStream = 1000;
localparam int RecvWrites = 3000;
localparam int RecvTtStreams = 10;
localparam int unsigned RecvCycleNs = 50000;
localparam int unsigned RecvOtherCycleNs = 49990;
localparam int unsigned RecvBankOpen = 23000;
localparam int unsigned RecvBankClose = 25000;
localparam int RecvHostStream = 108;

// the hold of a commit is released in b + 4
localparam int HoldReleaseCycles = 4;

// An arrival is converted at most 0.5 us after it, so a set up to that long after an
// arrival can still give it its timeline.
localparam real RecvConvertNs = 500.0;

// the due times of a TT frame and the later starts that the frame ahead of it can cause
localparam real RecvSpreadNs = 120.0;

typedef enum int {
  RecvFrozen,
  RecvTwoCycles,
  RecvLengths
} hg_chain_kind_e;

class hg_recv_chain_tests extends hg_set_burst_tests;
  hg_reconfig_api  api;
  longint unsigned lengths      [$];
  realtime         lengths_from;
  realtime         lengths_to;
  int              chains;
  int              unplaced;
  int              chain_writes;
  real             chain_span_max;
  int              in_chain_placed;
  int              in_chain_admitted;
  int              in_chain_window;
  int              in_chain_sent;
  int              host_frames;
  int              host_in_chain;
  int              host_taken[int];
  int              writes         = RecvWrites;
  real             host_rate_min  = 1.0e9;
  realtime         due_times      [$];
  hg_frame         due_frames     [$];
  int              due_ports      [$];
  realtime         chain_begin    [$];
  realtime         chain_end      [$];
  real             latency_before;
  real             latency_inside;
  real             latency_after;
  int              after_frames   [MacPorts];
  real             after_rate_min = 1.0e9;

  function new(hg_tests base);
    super.new(base);
    void'($value$plusargs("CHAIN_WRITES=%d", writes));
    first_stream = RecvFirstStream;
    streams_b = RecvTtStreams;
    streams_c = 0;
  endfunction

  task run(string name);
    case (name)
      "recv_chain_min_gap": run_min_gap();
      "recv_chain_cycle_len": run_cycle_len();
      "recv_chain_end": run_chain_end();
      default: tb_error($sformatf("unknown receive chain test %s", name));
    endcase
  endtask

  // verdicts

  // The verdict of an arrival in each timeline in which its start stamp may be converted,
  // and in a length chain with each length written, -2 where they differ. Unlike judge,
  // the sets after the conversion do not move it.
  function longint judge_converted(realtime at, int window);
    longint result = -3;
    int first = 0;
    longint unsigned options[$];
    options.push_back(tt_cases.tt.cycle_len);
    if (lengths.size() > 0 && at >= lengths_from - RecvConvertNs * 1000.0 && at <= lengths_to)
      options = lengths;
    foreach (timelines[j]) if (edge_at(timelines[j].cycle) <= at) first = j;
    for (int j = first; j < timelines.size(); j++) begin
      if (j > first && edge_at(timelines[j].cycle) > at + RecvConvertNs * 1000.0) break;
      foreach (options[k]) begin
        longint this_one = verdict_at(ns_in(j, at), window, options[k]);
        if (this_one == -2 || (result != -3 && result != this_one)) return -2;
        result = this_one;
      end
    end
    return result;
  endfunction

  function longint judge_due(realtime due, int window);
    longint result = -3;
    for (real late = 0.0; late <= RecvSpreadNs; late += 20.0) begin
      longint this_one = judge_converted(due + late * 1000.0, window);
      if (this_one == -2 || (result != -3 && result != this_one)) return -2;
      result = this_one;
    end
    return result;
  endfunction

  function bit in_chain(realtime at);
    foreach (chain_begin[i]) if (at >= chain_begin[i] && at <= chain_end[i]) return 1'b1;
    return 1'b0;
  endfunction

  // A TT frame of the source due at an instant: a window B stream where it is admitted there,
  // the window A stream where it is admitted there or falls outside both windows. Frames
  // whose verdict a timeline or a length decides are left out.
  function void place_tt(int source, realtime due, string what);
    longint verdict_a;
    longint verdict_b;
    int kind;
    hg_frame frame;
    hg_placed_t entry;
    if (due < free_at[source]) return;
    verdict_a = judge_due(due, 0);
    verdict_b = judge_due(due, 1);
    if (verdict_a == -2 || verdict_b == -2) begin
      skipped++;
      return;
    end
    if (verdict_b >= 0 && taken[source] < streams_b) kind = 1 + taken[source]++;
    else if (verdict_a >= 0 && taken_late[source] == 0) begin
      kind = 0;
      taken_late[source] = 1;
    end else if (verdict_a < 0 && verdict_b < 0) kind = 0;
    else begin
      unplaced++;
      return;
    end
    frame = env.make_frame(stream_mac(stream_of(source, kind)), source, 60 + $urandom_range(4));
    push_at(source, frame, due);
    free_at[source] = due + 300000.0;
    entry.frame = frame;
    entry.window = window_of_kind(kind);
    entry.cycle = kind == 0 ? verdict_a : verdict_b;
    entry.what = what;
    entry.in_burst = in_chain(due);
    entry.prior = 0;
    if (entry.in_burst) in_chain_placed++;
    placed.push_back(entry);
  endfunction

  // A TT frame goes next on its link once due, and the BE load does not pause for it, so
  // it starts up to one frame time late.
  function void push_at(int source, hg_frame frame, realtime due);
    int index = due_times.size();
    while (index > 0 && due_times[index-1] > due) index--;
    due_times.insert(index, due);
    due_frames.insert(index, frame);
    due_ports.insert(index, source);
  endfunction

  task push_due();
    forever begin
      @(negedge ctrl_vif.clk_core);
      while (due_times.size() > 0 && due_times[0] <= $realtime) begin
        env.drivers[due_ports[0]].pending.push_front(due_frames[0]);
        void'(due_times.pop_front());
        void'(due_frames.pop_front());
        void'(due_ports.pop_front());
      end
    end
  endtask

  function void place_through(realtime from, realtime to, int count, string what);
    for (int k = 0; k < count; k++)
      for (int port = 0; port < MacPorts; port++)
        place_tt(port, from + (to - from) * real'(k) / real'(count) + real'(port) * 37000.0, what);
  endfunction

  // stimulus

  // BE frames of 60 to 64 bytes, 64 to 68 on the wire, with the smallest gaps
  task line_rate_load();
    foreach (burst_feeds[port]) begin
      burst_feeds[port].be_min = 60;
      burst_feeds[port].be_max = 64;
      env.drivers[port].least_gaps = 1'b1;
    end
  endtask

  // 60-byte host frames back to back to the host output
  task host_feed(realtime stop_at);
    env.host_driver.back_to_back = 1'b1;
    while ($realtime < stop_at) begin
      while (env.host_driver.pending.size() < 2) begin
        hg_frame frame = env.make_frame(stream_mac(RecvHostStream), HostPort, 60);
        env.host_driver.send(frame);
        host_frames++;
      end
      @(negedge ctrl_vif.clk_core);
    end
  endtask

  // HI writes at the shortest spacing of the bus, planned with their timelines
  function void plan_sets(longint first, longint unsigned values[$], ref bit [15:0] addresses[$],
                          ref bit [31:0] words[$], ref longint cycles[$], ref longint effects[$]);
    int gaps[$];
    foreach (values[i]) gaps.push_back(i == 0 ? 0 : spacing_min);
    plan_burst(first, gaps, values, addresses, words, cycles, effects);
    add_timelines(effects, values);
    chain_begin.push_back(edge_at(effects[0]));
    chain_end.push_back(edge_at(effects[$]));
  endfunction

  function void note_chain(realtime began, realtime ended, int count);
    real span = (ended - began) / 1000.0;
    chains++;
    chain_writes += count;
    if (span > chain_span_max) chain_span_max = span;
  endfunction

  // CYCLE_LEN writes of the other length and the test's own in turn, the last of the
  // test's own. No entry is handled from the first until the seek after the last.
  task write_lengths(longint first, int count);
    bit [15:0] addresses[$];
    bit [31:0] words[$];
    longint cycles[$];
    bit [1:0] responses[$];
    longint performed[$];
    for (int i = 0; i < count; i++) begin
      addresses.push_back(RegCycleLen);
      words.push_back(i % 2 == 0 ? RecvOtherCycleNs : RecvCycleNs);
      cycles.push_back(first + longint'(i * spacing_min));
    end
    fork
      begin
        realtime rising = edge_at(cycles[0]);
        if (rising > $realtime) #(rising - $realtime);
        tt_cases.tt.advance_all(env.model.ns_at($realtime));
        foreach (tt_cases.tt.cursor_valid[port]) tt_cases.tt.cursor_valid[port] = 1'b0;
      end
    join_none
    clock.write_at(addresses, words, cycles, "length chain", responses, performed);
    foreach (responses[i])
      if (responses[i] != 2'b00) tb_error($sformatf("length chain: write %0d response %0d", i, responses[i]));
    note_chain(edge_at(cycles[0]), edge_at(cycles[$]), count);
  endtask

  // setup

  // bank 1 routes each BE stream four ports on and opens window B at 23,000 ns, so the
  // epoch of a frame shows in its egress port or its TT admission
  task prepare_bank_one(ref int streams[$]);
    for (int stream = 100; stream < 100 + MacPorts; stream++) begin
      hg_stream_rec_t record = env.model.streams[0][stream];
      int code;
      record.port_mask = 9'(1 << ((stream - 100 + 4) % MacPorts));
      env.api.write_stream(1, stream, record, code);
      if (code != TblOk) tb_error($sformatf("STREAM_WRITE %0d bank 1: status %0d", stream, code));
    end
    begin
      int code;
      env.api.write_stream(1, RecvHostStream, env.model.streams[0][RecvHostStream], code);
      if (code != TblOk) tb_error($sformatf("STREAM_WRITE %0d bank 1: status %0d", RecvHostStream, code));
    end
    for (int port = 0; port < MacPorts; port++)
      for (int kind = 0; kind <= streams_b; kind++) begin
        int stream = stream_of(port, kind);
        bit b = window_of_kind(kind) == 1;
        tt_cases.sched.add_tt_stream(1, stream, env.model.streams[0][stream].port_mask, BurstMaxLen,
                                     b ? RecvBankOpen : BurstOpenA, b ? RecvBankClose : BurstCloseA);
      end
    for (int port = 0; port < MacPorts; port++) tt_cases.tt.tables[1][port] = tt_cases.tt.tables[0][port];
    tt_cases.sched.load_tables(1);
    tt_cases.sched.validate_and_compare(1);
  endtask

  // the schedule of bank 0 started and the feeds running, in the cycle returned
  task begin_chains(bit two_banks, ref int streams[$], output longint cycle);
    begin_rounds(1'b0, streams, cycle);
    api = new(env, tt_cases.sched);
    line_rate_load();
    fork
      push_due();
    join_none
    if (two_banks) prepare_bank_one(streams);
  endtask

  // One round in cluster cycle c. Line-rate load from 1,000 ns into the cycle, the chain
  // from 6,000 ns, TT frames from every port before it, through it and after it, and the
  // cycles of those frames run through their entries. A frozen chain sets the time to
  // 21,000 ns into c every time, a two-cycle chain to 21,000 ns into c + 1 and then into c,
  // and a length chain writes two lengths in turn from 17,000 ns with the host input busy.
  task chain_round(longint cycle, hg_chain_kind_e kind, output longint next_cycle);
    longint unsigned length = tt_cases.tt.cycle_len;
    real base = real'(cycle) * real'(length);
    real start_ns = kind == RecvLengths ? 17000.0 : 6000.0;
    longint first;
    longint unsigned values[$];
    bit [15:0] addresses[$];
    bit [31:0] words[$];
    longint cycles[$];
    longint effects[$];
    realtime began;
    realtime ended;
    real resume_ns;
    int first_placed = placed.size();
    new_round();
    tt_cases.wait_ns(base + 1000.0);
    tb_info($sformatf("round %0d in cycle %0d: %s chain", rounds_run, cycle, kind.name()));
    be_load(1'b1);
    first = clock.cycle_reaching(64'(longint'(base + start_ns)));
    place_tt_before(base);

    if (kind == RecvLengths) begin
      began = edge_at(first);
      ended = began + real'(writes * spacing_min) * ctrl_vif.core_period;
      lengths = '{RecvCycleNs, RecvOtherCycleNs};
      lengths_from = began;
      lengths_to = edge_at(first + writes * spacing_min + 60);
      chain_begin.push_back(began);
      chain_end.push_back(ended);
      place_through(began + 200000.0, ended, 12, "inside the length chain");
      place_tail(ended, "after the length chain");
      fork
        begin
          #(began - $realtime - 1000000.0);
          host_feed(ended + 1000000.0);
        end
      join_none
      tt_cases.wait_ns(base + start_ns - 1500.0);
      write_lengths(first, writes);
      tt_cases.wait_ns(base + 28000.0);
      tt_cases.tt.seek(env.model.ns_at($realtime));
      resume_ns = base + 28000.0;
    end else begin
      longint unsigned first_value = kind == RecvTwoCycles ? 64'(cycle + 1) * length + 21000
          : 64'(cycle) * length + 21000;
      longint unsigned last_value = 64'(cycle) * length + 21000;
      for (int i = 0; i < writes; i++) values.push_back(i < writes / 2 ? first_value : last_value);
      plan_sets(first, values, addresses, words, cycles, effects);
      began = edge_at(effects[0]);
      ended = edge_at(effects[$]);
      place_through(began + 200000.0, ended - 600000.0, 12, "inside the set chain");
      place_tail(ended, "after the set chain");
      tt_cases.wait_ns(base + start_ns - 1500.0);
      write_burst(addresses, words, cycles, effects, values);
      note_chain(began, ended, values.size());
      tt_cases.wait_ns(real'(last_value) + 300.0);
      tt_cases.tt.seek(real'(last_value) + 150.0);
      resume_ns = real'(last_value);
    end

    // load on for 20 us after the chain, then the entries of the cycles of its frames
    tt_cases.wait_ns(resume_ns + 20000.0 < base + 45000.0 ? resume_ns + 20000.0 : base + 45000.0);
    be_load(1'b0);
    if (kind == RecvTwoCycles) tt_cases.wait_ns(real'(cycle + 1) * real'(length) + 35000.0);
    else tt_cases.wait_ns(base + 35000.0);
    round_losses(rounds_run, first_placed);
    rounds_run++;
    next_cycle = kind == RecvTwoCycles ? cycle + 2 : cycle + 1;
  endtask

  // one window A frame per port ahead of the chain
  function void place_tt_before(real base);
    for (int port = 0; port < MacPorts; port++)
      place_tt(port, at_ns(base + 2600.0 + 37.0 * real'(port)), "window A before the chain");
  endfunction

  function void place_tail(realtime ended, string what);
    real after[4] = '{50.0, 250.0, 700.0, 1600.0};
    foreach (after[i])
      for (int port = 0; port < MacPorts; port++)
        place_tt(port, ended + (after[i] + 23.0 * real'(port)) * 1000.0, what);
  endfunction

  // A commit to the cycle after next and a frozen chain from 300 ns after its commit point
  // to 10 us after its boundary, every set to 21,000 ns into the cycle before the boundary.
  // The sets performed while the commit is pending are held, and the time base holds the
  // set time from b + 11 (Cycle timing). The frames of the chain that arrive after it
  // take bank 0, whose window B admits them, and their BE copies leave on the port after
  // their source. The load pauses across the boundary and the first set that takes effect,
  // and ahead of the end of the retire interval, where the epoch of a BE frame depends on
  // when it is placed.
  task commit_round(longint cycle, output longint next_cycle);
    longint unsigned length = tt_cases.tt.cycle_len;
    longint boundary;
    longint since_end;
    longint at_boundary;
    longint first;
    longint last;
    longint unsigned value;
    longint unsigned values[$];
    bit [15:0] addresses[$];
    bit [31:0] words[$];
    longint cycles[$];
    longint effects[$];
    real base;
    realtime began;
    realtime ended;
    int sets = 0;
    int first_placed = placed.size();
    new_round();
    tt_cases.wait_ns(real'(cycle) * real'(length) + 1000.0);
    commit_next(api, 0, boundary, since_end);
    tb_info($sformatf("round %0d: commit of cycle %0d inside a frozen chain", rounds_run, boundary));
    base = real'(boundary) * real'(length);
    value = 64'(boundary - 1) * length + 21000;
    at_boundary = clock.cycle_reaching(64'(boundary) * length);
    first = clock.cycle_reaching(64'(boundary) * length - TtStartMarginNs + 300);
    last = at_boundary + 172 + longint'((writes - 1) * spacing_min);

    // the held sets take effect together, the later ones each in its own cycle
    if (value[31:0] != set_low) begin
      addresses.push_back(RegTimeSetLo);
      words.push_back(value[31:0]);
      cycles.push_back(first - spacing_min);
    end
    for (longint w = first; w <= last; w += spacing_min) begin
      addresses.push_back(RegTimeSetHi);
      words.push_back(value[63:32]);
      cycles.push_back(w);
      sets++;
      if (effects.size() == 0 && w + SetEffectCycles >= at_boundary + HeldSetCycles) begin
        effects.push_back(at_boundary + HeldSetCycles);
        values.push_back(value);
      end
      if (w >= at_boundary + HoldReleaseCycles + 1) begin
        effects.push_back(w + SetEffectCycles);
        values.push_back(value);
      end
    end
    add_timelines(effects, values);
    began = edge_at(first);
    ended = edge_at(effects[$]);
    chain_begin.push_back(began);
    chain_end.push_back(ended);
    if (edge_at(since_end) < ended + 3000000.0)
      tb_error("the retire interval ends inside the chain");
    place_through(began + 200000.0, ended - 600000.0, 24, "inside the chain");
    place_tail(ended, "after the chain in the retire interval");

    be_load(1'b1);
    fork
      begin
        #(edge_at(at_boundary) - $realtime - 1000000.0);
        be_load(1'b0);
        #(edge_at(effects[0]) - $realtime + 100000.0);
        be_load(1'b1);
      end
    join_none
    tt_cases.wait_ns(base - real'(TtStartMarginNs) - 1000.0);
    write_burst(addresses, words, cycles, effects, values);
    note_chain(began, ended, sets);
    tt_cases.wait_ns(real'(value) + 300.0);
    tt_cases.tt.seek(real'(value) + 150.0);
    #(edge_at(since_end) - $realtime - 2500000.0);
    be_load(1'b0);
    tt_cases.wait_ns(real'(boundary - 1) * real'(length) + 35000.0);
    api.expect_result(SchedResultActivated, "commit inside the chain");
    round_losses(rounds_run, first_placed);
    rounds_run++;
    next_cycle = boundary;
  endtask

  // checks

  // each TT frame against the timelines of its actual start, and the model's outcome
  function void check_chain_frames();
    foreach (placed[i]) begin
      hg_placed_t entry = placed[i];
      hg_expect outcome = null;
      longint verdict;
      int expected;
      if (entry.frame.start_time == 0.0) begin
        tb_error($sformatf("%s: %s never started", entry.what, entry.frame.describe()));
        continue;
      end
      verdict = judge_converted(entry.frame.start_time, entry.window);
      if (verdict != entry.cycle) begin
        tb_error($sformatf("%s: %s placed for %0d, its start gives %0d", entry.what,
                           entry.frame.describe(), entry.cycle, verdict));
        continue;
      end
      foreach (env.model.expects[k]) if (env.model.expects[k].frame == entry.frame) outcome = env.model.expects[k];
      if (outcome == null) begin
        tb_error($sformatf("%s: the model never saw %s", entry.what, entry.frame.describe()));
        continue;
      end
      expected = verdict < 0 ? ReasonTtWindow : ReasonForwarded;
      if (verdict < 0) judged_outside++;
      else judged_inside++;
      if (entry.in_burst && verdict >= 0) in_chain_admitted++;
      if (entry.in_burst && verdict < 0) in_chain_window++;
      if (entry.in_burst && verdict >= 0 && outcome.delivered != 0) in_chain_sent++;
      if (!outcome.allowed[expected])
        tb_error($sformatf("%s: the model allows 0x%04x for %s, placed for reason %0d", entry.what,
                           outcome.allowed, entry.frame.describe(), expected));
    end
  endfunction

  // The BE frames of the MAC ports and the host around each chain: their rate after it and
  // the longest time from the start on the input to the start of the copy on the output,
  // for frames that started in the 5 us before, inside and from 5 to 15 us after the chain.
  function void measure_be();
    realtime window = 10000000.0;
    foreach (env.model.expects[i]) begin
      hg_expect outcome = env.model.expects[i];
      realtime start = outcome.frame.start_time;
      real latency;
      int egress = -1;
      if (outcome.stream < 100 || outcome.stream > RecvHostStream) continue;
      for (int port = 0; port < AllPorts; port++) if (outcome.delivered[port]) egress = port;
      if (outcome.ingress == HostPort) begin
        foreach (chain_begin[k])
          if (start >= chain_begin[k] && start <= chain_end[k]) begin
            host_in_chain++;
            host_taken[k]++;
          end
        continue;
      end
      if (egress < 0) continue;
      latency = (outcome.left_start[egress] - start) / 1000000.0;
      foreach (chain_begin[k]) begin
        if (start >= chain_begin[k] - 5000000.0 && start < chain_begin[k] && latency > latency_before)
          latency_before = latency;
        if (start >= chain_begin[k] && start <= chain_end[k] && latency > latency_inside)
          latency_inside = latency;
        if (start >= chain_end[k] + 5000000.0 && start < chain_end[k] + 5000000.0 + window) begin
          if (latency > latency_after) latency_after = latency;
          if (k == 0) after_frames[outcome.ingress]++;
        end
      end
    end
    foreach (after_frames[port]) begin
      real rate = real'(after_frames[port]) / (window / 1000000.0);
      if (rate < after_rate_min) after_rate_min = rate;
    end
    foreach (host_taken[k]) begin
      real span = (chain_end[k] - chain_begin[k]) / 1000000.0;
      if (span > 0.0 && real'(host_taken[k]) / span < host_rate_min)
        host_rate_min = real'(host_taken[k]) / span;
    end
  endfunction

  task end_chains(int streams[$], longint cycle, output longint receive_errors,
                  output string receive_text);
    tt_cases.sched.stop(real'(cycle) * real'(tt_cases.tt.cycle_len) + 1000.0);
    foreach (burst_feeds[port]) burst_feeds[port].running = 1'b0;
    tt_cases.stop_feeds();
    tt_cases.finish(streams);
    tests.check_link_errors();
    check_chain_frames();
    check_receive(receive_errors, receive_text);
    measure_be();
    if (tt_cases.tt.launched.sum() != admitted_expected() || late_frames() != 0)
      tb_error($sformatf("%0d TT frames sent and %0d counted as TT_LATE, %0d admitted by the model",
                         tt_cases.tt.launched.sum(), late_frames(), admitted_expected()));
  endtask

  function string chain_text(longint receive_errors, string receive_text);
    return $sformatf(
        {
          "%0d chains of %0d writes in all, %0d core cycles apart, longest %.0f ns; BE frames ",
          "of 60 to 64 bytes with 5-byte gaps on every port, %0d offered; TT frames %0d, %0d ",
          "of them inside a chain (%0d admitted, %0d sent by their entries, %0d TT_WINDOW), ",
          "%0d placements left out where the timeline or length decides and %0d where the ",
          "round has no stream left; TT frames sent %0d, ",
          "counted as TT_WINDOW %0d; receive errors %0d (%s); longest BE residence %.2f us ",
          "before a chain, %.2f us inside, %.2f us from 5 to 15 us after, frames taken per port ",
          "and us after the first chain at least %.2f; frames the model did not expect %0d"
        },
        chains,
        chain_writes,
        spacing_min,
        chain_span_max,
        be_offered(),
        placed.size(),
        in_chain_placed,
        in_chain_admitted,
        in_chain_sent,
        in_chain_window,
        skipped,
        unplaced,
        tt_cases.tt.launched.sum(),
        env.model.count_final(ReasonTtWindow),
        receive_errors,
        receive_text,
        latency_before,
        latency_inside,
        latency_after,
        after_rate_min,
        env.model.unexpected
    );
  endfunction

  // tests

  task run_min_gap();
    int streams[$];
    longint cycle;
    longint receive_errors;
    string receive_text;
    begin_chains(1'b1, streams, cycle);
    chain_round(cycle, RecvFrozen, cycle);
    commit_round(cycle, cycle);
    end_chains(streams, cycle, receive_errors, receive_text);
    tests.results = chain_text(receive_errors, receive_text);
  endtask

  task run_cycle_len();
    int streams[$];
    longint cycle;
    longint receive_errors;
    string receive_text;
    foreach (rx_vif[port]) rx_vif[port].period = 6400.0 * (1.0 - 200.0e-6);
    begin_chains(1'b0, streams, cycle);
    chain_round(cycle, RecvLengths, cycle);
    chain_round(cycle, RecvLengths, cycle);
    end_chains(streams, cycle, receive_errors, receive_text);
    begin
      hg_counter_t refused;
      env.api.read_counter(0, 16 * HostPort + ReasonBuffer, refused);
      tests.results = $sformatf(
          "%s; host frames %0d, %0d of them taken inside a chain, at least %.1f per us, %0d refused as BUFFER",
          chain_text(receive_errors, receive_text), host_frames, host_in_chain, host_rate_min,
          refused.frames);
    end
  endtask

  task run_chain_end();
    int streams[$];
    longint cycle;
    longint receive_errors;
    string receive_text;
    begin_chains(1'b0, streams, cycle);
    chain_round(cycle, RecvTwoCycles, cycle);
    chain_round(cycle, RecvFrozen, cycle);
    end_chains(streams, cycle, receive_errors, receive_text);
    tests.results = chain_text(receive_errors, receive_text);
  endtask
endclass
