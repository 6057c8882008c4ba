localparam real LowerLeadNs = 500.0;
localparam real LowerPauseNs = 8000.0;
localparam real LowerTailNs = 8000.0;
localparam int LowerShareReserved = 4;
localparam int LowerShareThreshold = 60;

// The copy of a frame starts on its egress port at most 2 us after the frame starts on its
// link while lower classes run at line rate. The conversion of the start stamp (0.5 us),
// the placement (66 core cycles), the frame's own wire time, the admission bound (512 ns
// after its end), the egress backlog of 248 byte times and the largest gap, the fetch
// latency (160 ns) and the 24 ns of a late projection add up to 1,582 ns. The rest covers
// the few frames of its own link that can be queued ahead of it, since no egress port
// takes more than one link.
localparam real LowerLatencyNs = 2000.0;

// the residence time in the correction field against the start times on the two wires
localparam real LowerResidenceNs = 6.4;

// frames of 60 to 64 bytes, each started a chosen number of bytes after the terminate
// ahead of it, a share of them sync frames
class hg_gap_feed;
  hg_env                 env;
  hg_xgmii_driver        driver;
  hg_tt_tests            factory;
  int                    port;
  bit                    on;
  bit             [47:0] mac;
  int                    gap_min;
  int                    gap_max;
  int                    sync_percent;
  hg_frame               syncs       [$];

  function new(hg_env environment, hg_tt_tests sync_factory, int port_index);
    env     = environment;
    factory = sync_factory;
    port    = port_index;
    driver  = environment.drivers[port_index];
  endfunction

  task run();
    forever begin
      @(negedge driver.vif.clk);
      if (on && driver.pending.size() == 0) begin
        int length = $urandom_range(64, 60);
        hg_frame frame;
        if ($urandom_range(99) < sync_percent) begin
          frame = factory.sync_frame(mac, port, length, {$urandom, $urandom});
          syncs.push_back(frame);
        end else frame = env.make_frame(mac, port, length);
        frame.gap_bytes = $urandom_range(gap_max, gap_min);
        driver.send(frame);
      end
    end
  endtask
endclass

