localparam int RuntStream = 120;
localparam int RuntSetChains = 6;
localparam int RuntLengthChains = 3;
localparam int RuntChainMin = 300;
localparam int RuntChainMax = 900;
localparam int RuntLongSets = 12_000;
localparam int RuntLongEmptyShare = 97;
localparam int RuntLightPauseLowNs = 300;
localparam int RuntLightPauseHighNs = 700;
localparam real RuntLeastSpacingNs = 16.0;
localparam real RuntLeadNs = 500.0;
localparam real RuntTailNs = 3000.0;
localparam real RuntRestNs = 2000.0;
localparam longint unsigned RuntSetAheadNs = 1_000_000;
localparam int unsigned RuntResetCycleNs = 1_000_000;
localparam int unsigned RuntOtherCycleNs = 999_000;
localparam string ReasonNames[16] = '{
    "FORWARDED", "FCS", "RUNT", "OVERSIZE", "CODE", "TRUNCATED", "MISS", "STREAM_INVALID",
    "TT_WINDOW", "TT_LENGTH", "TT_UNSYNC", "TT_SLOT_FULL", "RC_POLICED", "BE_RATE", "BUFFER",
    "RX_DROPPED"
};

// one link's frames, each start as close to the terminate before it as lanes 0 and 4 allow
class hg_runt_feed;
  hg_env                 env;
  hg_xgmii_driver        driver;
  int                    port;
  bit                    running;
  hg_frame               sent      [$];
  int                    run_starts[$];
  int unsigned           empties;
  int unsigned           runts;
  int unsigned           goods;
  longint unsigned       runt_bytes;
  hg_frame               good_frames[int unsigned];
  int                    rounds;

  // frame mix in percent, the rest good frames
  int                    empty_share = 50;
  int                    runt_share  = 45;

  // idle time after each frame of a lightly loaded link, none at the smallest gap
  int                    pause_low_ns;
  int                    pause_high_ns;

  function new(hg_env environment, int port_index);
    env = environment;
    port = port_index;
    driver = environment.drivers[port_index];
    driver.least_gaps = 1'b1;
  endfunction

  // By default half of the frames end 0 to 4 bytes after the SFD, 45 % are runts of 18 to
  // 44 wire bytes with a good FCS and 5 % are 64-byte frames of the stream. Runts shorter
  // than the id field are cut from a longer frame.
  function hg_frame next_frame();
    int pick = $urandom_range(99);
    hg_frame frame;
    if (pick < empty_share) begin
      hg_bytes_t none;
      frame = new(none);
      frame.id = env.next_id++;
      frame.wire_length = $urandom_range(4);
      empties++;
    end else if (pick < empty_share + runt_share) begin
      int length = $urandom_range(40, 14);
      frame = env.make_frame(stream_mac(RuntStream), port, length);
      if (frame.data.size() > length) frame.data = frame.data[0:length-1];
      runts++;
      runt_bytes += longint'(length);
    end else begin
      frame = env.make_frame(stream_mac(RuntStream), port, 60);
      good_frames[frame.id] = frame;
      goods++;
    end
    sent.push_back(frame);
    return frame;
  endfunction

  // A few frames wait in the driver at every edge, so the link never idles for want of one.
  // A lightly loaded link sends one frame after each pause. The round number ends a loop
  // still in its pause when the next round has started.
  task run();
    int round = ++rounds;
    running = 1'b1;
    run_starts.push_back(sent.size());
    while (running && round == rounds) begin
      if (pause_high_ns > 0) begin
        driver.send(next_frame());
        #(real'($urandom_range(pause_high_ns, pause_low_ns)) * 1000.0);
        continue;
      end
      while (driver.pending.size() < 4) driver.send(next_frame());
      @(negedge driver.vif.clk);
    end
  endtask

  // mean time from one start to the next while the link is busy
  function real mean_spacing_ns();
    realtime span = 0.0;
    int gaps = 0;
    foreach (run_starts[k]) begin
      int first = run_starts[k];
      int last = k + 1 < run_starts.size() ? run_starts[k+1] - 1 : sent.size() - 1;
      if (last <= first) continue;
      span += sent[last].start_time - sent[first].start_time;
      gaps += last - first;
    end
    return gaps == 0 ? 0.0 : span / real'(gaps) / 1000.0;
  endfunction
