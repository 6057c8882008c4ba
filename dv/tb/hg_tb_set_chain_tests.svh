localparam int unsigned ChainCycleNs = 400000;
localparam int unsigned ChainOpen = 100000;
localparam int unsigned ChainClose = 300000;
localparam int unsigned ChainEntry = 350000;
localparam int unsigned ChainSetNs = 200000;
localparam int unsigned ChainServeNs = 320000;
localparam int unsigned ChainMaxLen = 300;
localparam int ChainSetCycle = 3;
localparam int ChainStream = 960;
localparam int ChainTtSource = 3;
localparam int ChainTtEgress = 6;
localparam real ChainLeadNs = 2000.0;
localparam real ChainTailNs = 3000.0;
localparam real ChainTtAfterNs = 320.0;
localparam int ChainWrites = 53;
localparam int ChainSpacing = 41;
localparam int ChainFastFewest = 600;
localparam int ChainFastMost = 1200;
localparam int ChainFastSpacing = 2;

// Every length of this range keeps an arrival about 202 us into cycle 3 of 400,000 ns in
// cycle 3 and more than 7 us inside the window.
localparam int unsigned ChainLengthLow = 370000;
localparam int unsigned ChainLengthHigh = 430000;

localparam int unsigned CommitCycleNs = 12800;
localparam int unsigned CommitShortNs = 12544;
localparam int CommitStartCycle = 15;
localparam int CommitBeFirst = 970;
localparam int CommitWrites = 36;
localparam int CommitSpacing = 58;
localparam real CommitChainNs = 100.0;
localparam real CommitTailNs = 3000.0;
localparam int unsigned CommitSetNs = 1000;

