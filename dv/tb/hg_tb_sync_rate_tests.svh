localparam int SyncMissStream = 999;
localparam real SyncChainStartNs = 6000.0;
localparam real SyncChainTimeNs = 21000.0;

class hg_sync_rate_tests extends hg_recv_chain_tests;
  int miss_ports[MacPorts];

  function new(hg_tests base);
    super.new(base);
  endfunction

  task run(string name);
    case (name)
      "sync_frames_chain": run_sync_chain(100);
      "sync_frames_chain_mix": run_sync_chain(50);
      "runt_chain_probe": run_runt_probe();
      default: tb_error($sformatf("unknown sync rate test %s", name));
    endcase
  endtask

  // feeds

  // Sync-type frames of 60 bytes with the smallest gaps, to a destination that misses
  // on the ports of one parity and to the port's BE stream on the others
  task sync_load(int percent, int miss_parity);
    foreach (burst_feeds[port]) begin
      burst_feeds[port].be_min = 60;
      burst_feeds[port].be_max = 60;
      burst_feeds[port].sync_factory = tt_cases;
      burst_feeds[port].sync_percent = percent;
      burst_feeds[port].sync_mac = port % 2 == miss_parity ? stream_mac(SyncMissStream)
          : burst_feeds[port].be_mac;
      if (port % 2 == miss_parity) miss_ports[port]++;
    end
  endtask

  task runt_load(bit on);
    foreach (burst_feeds[port]) burst_feeds[port].runts = on;
  endtask

  // rounds

  // One frozen chain in cluster cycle c. The load runs from 1,000 ns into the cycle, the
  // chain from 6,000 ns, and every set gives 21,000 ns into c. The load stops 20 us after
  // the last set. A probe round sends runts from the start of the load to the last set.
  task frozen_round(longint cycle, bit runt_round, output longint next_cycle);
    longint unsigned length = tt_cases.tt.cycle_len;
    real base = real'(cycle) * real'(length);
    longint unsigned value = 64'(cycle) * length + longint'(SyncChainTimeNs);
    longint first;
    longint unsigned values[$];
    bit [15:0] addresses[$];
    bit [31:0] words[$];
    longint cycles[$];
    longint effects[$];
    new_round();
    tt_cases.wait_ns(base + 1000.0);
    tb_info($sformatf("round %0d in cycle %0d: frozen chain of %0d writes%s", rounds_run, cycle,
                      writes, runt_round ? " under runts" : ""));
    if (runt_round) runt_load(1'b1);
    be_load(1'b1);
    first = clock.cycle_reaching(64'(longint'(base + SyncChainStartNs)));
    repeat (writes) values.push_back(value);
    plan_sets(first, values, addresses, words, cycles, effects);

    // runts stop in the core cycle of the last set
    if (runt_round)
      fork
        begin
          #(edge_at(effects[$]) - $realtime);
          runt_load(1'b0);
        end
      join_none
    tt_cases.wait_ns(base + SyncChainStartNs - 1500.0);
    write_burst(addresses, words, cycles, effects, values);
    note_chain(edge_at(effects[0]), edge_at(effects[$]), values.size());
    tb_info($sformatf("round %0d: sets in effect from %.1f to %.1f ns of simulation", rounds_run,
                      edge_at(effects[0]) / 1000.0, edge_at(effects[$]) / 1000.0));
    tt_cases.wait_ns(real'(value) + 300.0);
    tt_cases.tt.seek(real'(value) + 150.0);
    tt_cases.wait_ns(real'(value) + 20000.0);
    be_load(1'b0);
    tt_cases.wait_ns(real'(value) + 26000.0);
    round_losses(rounds_run, placed.size());
    rounds_run++;
    next_cycle = cycle + 1;
  endtask

  // checks

  // frames of the links that the model expects forwarded and that never left
  function int lost_frames();
    int count = 0;
    foreach (env.model.expects[i]) begin
      hg_expect outcome = env.model.expects[i];
      if (outcome.ingress >= MacPorts || outcome.skippable()) continue;
      if (outcome.allowed[ReasonForwarded] && outcome.delivered == 0) count++;
    end
    return count;
  endfunction

  function int sync_sent();
    int count = 0;
    foreach (burst_feeds[port]) count += burst_feeds[port].sync_sent;
    return count;
  endfunction

  function int runts_sent();
    int count = 0;
    foreach (burst_feeds[port]) count += burst_feeds[port].runts_sent;
    return count;
  endfunction

  // frames counted under any reason at each link
  task counted(output longint totals[MacPorts]);
    for (int port = 0; port < MacPorts; port++) begin
      totals[port] = 0;
      for (int reason = 0; reason < 16; reason++) begin
        hg_counter_t counter;
        env.api.read_counter(0, 16 * port + reason, counter);
        totals[port] += longint'(counter.frames);
      end
    end
  endtask

  // receive errors of the links other than RUNT, which must all read zero
  task receive_losses(output longint errors, output string text);
    int reasons[5] = '{ReasonFcs, ReasonOversize, ReasonCode, ReasonTruncated, ReasonRxDropped};
    string names[5] = '{"FCS", "OVERSIZE", "CODE", "TRUNCATED", "RX_DROPPED"};
    errors = 0;
    text = "";
    foreach (reasons[r]) begin
      longint total = 0;
      for (int port = 0; port < MacPorts; port++) begin
        hg_counter_t counter;
        env.api.read_counter(0, 16 * port + reasons[r], counter);
        total += longint'(counter.frames);
      end
      if (total != 0) tb_error($sformatf("%0d frames of the links counted as %s", total, names[r]));
      errors += total;
      text = {text, r == 0 ? "" : ", ", $sformatf("%s %0d", names[r], total)};
    end
  endtask

  function string rate_text(longint receive_errors, string receive_text);
    return $sformatf(
        {
          "%0d chains of %0d writes in all, %0d core cycles apart, longest %.0f ns; frames of ",
          "64 wire bytes with 5-byte gaps on every port, %0d offered, %0d of them sync-type ",
          "(type 0x01 on EtherType 0x88B5) and %0d ordinary; sync-type frames to a missing ",
          "destination on %0d port rounds and to a BE stream on the others; counted as MISS %0d; ",
          "receive errors %0d (%s); frames expected forwarded and never sent %0d; frames the ",
          "model did not expect %0d"
        },
        chains,
        chain_writes,
        spacing_min,
        chain_span_max,
        be_offered(),
        sync_sent(),
        be_offered() - sync_sent(),
        miss_ports.sum(),
        env.model.count_final(ReasonMiss),
        receive_errors,
        receive_text,
        lost_frames(),
        env.model.unexpected
    );
  endfunction

  // tests

  task run_sync_chain(int percent);
    int streams[$];
    longint cycle;
    longint receive_errors;
    string receive_text;
    void'($value$plusargs("SYNC_PERCENT=%d", percent));
    begin_chains(1'b0, streams, cycle);
    sync_load(percent, 0);
    frozen_round(cycle, 1'b0, cycle);
    sync_load(percent, 1);
    frozen_round(cycle, 1'b0, cycle);
    end_chains(streams, cycle, receive_errors, receive_text);
    tests.results = rate_text(receive_errors, receive_text);
  endtask

  // Runts through a chain, then 60 to 64-byte frames. Every frame of a link is counted
  // once at that link: the runts, empty ones included, as RUNT with their stored bytes and
  // the others as FORWARDED, and nothing under another reason.
  task run_runt_probe();
    int streams[$];
    longint cycle;
    longint receive_errors;
    string receive_text;
    longint totals[MacPorts];
    longint uncounted = 0;
    longint runts_counted = 0;
    string ports_text = "";
    begin_chains(1'b0, streams, cycle);
    frozen_round(cycle, 1'b1, cycle);
    tt_cases.sched.stop(real'(cycle) * real'(tt_cases.tt.cycle_len) + 1000.0);
    foreach (burst_feeds[port]) burst_feeds[port].running = 1'b0;
    tt_cases.stop_feeds();
    tt_cases.finish(streams);
    tests.check_link_errors();
    receive_losses(receive_errors, receive_text);
    counted(totals);
    for (int port = 0; port < MacPorts; port++) begin
      hg_counter_t runt;
      hg_counter_t forwarded;
      longint sent = longint'(burst_feeds[port].be_sent);
      longint runts = longint'(burst_feeds[port].runts_sent);
      longint missing = sent - totals[port];
      env.api.read_counter(0, 16 * port + ReasonRunt, runt);
      env.api.read_counter(0, 16 * port + ReasonForwarded, forwarded);
      runts_counted += longint'(runt.frames);
      if (runt.frames != runts || runt.bytes != burst_feeds[port].runt_bytes)
        tb_error($sformatf("port %0d: RUNT counts %0d frames %0d bytes, the link sent %0d runts of %0d bytes",
                           port, runt.frames, runt.bytes, runts, burst_feeds[port].runt_bytes));
      if (longint'(forwarded.frames) != sent - runts)
        tb_error($sformatf("port %0d: FORWARDED counts %0d frames, the link sent %0d frames of 60 to 64 bytes",
                           port, forwarded.frames, sent - runts));
      if (missing != 0)
        tb_error($sformatf("port %0d: %0d frames sent, %0d counted", port, sent, totals[port]));
      uncounted += missing;
      ports_text = {ports_text, $sformatf("%s%0d", port == 0 ? "" : " ", missing)};
    end
    if (lost_frames() != 0)
      tb_error($sformatf("%0d frames of the links expected forwarded never left", lost_frames()));
    tests.results = $sformatf(
        {
          "%0d chain of %0d writes, %0d core cycles apart, %.0f ns; %0d runts of 0 to 40 wire ",
          "bytes with 5-byte gaps on every port from 5 us before the chain to its last set, then ",
          "%0d frames of 64 to 68 wire bytes; counted as RUNT %0d, by the model %0d; other ",
          "receive errors %0d (%s); ",
          "frames counted under no reason %0d (by port %s); frames expected forwarded and ",
          "never sent %0d; frames the model did not expect %0d"
        },
        chains,
        chain_writes,
        spacing_min,
        chain_span_max,
        runts_sent(),
        be_offered() - runts_sent(),
        runts_counted,
        env.model.count_final(ReasonRunt),
        receive_errors,
        receive_text,
        uncounted,
        ports_text,
        lost_frames(),
        env.model.unexpected
    );
  endtask
endclass