endclass

class hg_runt_chain_tests;
  hg_tests     tests;
  hg_env       env;
  hg_runt_feed feeds        [MacPorts];
  int          set_chains   [$];
  int          length_chains[$];
  int          closest      = 1 << 30;
  int          widest;
  real         span_max;
  longint      losses_before[MacPorts][2];
  int          chains_with_losses;
  string       loss_text    = "";
  int unsigned at_host;
  int unsigned missing;
  int unsigned repeats;
  int unsigned strays;

  function new(hg_tests base);
    tests = base;
    env   = base.env;
    foreach (feeds[port]) feeds[port] = new(env, port);
  endfunction

  task run(string name);
    case (name)
      "runt_chain_sets": run_chain_sets();
      "runt_chain_long": run_chain_long();
      default: tb_error($sformatf("unknown runt chain test %s", name));
    endcase
  endtask

  // stimulus

  task start_traffic();
    foreach (feeds[index]) begin
      automatic int port = index;
      fork
        feeds[port].run();
      join_none
    end
  endtask

  task stop_traffic();
    foreach (feeds[port]) feeds[port].running = 1'b0;
    while (!env.drivers_idle()) #(100000.0);
  endtask

  // The writes of one chain, back to back. A set chain writes TIME_SET_LO once with a time
  // 1 ms ahead and then TIME_SET_HI with the same value every time. A length chain writes
  // 999,000 and 1,000,000 ns in turn and ends at the reset value.
  task plan_chain(bit [15:0] address, int writes, ref bit [15:0] addresses[$],
                  ref bit [31:0] values[$], ref int offsets[$]);
    addresses.delete();
    values.delete();
    offsets.delete();
    if (address == RegTimeSetHi) begin
      longint unsigned now_ns;
      realtime sampled;
      bit [63:0] value;
      env.api.read_time(now_ns, sampled);
      value = now_ns + RuntSetAheadNs;
      addresses.push_back(RegTimeSetLo);
      values.push_back(value[31:0]);
      repeat (writes) begin
        addresses.push_back(RegTimeSetHi);
        values.push_back(value[63:32]);
      end
    end else
      for (int i = 0; i < writes; i++) begin
        addresses.push_back(RegCycleLen);
        values.push_back((writes - 1 - i) % 2 == 0 ? RuntResetCycleNs : RuntOtherCycleNs);
      end
    foreach (addresses[i]) offsets.push_back(0);
  endtask

  // Traffic on every link from 500 ns before the first write to 3 us after the last, then
  // 2 us of idle links before the next chain. A chain of no writes runs the same traffic
  // for 3.6 us with a valid cycle position throughout.
  task chain(bit [15:0] address, int writes);
    string name = address == RegCycleLen ? "CYCLE_LEN" : "TIME_SET_HI";
    bit [15:0] addresses[$];
    bit [31:0] values[$];
    int offsets[$];
    bit [1:0] responses[$];
    int accepted[$];
    int answered[$];
    int first = address == RegTimeSetHi ? 1 : 0;
    real span;
    if (writes == 0) begin
      start_traffic();
      #((RuntLeadNs + RuntTailNs) * 1000.0);
      stop_traffic();
      #(RuntRestNs * 1000.0);
      note_losses("traffic without writes", 1'b0);
      return;
    end
    plan_chain(address, writes, addresses, values, offsets);
    start_traffic();
    #(RuntLeadNs * 1000.0);
    env.bus.write_timed(addresses, values, offsets, responses, accepted, answered);
    foreach (responses[i])
      if (responses[i] != 2'b00)
        tb_error($sformatf("%s chain of %0d: write %0d response %0d", name, writes, i,
                           responses[i]));
    for (int i = first + 1; i < answered.size(); i++) begin
      int apart = answered[i] - answered[i-1];
      if (apart < closest) closest = apart;
      if (apart > widest) widest = apart;
    end
    span = real'(answered[$] - answered[first]) * ctrl_vif.core_period / 1000.0;
    if (span > span_max) span_max = span;
    #(RuntTailNs * 1000.0);
    stop_traffic();
    #(RuntRestNs * 1000.0);
    if (address == RegTimeSetHi) env.api.calibrate_time();
    note_losses($sformatf("%s chain of %0d", name, writes));
  endtask

  // checks

  // receive drops that a chain adds on each port
  task note_losses(string what, bit in_chain = 1'b1);
    string text = "";
    for (int port = 0; port < MacPorts; port++) begin
      hg_counter_t truncated;
      hg_counter_t dropped;
      longint now[2];
      env.api.read_counter(0, 16 * port + ReasonTruncated, truncated);
      env.api.read_counter(0, 16 * port + ReasonRxDropped, dropped);
      now = '{longint'(truncated.frames), longint'(dropped.frames)};
      if (now != losses_before[port])
        text = {text, $sformatf(" port %0d TRUNCATED %0d RX_DROPPED %0d,", port,
                                now[0] - losses_before[port][0], now[1] - losses_before[port][1])};
      losses_before[port] = now;
    end
    if (text == "") return;
    text = text.substr(0, text.len() - 2);
    tb_info($sformatf("%s:%s", what, text));
    loss_text = {loss_text, loss_text == "" ? "" : "; ", what, ":", text};
    if (in_chain) chains_with_losses++;
  endtask

  // Every frame of a link is counted once: the empty frames and runts as RUNT with their
  // stored bytes, the good frames as FORWARDED, and nothing under any other reason.
  task check_links(output string text);
    text = "";
    for (int port = 0; port < MacPorts; port++) begin
      hg_runt_feed feed = feeds[port];
      longint unsigned expected_frames[16];
      longint unsigned expected_bytes[16];
      foreach (expected_frames[reason]) begin
        expected_frames[reason] = 0;
        expected_bytes[reason]  = 0;
      end
      expected_frames[ReasonRunt] = longint'(feed.empties + feed.runts);
      expected_bytes[ReasonRunt] = feed.runt_bytes;
      expected_frames[ReasonForwarded] = longint'(feed.goods);
      expected_bytes[ReasonForwarded] = 60 * longint'(feed.goods);
      foreach (feed.sent[i])
        if (feed.sent[i].start_time == 0.0)
          tb_error($sformatf("port %0d: %s never started", port, feed.sent[i].describe()));
      for (int reason = 0; reason < 16; reason++) begin
        hg_counter_t counter;
        env.api.read_counter(0, 16 * port + reason, counter);
        if (reason == ReasonRunt)
          text = {text, port == 0 ? "" : " ", $sformatf("%0d/%0d", counter.frames,
                                                        expected_frames[reason])};
        if (counter.frames != expected_frames[reason] || counter.bytes != expected_bytes[reason])
          tb_error($sformatf("port %0d: %s counts %0d frames %0d bytes, the link sent %0d frames %0d bytes",
                             port, ReasonNames[reason], counter.frames, counter.bytes,
                             expected_frames[reason], expected_bytes[reason]));
      end
    end
  endtask

  // every good frame leaves once on the host output, whole and with its port and stream
  function void check_host();
    int copies[int unsigned];
    foreach (env.captures[i]) begin
      hg_frame copy = env.captures[i];
      int unsigned id = copy.data.size() >= 18 ? {copy.data[17], copy.data[16], copy.data[15],
                                                   copy.data[14]} : 0;
      hg_frame original = null;
      int source = -1;
      foreach (feeds[port])
        if (feeds[port].good_frames.exists(id)) begin
          original = feeds[port].good_frames[id];
          source = port;
        end
      if (copy.egress != HostPort || original == null || copy.error_char || copy.ingress != source
          || copy.stream != RuntStream || !copy.same_bytes_as(original.data)) begin
        if (strays == 0)
          tb_error($sformatf("port %0d: frame len %0d from port %0d, stream %0d%s, is no good frame of the links",
                             copy.egress, copy.data.size(), copy.ingress, copy.stream,
                             copy.error_char ? ", ended by an error" : ""));
        strays++;
        continue;
      end
      at_host++;
      if (copies.exists(id)) begin
        if (repeats == 0) tb_error($sformatf("%s left the host output twice", original.describe()));
        repeats++;
      end else copies[id] = 1;
    end
    foreach (feeds[port]) begin
      hg_runt_feed feed = feeds[port];
      foreach (feed.good_frames[id])
        if (!copies.exists(id)) begin
          if (missing < 5)
            tb_error($sformatf("port %0d: good frame %0d, started at %.1f ns, never reached the host",
                               port, id, feed.good_frames[id].start_time / 1000.0));
          missing++;
        end
    end
  endfunction

  // the stream counts its good frames as accepted and the runts that hit its key as dropped
  task check_stream();
    hg_counter_t counter;
    longint unsigned goods = 0;
    longint unsigned runts = 0;
    foreach (feeds[port]) begin
      goods += feeds[port].goods;
      runts += feeds[port].runts;
    end
    env.api.read_counter(2, RuntStream, counter);
    if (counter.frames != goods || counter.bytes != 60 * goods || counter.drops != runts)
      tb_error($sformatf("stream %0d counts %0d/%0d/%0d frames/bytes/drops, expected %0d/%0d/%0d",
                         RuntStream, counter.frames, counter.bytes, counter.drops, goods,
                         60 * goods, runts));
  endtask

  // Every frame is checked after the drain, by the counts and captures above and then by the
  // model. The model judges the same frames and captures only afterwards, because one lost
  // frame makes it reject every later frame of its queue.
  task check_all(output string runt_text);
    int mismatches;
    env.drain(20000000.0);
    check_links(runt_text);
    check_host();
    check_stream();

    env.predicting = 1'b1;
    foreach (feeds[port]) begin
      hg_runt_feed feed = feeds[port];
      foreach (feed.sent[i]) void'(env.model.predict(feed.sent[i], port));
    end
    foreach (env.captures[i]) env.model.on_egress(env.captures[i]);
    env.api.check_counters('{RuntStream}, mismatches);
    tests.check_link_errors();
  endtask

  // tests

  task run_chain_sets();
    string runt_text;
    string set_text = "";
    string length_text = "";
    int unsigned empties = 0;
    int unsigned runts = 0;
    int unsigned goods = 0;
    real spacing_low = 1.0e9;
    real spacing_high = 0.0;
    env.api.add_stream(stream_mac(RuntStream), 12'd1, RuntStream, 0, 9'h100);
    env.keep_captures = 1'b1;
    env.predicting = 1'b0;

    // the longest chain of the range first, then chains of random length
    set_chains.push_back(RuntChainMax);
    repeat (RuntSetChains - 1) set_chains.push_back($urandom_range(RuntChainMax, RuntChainMin));
    repeat (RuntLengthChains) length_chains.push_back($urandom_range(RuntChainMax, RuntChainMin));
    chain(RegTimeSetHi, 0);
    foreach (set_chains[i]) chain(RegTimeSetHi, set_chains[i]);
    foreach (length_chains[i]) chain(RegCycleLen, length_chains[i]);
    check_all(runt_text);

    foreach (set_chains[i]) set_text = {set_text, i == 0 ? "" : " ", $sformatf("%0d", set_chains[i])};
    foreach (length_chains[i])
      length_text = {length_text, i == 0 ? "" : " ", $sformatf("%0d", length_chains[i])};
    foreach (feeds[port]) begin
      real spacing = feeds[port].mean_spacing_ns();
      empties += feeds[port].empties;
      runts += feeds[port].runts;
      goods += feeds[port].goods;
      if (spacing < spacing_low) spacing_low = spacing;
      if (spacing > spacing_high) spacing_high = spacing;
    end
    tests.results = $sformatf(
        {
          "chains of %s TIME_SET_HI writes and of %s CYCLE_LEN writes, one performed every %0d ",
          "to %0d core cycles, longest %.0f ns; on every link %0d frames ending 0 to 4 bytes ",
          "after the SFD, %0d runts of 18 to 44 wire bytes and %0d good frames of 64 wire bytes ",
          "in all, a start every %.1f to %.1f ns by port; RUNT counted/sent by port %s; chains ",
          "with receive drops %0d of %0d%s; good frames at the host %0d, missing %0d, twice %0d, ",
          "stray captures %0d; frames the model did not expect %0d"
        },
        set_text,
        length_text,
        closest,
        widest,
        span_max,
        empties,
        runts,
        goods,
        spacing_low,
        spacing_high,
        runt_text,
        chains_with_losses,
        set_chains.size() + length_chains.size(),
        loss_text == "" ? loss_text : {" (", loss_text, ")"},
        at_host,
        missing,
        repeats,
        strays,
        env.model.unexpected
    );
  endtask

  // Links 0, 3 and 6 carry frames that end 0 to 4 bytes after the SFD at the smallest gap,
  // with 3 % good frames among them, and the other links one good frame every 300 to 700 ns.
  // One round without writes comes ahead of one chain of 12,000 sets.
  task run_chain_long();
    string runt_text;
    string spacing_text = "";
    int unsigned empties = 0;
    int unsigned heavy_goods = 0;
    int unsigned light_goods = 0;
    int unsigned bus_limit;
    env.api.add_stream(stream_mac(RuntStream), 12'd1, RuntStream, 0, 9'h100);
    env.keep_captures = 1'b1;
    env.predicting = 1'b0;
    foreach (feeds[port]) begin
      feeds[port].runt_share = 0;
      if (port inside {0, 3, 6}) feeds[port].empty_share = RuntLongEmptyShare;
      else begin
        feeds[port].empty_share = 0;
        feeds[port].pause_low_ns = RuntLightPauseLowNs;
        feeds[port].pause_high_ns = RuntLightPauseHighNs;
      end
    end

    chain(RegTimeSetHi, 0);

    // the bus limit covers a whole batch of timed writes
    bus_limit = env.bus.timeout_cycles;
    env.bus.timeout_cycles = bus_limit + 4 * RuntLongSets;
    chain(RegTimeSetHi, RuntLongSets);
    env.bus.timeout_cycles = bus_limit;
    check_all(runt_text);

    // the load that the test needs
    foreach (feeds[port]) begin
      hg_runt_feed feed = feeds[port];
      if (feed.pause_high_ns > 0) begin
        light_goods += feed.goods;
        continue;
      end
      empties += feed.empties;
      heavy_goods += feed.goods;
      spacing_text = {spacing_text, spacing_text == "" ? "" : " ",
                      $sformatf("%.1f", feed.mean_spacing_ns())};
      if (feed.mean_spacing_ns() > RuntLeastSpacingNs || feed.runts != 0)
        tb_error($sformatf("port %0d: a start every %.1f ns with %0d runts, not the load of the test",
                           port, feed.mean_spacing_ns(), feed.runts));
    end
    if (light_goods == 0) tb_error("the lightly loaded links sent no frame");

    tests.results = $sformatf(
        {
          "one chain of %0d TIME_SET_HI writes, one performed every %0d to %0d core cycles, ",
          "%.0f ns; links 0, 3 and 6 %0d frames ending 0 to 4 bytes after the SFD and %0d good ",
          "frames of 64 wire bytes, a start every %s ns; other links %0d good frames; RUNT ",
          "counted/sent by port %s; receive drops%s; good frames at the host %0d, missing %0d, ",
          "twice %0d, stray captures %0d; frames the model did not expect %0d"
        },
        RuntLongSets,
        closest,
        widest,
        span_max,
        empties,
        heavy_goods,
        spacing_text,
        light_goods,
        runt_text,
        loss_text == "" ? " none" : {" (", loss_text, ")"},
        at_host,
        missing,
        repeats,
        strays,
        env.model.unexpected
    );
  endtask
endclass