class hg_set_chain_tests extends hg_set_burst_tests;
  int      chain_writes;
  real     chain_span;
  longint  chain_first;
  hg_frame tt_frame;
  int      shift;
  string   chain_name;

  function new(hg_tests base);
    super.new(base);
  endfunction

  task run(string name);
    case (name)
      "set_chain_tt_frame": run_tt_frame(RegTimeSetHi, ChainWrites, ChainSpacing);
      "set_chain_tt_frame_fast":
      run_tt_frame(RegTimeSetHi, $urandom_range(ChainFastMost, ChainFastFewest), ChainFastSpacing);
      "length_chain_tt_frame": run_tt_frame(RegCycleLen, ChainWrites, ChainSpacing);
      "set_chain_commit": run_commit(RegTimeSetHi);
      "length_chain_commit": run_commit(RegCycleLen);
      default: tb_error($sformatf("unknown set chain test %s", name));
    endcase
  endtask

  // common steps

  task prepare(longint unsigned cycle_len);
    tt_cases = new(tests);
    tt_cases.setup(cycle_len);
    clock.measure_delays();
    measure_spacing();
    clock.calibrate();
    mark_edges();
    env.model.exact_clock = clock;
  endtask

  // BE frames of 60 to 300 bytes with 5-byte gaps on every link, each to its own address
  task start_load(bit [47:0] macs[MacPorts]);
    foreach (burst_feeds[port]) begin
      automatic int index = port;
      burst_feeds[index] = new(env, index);
      burst_feeds[index].be_mac = macs[index];
      burst_feeds[index].be_max = 300;
      env.drivers[index].shortest_gaps = 1'b1;
      fork
        burst_feeds[index].run();
      join_none
    end
  endtask

  function void note_chain(bit [15:0] address, longint cycles[$]);
    chain_name = address == RegTimeSetHi ? "TIME_SET_HI" : "CYCLE_LEN";
    chain_writes = cycles.size();
    chain_first = cycles[0];
    chain_span = real'(cycles[$] - cycles[0]) * ctrl_vif.core_period / 1000.0;
  endfunction

  // TIME_SET_LO once, then TIME_SET_HI writes that all set the same time, the first
  // performed in core cycle first
  task set_chain(longint first, int writes, int spacing, longint unsigned value);
    int gaps[$];
    longint unsigned values[$];
    bit [15:0] addresses[$];
    bit [31:0] words[$];
    longint cycles[$];
    longint effects[$];
    env.bus.write(RegTimeSetLo, value[31:0]);
    set_low = value[31:0];
    for (int i = 0; i < writes; i++) begin
      gaps.push_back(i == 0 ? 0 : spacing);
      values.push_back(value);
    end
    plan_burst(first, gaps, values, addresses, words, cycles, effects);
    write_burst(addresses, words, cycles, effects, values);
    note_chain(RegTimeSetHi, cycles);
  endtask

  // CYCLE_LEN writes of the given lengths. No entry is handled from the first write until
  // the seek after the last one.
  task length_chain(longint first, int spacing, bit [31:0] lengths[$]);
    bit [15:0] addresses[$];
    longint cycles[$];
    bit [1:0] responses[$];
    longint performed[$];
    foreach (lengths[i]) begin
      addresses.push_back(RegCycleLen);
      cycles.push_back(first + longint'(i * spacing));
    end
    fork
      begin
        #(edge_at(first) - $realtime);
        tt_cases.tt.advance_all(env.model.ns_at($realtime));
        foreach (tt_cases.tt.cursor_valid[port]) tt_cases.tt.cursor_valid[port] = 1'b0;
      end
    join_none
    clock.write_at(addresses, lengths, cycles, "CYCLE_LEN chain", responses, performed);
    foreach (responses[i])
    if (responses[i] != 2'b00)
      tb_error($sformatf("CYCLE_LEN write %0d of the chain: response %0d", i, responses[i]));
    note_chain(RegCycleLen, cycles);
  endtask

  function hg_expect outcome_of(hg_frame frame);
    foreach (env.model.expects[i])
      if (env.model.expects[i].frame == frame) return env.model.expects[i];
    return null;
  endfunction

  // the id that a test frame carries after its addresses and EtherType
  static function int unsigned frame_id(hg_frame frame);
    if (frame.data.size() < 18) return 0;
    return {frame.data[17], frame.data[16], frame.data[15], frame.data[14]};
  endfunction

  // Frames that the model forwards and of which no copy left, by ingress port. The model
  // takes a capture behind such a frame in its queue as unexpected, so the captures are
  // matched by id here.
  function string lost_text(output int total);
    bit captured[int unsigned];
    string text = "";
    total = 0;
    foreach (env.captures[i]) captured[frame_id(env.captures[i])] = 1'b1;
    for (int port = 0; port < MacPorts; port++) begin
      int lost = 0;
      foreach (env.model.expects[i]) begin
        hg_expect outcome = env.model.resolve(env.model.expects[i]);
        if (outcome.ingress != port || !outcome.allowed[ReasonForwarded]) continue;
        if (!captured.exists(frame_id(outcome.frame))) lost++;
      end
      total += lost;
      text = {text, port == 0 ? "" : " ", $sformatf("%0d", lost)};
    end
    return text;
  endfunction

  // captures on the port that the other bank routes their frame to
  function int other_bank_copies();
    hg_expect by_id[int unsigned];
    int count = 0;
    foreach (env.model.expects[i])
      by_id[frame_id(env.model.expects[i].frame)] = env.model.expects[i];
    foreach (env.captures[i]) begin
      hg_frame copy = env.captures[i];
      hg_expect outcome;
      int source;
      if (!by_id.exists(frame_id(copy))) continue;
      outcome = by_id[frame_id(copy)];
      source = outcome.ingress;
      if (outcome.alternative != null || source >= MacPorts) continue;
      if (outcome.stream != CommitBeFirst + source) continue;
      if (outcome.mask[copy.egress]) continue;
      if (copy.egress == (source + 1) % MacPorts || copy.egress == (source + 3) % MacPorts) count++;
    end
    return count;
  endfunction

  task receive_drops(output string text);
    text = "";
    for (int port = 0; port < MacPorts; port++) begin
      hg_counter_t truncated;
      hg_counter_t dropped;
      env.api.read_counter(0, 16 * port + ReasonTruncated, truncated);
      env.api.read_counter(0, 16 * port + ReasonRxDropped, dropped);
      text = {text, port == 0 ? "" : " ", $sformatf("%0d/%0d", truncated.frames, dropped.frames)};
    end
  endtask

  // Input of one TT frame inside a chain of writes while the schedule is stopped. The TT
  // frame arrives about 202 us into cycle 3, inside its window whatever time or length the
  // chain leaves, so it is admitted for cycle 3. Once the inputs are quiet the time is set
  // to 320,000 ns into cycle 3 and the schedule runs through the entry at 350,000 ns, which
  // sends it.

  task run_tt_frame(bit [15:0] address, int writes, int spacing);
    int streams[$];
    bit [47:0] macs[MacPorts];
    longint unsigned base = 64'(ChainSetCycle) * ChainCycleNs;
    bit [31:0] lengths[$];
    hg_expect outcome;
    longint receive_errors;
    string receive_text;
    string drop_text;
    string lost_ports;
    string verdict = "never seen";
    int lost;
    realtime tt_due;
    real position = 0.0;
    prepare(ChainCycleNs);
    env.keep_captures = 1'b1;
    if (spacing < spacing_min) begin
      tb_error($sformatf("writes cannot be performed %0d core cycles apart, the bus takes %0d",
                         spacing, spacing_min));
      spacing = spacing_min;
    end

    // BE from each port to port + shift, one TT stream from port 3 to port 6
    tests.add_port_streams();
    for (int port = 0; port < AllPorts; port++) streams.push_back(100 + port);
    tt_cases.sched.add_tt_stream(0, ChainStream, 9'(1 << ChainTtEgress), ChainMaxLen, ChainOpen,
                                 ChainClose, stream_mac(ChainStream));
    tt_cases.tt.tables[0][ChainTtEgress].push_back('{offset: ChainEntry, stream: ChainStream,
                                                     next_cycle: 1'b0});
    streams.push_back(ChainStream);
    tt_cases.sched.load_tables(0);
    tt_cases.sched.validate_and_compare(0);
    shift = $urandom_range(7, 1);
    for (int port = 0; port < MacPorts; port++)
      macs[port] = stream_mac(100 + (port + shift) % MacPorts);
    start_load(macs);

    // traffic from 200,000 ns into cycle 3, the chain 2 us later
    set_time_at(base + ChainSetNs, clock.now() + 150, "set before the chain");
    wait_cycle_valid("set before the chain");
    be_load(1'b1);
    chain_first = clock.cycle_reaching(base + ChainSetNs + longint'(ChainLeadNs));
    tt_frame = env.make_frame(stream_mac(ChainStream), ChainTtSource, $urandom_range(260, 60));
    tt_due = edge_at(chain_first) + ChainTtAfterNs * 1000.0;
    burst_feeds[ChainTtSource].add(tt_frame, tt_due);
    tt_cases.wait_ns(real'(base + ChainSetNs) + ChainLeadNs - 1500.0);
    if (address == RegTimeSetHi) set_chain(chain_first, writes, spacing, base + ChainSetNs);
    else begin
      for (int i = 0; i + 1 < writes; i++)
        lengths.push_back($urandom_range(ChainLengthHigh, ChainLengthLow));
      lengths.push_back(ChainCycleNs);
      length_chain(chain_first, spacing, lengths);
    end
    #(ChainTailNs * 1000.0);
    be_load(1'b0);
    while (!env.drivers_idle()) #(100000.0);
    #(2000000.0);
    receive_drops(drop_text);

    // the entry of cycle 3, on a bank validated again after a length change
    if (address == RegCycleLen) tt_cases.sched.validate_and_compare(0);
    set_time_at(base + ChainServeNs, clock.now() + 150, "set before the entry");
    wait_cycle_valid("set before the entry");
    tt_cases.sched.start(0, real'(base + ChainServeNs) + 1000.0);
    tt_cases.wait_ns(real'(base + ChainEntry) + 2000.0);
    tt_cases.sched.stop(real'(base + ChainEntry) + 3000.0);

    foreach (burst_feeds[port]) burst_feeds[port].running = 1'b0;
    tt_cases.stop_feeds();
    tt_cases.finish(streams);
    tests.check_link_errors();
    check_receive(receive_errors, receive_text);

    // the TT frame in every timeline and every length of the chain
    outcome = outcome_of(tt_frame);
    if (tt_frame.start_time == 0.0) tb_error("the TT frame never started");
    else if (outcome == null) tb_error("the model never saw the TT frame");
    else begin
      position = outcome.arrival_ns - real'(base);
      foreach (lengths[i]) begin
        real arrival = outcome.arrival_ns;
        longint cycle = longint'($floor(arrival / real'(lengths[i])));
        real into_cycle = arrival - real'(cycle) * real'(lengths[i]);
        if (cycle != ChainSetCycle || into_cycle < real'(ChainOpen) + 8.0
            || into_cycle > real'(ChainClose) - 8.0)
          tb_error($sformatf("a length of %0d ns puts the TT frame at %.0f ns into cycle %0d",
                             lengths[i], into_cycle, cycle));
      end
      if (position < real'(ChainOpen) + 8.0 || position > real'(ChainClose) - 8.0)
        tb_error($sformatf("the TT frame arrived %.0f ns into cycle %0d, outside its window",
                           position, ChainSetCycle));
      if (outcome.allowed != 16'(1 << ReasonForwarded) || outcome.final_reason != ReasonForwarded
          || outcome.delivered != 9'(1 << ChainTtEgress))
        tb_error($sformatf("TT frame: allowed 0x%04x, counted as %0d, left on ports 0x%03x",
                           outcome.allowed, outcome.final_reason, outcome.delivered));
      verdict = outcome.delivered[ChainTtEgress] ? "sent by the entry of its cycle" : "not sent";
    end
    if (tt_cases.tt.launched.sum() != 1 || late_frames() != 0)
      tb_error($sformatf("%0d TT frames sent and %0d counted as TT_LATE, 1 expected to be sent",
                         tt_cases.tt.launched.sum(), late_frames()));
    lost_ports = lost_text(lost);
    tests.results = $sformatf(
        {
          "%0d %s writes performed %0d core cycles apart (%.0f ns); TT frame of %0d bytes from ",
          "port %0d starting %.0f ns after the first write, %.0f ns into cycle %0d, %s; BE frames ",
          "offered %0d, lost per port 0..7 %s; TRUNCATED/RX_DROPPED per port 0..7 after the ",
          "chain %s; receive errors %0d (%s); frames the model did not expect %0d"
        },
        chain_writes,
        chain_name,
        spacing,
        chain_span,
        tt_frame.data.size(),
        ChainTtSource,
        (tt_frame.start_time - edge_at(chain_first)) / 1000.0,
        position,
        ChainSetCycle,
        verdict,
        be_offered(),
        lost_ports,
        drop_text,
        receive_errors,
        receive_text,
        env.model.unexpected
    );
  endtask

  // Input of a commit two cycles ahead with empty tables in both banks, and a chain of writes
  // from 100 ns after its boundary. Each port's stream leads to port + 1 in bank 0 and to
  // port + 3 in bank 1, so the egress port of every frame shows its epoch. The TIME_SET
  // chain sets 1,000 ns into the boundary cycle, and the CYCLE_LEN chain alternates 12,544
  // and 12,800 ns, which both keep every arrival of the chain in the boundary cycle.

  task run_commit(bit [15:0] address);
    hg_reconfig_api api;
    int streams[$];
    bit [47:0] macs[MacPorts];
    bit [31:0] lengths[$];
    longint boundary;
    longint since_end;
    longint receive_errors;
    string receive_text;
    string drop_text;
    string lost_ports;
    int lost;
    int banks[2] = '{0, 0};
    int either = 0;
    real boundary_ns;
    realtime boundary_at;
    prepare(CommitCycleNs);
    env.keep_captures = 1'b1;
    api = new(env, tt_cases.sched);

    for (int port = 0; port < MacPorts; port++) begin
      banked_be(CommitBeFirst + port, 9'(1 << ((port + 1) % MacPorts)),
                9'(1 << ((port + 3) % MacPorts)), streams);
      macs[port] = stream_mac(CommitBeFirst + port);
    end
    tt_cases.sched.load_tables(0);
    tt_cases.sched.load_tables(1);
    set_time_at(64'(CommitStartCycle) * CommitCycleNs + 2000, clock.now() + 150,
                "set before the start");
    wait_cycle_valid("set before the start");
    tt_cases.sched.validate_and_compare(0);
    tt_cases.sched.start(0, env.model.ns_at($realtime) + 1000.0);
    tt_cases.sched.validate_and_compare(1);
    start_load(macs);
    be_load(1'b1);
    commit_next(api, 0, boundary, since_end);
    boundary_ns = real'(boundary) * real'(CommitCycleNs);
    boundary_at = edge_at(clock.cycle_reaching(64'(longint'(boundary_ns))));
    chain_first = clock.cycle_reaching(64'(longint'(boundary_ns + CommitChainNs)));

    // A frame that arrives up to 0.5 us before the first write may be converted after it and
    // placed in the boundary cycle, so the frames from there may take either bank, up to the
    // first set or the boundary.
    env.model.either_bank_from = edge_at(chain_first) - (SetConvertNs + 100.0) * 1000.0;
    env.model.either_bank_until = address == RegTimeSetHi
        ? edge_at(chain_first + SetEffectCycles) + 20000.0 : boundary_at + 20000.0;

    tt_cases.wait_ns(boundary_ns - 1500.0);
    if (address == RegTimeSetHi)
      set_chain(chain_first, CommitWrites, CommitSpacing, 64'(longint'(boundary_ns)) + CommitSetNs);
    else begin
      for (int i = 0; i < CommitWrites; i++)
        lengths.push_back(i % 2 == 0 && i + 1 < CommitWrites ? CommitShortNs : CommitCycleNs);
      // a frame placed on the shorter length arrived before the last write, about 3.6 us on
      if (longint'(boundary + 1) * longint'(CommitShortNs) < longint'(boundary_ns) + 5000)
        tb_error($sformatf("a length of %0d ns moves the end of the chain out of cycle %0d",
                           CommitShortNs, boundary));
      length_chain(chain_first, CommitSpacing, lengths);
    end

    // the seek once the position is valid, then traffic for 3 us more
    #(real'(SetValidCycles) * ctrl_vif.core_period + 100000.0);
    tt_cases.tt.seek(env.model.ns_at($realtime));
    #(CommitTailNs * 1000.0);
    be_load(1'b0);
    receive_drops(drop_text);
    if (edge_at(since_end) + 1000000.0 > $realtime) #(edge_at(since_end) + 1000000.0 - $realtime);
    api.expect_result(SchedResultActivated, "commit");
    while (!env.drivers_idle()) #(100000.0);
    tt_cases.sched.stop(env.model.ns_at($realtime) + 1000.0);

    foreach (burst_feeds[port]) burst_feeds[port].running = 1'b0;
    tt_cases.stop_feeds();
    tt_cases.finish(streams);
    tests.check_link_errors();
    check_receive(receive_errors, receive_text);
    foreach (env.model.expects[i]) begin
      hg_expect outcome = env.model.resolve(env.model.expects[i]);
      int port = outcome.ingress;
      if (env.model.expects[i].alternative != null) either++;
      else if (outcome.final_reason == ReasonForwarded && port < MacPorts)
        banks[outcome.mask == 9'(1 << ((port + 3) % MacPorts))]++;
    end
    lost_ports = lost_text(lost);
    tests.results = $sformatf(
        {
          "commit of cycle %0d, %0d %s writes performed %0d core cycles apart (%.0f ns) from ",
          "%.0f ns after the boundary; BE frames offered %0d, by the model in bank 0 %0d, in ",
          "bank 1 %0d, either bank near the boundary %0d; copies on the port of the other bank ",
          "%0d; lost per port 0..7 %s; ",
          "TRUNCATED/RX_DROPPED per port 0..7 after the chain %s; receive errors %0d (%s); ",
          "frames the model did not expect %0d"
        },
        boundary,
        chain_writes,
        chain_name,
        CommitSpacing,
        chain_span,
        (edge_at(chain_first) - boundary_at) / 1000.0,
        be_offered(),
        banks[0],
        banks[1],
        either,
        other_bank_copies(),
        lost_ports,
        drop_text,
        receive_errors,
        receive_text,
        env.model.unexpected
    );
  endtask
endclass