class hg_lower_chain_tests extends hg_set_burst_tests;
  hg_gap_feed feeds        [MacPorts];
  realtime    chain_begin  [$];
  realtime    chain_end    [$];
  int         chain_sets   [$];
  int         writes;
  int         spacing;
  int         late_copies;
  real        latency_before;
  real        latency_inside;
  real        latency_after;
  int         sync_checked;
  int         cut_copies;
  int         sync_off;
  real        sync_worst;
  string      chain_text;

  function new(hg_tests base);
    super.new(base);
    void'($value$plusargs("CHAIN_WRITES=%d", writes));
    void'($value$plusargs("CHAIN_SPACING=%d", spacing));
  endfunction

  task run(string name);
    case (name)
      "lower_chain_stopped": run_chains(50, 20, 37, '{3000, 2041}, 1'b0);
      "lower_chain_stopped_buffer": run_chains(0, 12, 13, '{2875, 1450}, 1'b1);
      default: tb_error($sformatf("unknown lower chain test %s", name));
    endcase
  endtask

  // setup

  // BE0 from each link to the next port, the schedule stopped and CYCLE_LEN at reset
  task prepare(int sync_percent, int gap_min, int gap_max, bit small_share, ref int streams[$]);
    tt_cases = new(tests);
    tt_cases.read_free(tt_cases.idle_free);
    clock.measure_delays();
    measure_spacing();
    if (spacing == 0) spacing = spacing_min;
    clock.calibrate();
    mark_edges();
    env.model.exact_clock = clock;
    env.model.time_origin = edge_at(clock.base_cycle);
    env.model.ns_origin = time_real(clock.base_time);
    timelines.push_back('{cycle: clock.base_cycle, value: clock.base_time});
    tests.add_port_streams();
    for (int port = 0; port < AllPorts; port++) streams.push_back(100 + port);
    // the model follows buffer admission, so refused frames leave the queue order intact
    if (small_share) begin
      env.model.buffer_may_drop = 1'b1;
      for (int port = 0; port < MacPorts; port++)
        env.api.set_share(port, 0, LowerShareReserved, LowerShareThreshold);
    end
    env.keep_captures = 1'b1;
    foreach (feeds[port]) begin
      automatic int index = port;
      feeds[index] = new(env, tt_cases, index);
      feeds[index].mac = stream_mac(100 + (index + 1) % MacPorts);
      feeds[index].gap_min = gap_min;
      feeds[index].gap_max = gap_max;
      feeds[index].sync_percent = sync_percent;
      fork
        feeds[index].run();
      join_none
    end
  endtask

  function void load(bit on);
    foreach (feeds[port]) feeds[port].on = on;
  endfunction

  // TIME_SET_LO in cycle first, then TIME_SET_HI writes of one value, the first of them
  // spacing_min core cycles later and the others spacing core cycles apart
  task chain(longint first, int sets, longint unsigned value, output longint last);
    longint unsigned values[$];
    int gaps[$];
    bit [15:0] addresses[$];
    bit [31:0] words[$];
    longint cycles[$];
    longint effects[$];
    repeat (sets) values.push_back(value);
    foreach (values[i]) gaps.push_back(i == 0 ? 0 : spacing);
    set_low = ~value[31:0];
    plan_burst(first + spacing_min, gaps, values, addresses, words, cycles, effects);
    if (addresses[0] != RegTimeSetLo || cycles[0] != first)
      tb_error("the chain does not begin with its TIME_SET_LO write");
    add_timelines(effects, values);
    chain_begin.push_back(edge_at(effects[0]));
    chain_end.push_back(edge_at(effects[$]));
    chain_sets.push_back(sets);
    tb_info($sformatf("chain %0d: %0d sets to %0d ns from core cycle %0d", chain_sets.size(), sets,
                      value, cycles[1]));
    write_burst(addresses, words, cycles, effects, values);
    last = cycles[$];
  endtask

  // checks

  function bit in_chain(realtime at);
    foreach (chain_begin[k]) if (at >= chain_begin[k] && at <= chain_end[k]) return 1'b1;
    return 1'b0;
  endfunction

  // every frame forwarded to the port after its link within the latency bound
  function void check_frames(output int offered, output int refused, output int lost);
    offered = 0;
    refused = 0;
    lost = 0;
    foreach (env.model.expects[i]) begin
      hg_expect outcome = env.model.expects[i];
      int egress = (outcome.ingress + 1) % MacPorts;
      realtime start = outcome.frame.start_time;
      real latency;
      if (outcome.ingress >= MacPorts) continue;
      offered++;
      if (outcome.final_reason != ReasonForwarded) begin
        refused++;
        if (refused <= 5)
          tb_error($sformatf("%s from port %0d refused as %s", outcome.frame.describe(),
                             outcome.ingress, hg_reason_e'(outcome.final_reason)));
        continue;
      end
      if (outcome.delivered != 9'(1 << egress)) begin
        lost++;
        tb_error($sformatf("%s left on ports 0x%03x, expected port %0d", outcome.frame.describe(),
                           outcome.delivered, egress));
        continue;
      end
      latency = (outcome.left_start[egress] - start) / 1000.0;
      if (in_chain(start)) begin
        if (latency > latency_inside) latency_inside = latency;
      end else if (start < chain_begin[0]) begin
        if (latency > latency_before) latency_before = latency;
      end else if (latency > latency_after) latency_after = latency;
      if (latency > LowerLatencyNs) begin
        string where = "";
        if (in_chain(start)) where = ", inside a chain";
        late_copies++;
        if (late_copies <= 5)
          tb_error($sformatf("%s copy started on port %0d %.0f ns after its start on port %0d%s",
                             outcome.frame.describe(), egress, latency, outcome.ingress, where));
      end
    end
    if (refused > 5) tb_error($sformatf("%0d frames of the links refused", refused));
    if (late_copies > 5)
      tb_error($sformatf("%0d copies started more than %.0f ns after their frames", late_copies,
                         LowerLatencyNs));
  endfunction

  // Over the middle half of each chain every egress port must start the copies of the frames
  // that its link started in that half up to the latency bound before its end.
  function void check_rates();
    chain_text = "";
    foreach (chain_begin[k]) begin
      realtime span = chain_end[k] - chain_begin[k];
      realtime from = chain_begin[k] + span / 4.0;
      realtime to = chain_end[k] - span / 4.0;
      int offered = 0;
      int due = 0;
      int forwarded = 0;
      int short_ports = 0;
      string separator = "";
      for (int port = 0; port < MacPorts; port++) begin
        int source = (port + MacPorts - 1) % MacPorts;
        int port_due = 0;
        int port_forwarded = 0;
        foreach (env.model.expects[i]) begin
          hg_expect outcome = env.model.expects[i];
          realtime start = outcome.frame.start_time;
          if (outcome.ingress != source) continue;
          if (start >= from && start <= to) offered++;
          if (start >= from && start <= to - LowerLatencyNs * 1000.0) port_due++;
          if (outcome.delivered[port] && outcome.left_start[port] >= from
              && outcome.left_start[port] <= to)
            port_forwarded++;
        end
        due += port_due;
        forwarded += port_forwarded;
        if (port_forwarded < port_due) begin
          short_ports++;
          tb_error($sformatf("chain %0d: port %0d started %0d copies from %.0f to %.0f ns, %0d due",
                             k, port, port_forwarded, from / 1000.0, to / 1000.0, port_due));
        end
      end
      if (k > 0) separator = "; ";
      if (due == 0) tb_error($sformatf("chain %0d: no frame due in its middle half", k));
      chain_text = {
        chain_text,
        $sformatf(
            {
              "%schain %0d of %0d sets over %.0f ns, middle half %.0f ns: %0d frames offered, ",
              "%0d copies sent (at least %0d due), %0d ports short"
            },
            separator,
            k,
            chain_sets[k],
            span / 1000.0,
            (to - from) / 1000.0,
            offered,
            forwarded,
            due,
            short_ports
        )
      };
    end
  endfunction

  // each sync copy whole, with the residence time of its two wires in its correction field
  function void check_syncs(int sent);
    hg_frame originals[int];
    foreach (feeds[port])
      foreach (feeds[port].syncs[i]) begin
        hg_frame frame = feeds[port].syncs[i];
        originals[int'(frame.id)] = frame;
      end
    foreach (env.captures[i]) begin
      hg_frame copy = env.captures[i];
      int payload = hg_model::sync_payload(copy.data);
      int unsigned id;
      hg_frame original;
      longint unsigned received = 0;
      longint unsigned edited = 0;
      real expected;
      real error;
      if (copy.error_char || !copy.fcs_ok) begin
        cut_copies++;
        tb_error($sformatf("port %0d: copy cut at %.1f ns, %0d bytes", copy.egress,
                           copy.start_time / 1000.0, copy.data.size()));
        continue;
      end
      if (payload < 0) continue;
      id = {copy.data[payload+4], copy.data[payload+5], copy.data[payload+6], copy.data[payload+7]};
      if (!originals.exists(int'(id))) continue;
      original = originals[int'(id)];
      for (int b = 0; b < 8; b++) begin
        received = (received << 8) | longint'(original.data[payload+16+b]);
        edited = (edited << 8) | longint'(copy.data[payload+16+b]);
      end
      expected = (copy.start_time - original.start_time) / env.model.core_period
          * env.model.ns_per_cycle;
      error = real'(longint'(edited - received)) / 65536.0 - expected;
      sync_checked++;
      if ((error < 0 ? -error : error) > (sync_worst < 0 ? -sync_worst : sync_worst))
        sync_worst = error;
      if (error > LowerResidenceNs || error < -LowerResidenceNs) begin
        sync_off++;
        if (sync_off <= 5)
          tb_error($sformatf("sync frame %0d on port %0d: correction off by %.2f ns of %.1f ns", id,
                             copy.egress, error, expected));
      end
    end
    if (sync_checked != sent)
      tb_error($sformatf("%0d sync copies left whole, %0d sync frames offered", sync_checked,
                         sent));
  endfunction

  // no frame of a link refused under any reason, and no copy counted late
  task check_counts(output longint refused, output longint late_launch, output longint sync_late);
    refused = 0;
    late_launch = 0;
    sync_late = 0;
    for (int port = 0; port < MacPorts; port++) begin
      hg_counter_t counter;
      for (int reason = 1; reason < 16; reason++) begin
        env.api.read_counter(0, 16 * port + reason, counter);
        refused += longint'(counter.frames);
      end
      env.api.read_counter(1, EgressKinds * port + KindLateLaunch, counter);
      late_launch += longint'(counter.frames);
      env.api.read_counter(1, EgressKinds * port + KindSyncLate, counter);
      sync_late += longint'(counter.frames);
    end
    if (refused != 0 || late_launch != 0 || sync_late != 0)
      tb_error($sformatf("%0d frames of the links refused, LATE_LAUNCH %0d, SYNC_LATE %0d", refused,
                         late_launch, sync_late));
  endtask

  // test

  // Traffic on every link from 500 ns before the first chain to 8 us after the last. Each
  // chain begins with its TIME_SET_LO write, and the next follows 8 us after its last write.
  // The first sets the time 1 ms ahead and the second 5 us back.
  task run_chains(int sync_percent, int gap_min, int gap_max, int sets[$], bit small_share);
    int streams[$];
    longint first;
    longint last;
    longint unsigned value;
    int offered;
    int refused;
    int lost;
    int sync_sent = 0;
    longint receive_errors;
    string receive_text;
    longint counted_refused;
    longint late_launch;
    longint sync_late;
    prepare(sync_percent, gap_min, gap_max, small_share, streams);

    @(negedge ctrl_vif.clk_core);
    load(1'b1);
    first = clock.now() + longint'($ceil(LowerLeadNs * 1000.0 / ctrl_vif.core_period));
    foreach (sets[k]) begin
      longint effect;
      if (writes > 0) sets[k] = writes;
      effect = first + spacing_min + SetEffectCycles;
      value = 64'(clock.time_at(effect) >> 32);
      value = k == 0 ? value + 1000000 : value - 5000;
      chain(first, sets[k], value, last);
      first = last + longint'($ceil(LowerPauseNs * 1000.0 / ctrl_vif.core_period));
    end
    #(edge_at(last) + LowerTailNs * 1000.0 - $realtime);
    load(1'b0);

    foreach (feeds[port]) sync_sent += feeds[port].syncs.size();
    tt_cases.finish(streams);
    tests.check_link_errors();
    check_receive(receive_errors, receive_text);
    check_counts(counted_refused, late_launch, sync_late);
    check_frames(offered, refused, lost);
    check_rates();
    check_syncs(sync_sent);
    tests.results = $sformatf(
        {
          "schedule stopped, CYCLE_LEN at reset; %0d frames of 60 to 64 bytes from the links ",
          "with gaps of %0d to %0d bytes, %0d of them sync frames; sets %0d core cycles apart; ",
          "%s; frames refused %0d ",
          "(counted %0d), lost %0d, receive errors %0d (%s); longest time from a frame's start to ",
          "its copy's %.0f ns before the chains, %.0f ns inside, %.0f ns after (bound %.0f), ",
          "%0d copies past it; LATE_LAUNCH %0d, SYNC_LATE %0d; sync copies whole %0d, ",
          "copies cut %0d, ",
          "correction off by up to %.2f ns, %0d outside %.1f ns; buffer admission verdicts of ",
          "the model (must accept, must refuse, either, of those refused) %0d, %0d, %0d, %0d; ",
          "frames the model did not expect %0d"
        },
        offered,
        gap_min,
        gap_max + 3,
        sync_sent,
        spacing,
        chain_text,
        refused,
        counted_refused,
        lost,
        receive_errors,
        receive_text,
        latency_before,
        latency_inside,
        latency_after,
        LowerLatencyNs,
        late_copies,
        late_launch,
        sync_late,
        sync_checked,
        cut_copies,
        sync_worst,
        sync_off,
        LowerResidenceNs,
        env.model.buffer_must_accept,
        env.model.buffer_must_refuse,
        env.model.buffer_either,
        env.model.buffer_either_refused,
        env.model.unexpected
    );
  endtask
endclass
