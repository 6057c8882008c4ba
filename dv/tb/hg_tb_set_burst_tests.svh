localparam int unsigned BurstCycleNs = 50000;
localparam int unsigned BurstOpenA = 2000;
localparam int unsigned BurstCloseA = 4000;
localparam int unsigned BurstOpenB = 20000;
localparam int unsigned BurstCloseB = 22000;
localparam int unsigned BurstFirstEntry = 30000;
localparam int unsigned BurstEntryStep = 300;
localparam int unsigned BurstMaxLen = 300;
localparam int BurstStreams = 7;
localparam int BurstFirstStream = 800;
localparam int BurstHostStream = 860;
localparam int BurstHostEgress = 2;

// A frame's start stamp is converted at most 0.5 us after its arrival, and a set leaves the
// cycle position invalid for up to 80 core cycles.
localparam real SetConvertNs = 500.0;
localparam int SetValidCycles = 80;

// positions this close to a window or cycle edge are not judged
localparam real BurstEdgeNs = 8.0;

localparam int unsigned InsideOpenC = 49600;
localparam int unsigned InsideCloseC = 49980;
localparam int InsideFirstStream = 900;
localparam int InsideStreamsB = 10;
localparam int InsideStreamsC = 3;
localparam real InsideReserveNs = 500.0;

localparam int BankCycleNs = 25000;
localparam int BankBeFirst = 870;
localparam int BankTtFirst = 880;
localparam int BankTtSource = 2;
localparam int BankTtEgress = 3;

// since stays at the boundary cycle for 9,421 core cycles after the activation, which the
// consumers see five core cycles after the boundary
localparam int BankSinceHold = 9421;
localparam int BankFlipSeen = 5;

typedef enum int {
  LandEdge,
  LandInside,
  LandBefore,
  LandNearClose,
  LandBack,
  LandAhead,
  LandHighWord
} hg_landing_e;

typedef enum int {
  ShapeBackToBack,
  ShapeSpaced40,
  ShapeSpaced60,
  ShapeSpaced150,
  ShapeSpaced600,
  ShapeGroups
} hg_burst_shape_e;

// one synchronized timeline: the time that the time base holds in a core cycle
typedef struct {
  longint    cycle;
  bit [95:0] value;
} hg_timeline_t;

// a TT frame and the verdict its arrival was placed for
typedef struct {
  hg_frame frame;
  int      window;
  longint  cycle;
  string   what;
  bit      in_burst;
  int      prior;
} hg_placed_t;

// A group of sets in a burst. Set k puts the time offset + k step ns into the cycle, plus
// swing ns for odd k and, with follow, the time since the group's first set. The next group
// starts gap core cycles after the last set.
typedef struct {
  int sets;
  int spacing;
  int cycle;
  int offset;
  int step;
  int swing;
  bit follow;
  int gap;
} hg_set_group_t;

// a frame of bank_after_set and the outcome that the bank rules give it
typedef struct {
  hg_frame  frame;
  int       reason;
  bit [8:0] mask;
  string    what;
} hg_bank_plan_t;

// BE frames at line rate, paused so that each TT frame starts at the time it is due
class hg_burst_feed;
  hg_env                 env;
  hg_xgmii_driver        driver;
  int                    port;
  hg_frame               due_frames[$];
  realtime               due_times [$];
  bit                    running;
  bit                    be_on;
  bit             [47:0] be_mac;
  int                    be_min         = 60;
  int                    be_max         = 200;
  int unsigned           be_sent;

  // BE frames replaced by sync-type frames (a share in percent) or by runts
  hg_tt_tests            sync_factory;
  int                    sync_percent;
  bit             [47:0] sync_mac;
  int unsigned           sync_sent;
  bit                    runts;
  int unsigned           runts_sent;
  longint unsigned       runt_bytes;

  function new(hg_env environment, int port_index);
    env    = environment;
    port   = port_index;
    driver = environment.drivers[port_index];
  endfunction

  static function realtime wire_time(int length);
    return real'(length + 24) * 800.0;
  endfunction

  function void add(hg_frame frame, realtime due);
    int index = due_times.size();
    frame.not_before = due;
    frame.force_lane = 0;
    while (index > 0 && due_times[index-1] > due) index--;
    due_times.insert(index, due);
    due_frames.insert(index, frame);
  endfunction

  task run();
    running = 1'b1;
    while (running) begin
      @(negedge driver.vif.clk);
      while (due_times.size() > 0 && due_times[0] <= $realtime + 200000.0) begin
        driver.send(due_frames.pop_front());
        void'(due_times.pop_front());
      end

      // a BE frame queued now follows the frame on the wire and must end before the next TT frame
      if (be_on && driver.pending.size() == 0) begin
        int length = $urandom_range(be_max, be_min);
        if (due_times.size() == 0
            || $realtime + wire_time(be_max) + wire_time(length) + 100000.0 < due_times[0]) begin
          driver.send(next_frame(length));
          be_sent++;
        end
      end
    end
  endtask

  function bit idle();
    return due_times.size() == 0;
  endfunction

  // One runt in eight ends 0 to 4 bytes after its SFD and is stored with length 0. The
  // others take 22 to 40 bytes on the wire with their FCS.
  function hg_frame next_frame(int length);
    if (runts) begin
      hg_frame frame;
      runts_sent++;
      if ($urandom_range(7) == 0) begin
        hg_bytes_t none;
        frame = new(none);
        frame.id = env.next_id++;
        frame.wire_length = $urandom_range(4);
        return frame;
      end
      frame = env.make_frame(be_mac, port, 18 + $urandom_range(18));
      runt_bytes += frame.data.size();
      return frame;
    end
    if (sync_percent > 0 && $urandom_range(99) < sync_percent) begin
      sync_sent++;
      return sync_factory.sync_frame(sync_mac, port, length, {$urandom, $urandom});
    end
    return env.make_frame(be_mac, port, length);
  endfunction
endclass

class hg_set_burst_tests extends hg_arrival_tests;
  hg_burst_feed   burst_feeds[MacPorts];
  hg_timeline_t   timelines  [$];
  hg_placed_t     placed     [$];
  hg_bank_plan_t  bank_plans [$];
  int             bursts;
  int             set_writes;
  int             spacing_min;
  longint         valid_low;
  bit             host_source;
  bit [31:0]      set_low;
  int             rounds_run;
  int             skipped;
  int             judged_inside;
  int             judged_outside;
  real            round_span_max;
  int             burst_line;
  realtime        burst_first;
  realtime        burst_last;
  int             inside_placed;
  int             inside_admitted;
  int             inside_sent;
  int             inside_window;
  int             late_admitted;
  longint         dropped_before[MacPorts][2];

  // frames inside a burst whose verdict the timeline before the burst or that of the first
  // set past the bounds would change, and admitted frames of window C whose position may be
  // worked out in the next cycle
  int             apart_before;
  int             apart_after;
  int             late_borrowed;

  // TT streams of each source: kind 0 with window A, then those of window B and of window C
  int             first_stream = BurstFirstStream;
  int             streams_b    = BurstStreams - 1;
  int             streams_c;

  // per source and round, the streams taken by frames placed inside window B or C
  int             taken      [AllPorts];
  int             taken_late [AllPorts];
  realtime        free_at    [AllPorts];

  function new(hg_tests base);
    super.new(base);
  endfunction

  task run(string name);
    case (name)
      "tt_admission_set_burst": run_set_burst(1'b0);
      "tt_admission_set_burst_host": run_set_burst(1'b1);
      "tt_admission_inside_burst": run_inside_burst('{0, 1, 2, 3, 4, 5, 6, 7, 8});
      "tt_admission_inside_long_burst": run_inside_burst('{9, 10, 11});
      "bank_after_set": run_bank_after_set();
      default: tb_error($sformatf("unknown set burst test %s", name));
    endcase
  endtask

  // timelines

  function real incr_ns();
    return time_real(TimeIncrement);
  endfunction

  function real ns_in(int line, realtime at);
    return time_real(timelines[line].value)
        + (at - edge_at(timelines[line].cycle)) / ctrl_vif.core_period * incr_ns();
  endfunction

  // The timelines that an arrival may be judged in, those in force from the arrival to the
  // latest conversion of its start stamp. A set after the conversion does not move it.
  function void lines_of(realtime at, ref int lines[$]);
    int first = 0;
    lines.delete();
    foreach (timelines[j]) if (edge_at(timelines[j].cycle) <= at) first = j;
    lines.push_back(first);
    for (int j = first + 1; j < timelines.size(); j++) begin
      if (edge_at(timelines[j].cycle) > at + SetConvertNs * 1000.0) break;
      lines.push_back(j);
    end
  endfunction

  // synchronized time at an instant in the timeline of the last set before it
  function real ns_before(realtime at);
    int lines[$];
    lines_of(at, lines);
    return ns_in(lines[0], at);
  endfunction

  function void window_of(int window, output int unsigned open, output int unsigned close);
    case (window)
      0: {open, close} = {BurstOpenA, BurstCloseA};
      1: {open, close} = {BurstOpenB, BurstCloseB};
      default: {open, close} = {InsideOpenC, InsideCloseC};
    endcase
  endfunction

  // -1 outside the window, else the admission cycle; -2 when a nearby edge decides
  function longint verdict_at(real ns, int window, longint unsigned length);
    int unsigned open;
    int unsigned close;
    longint result = -3;
    longint first_cycle = 0;
    window_of(window, open, close);
    for (int side = -1; side <= 1; side += 2) begin
      real shifted = ns + real'(side) * BurstEdgeNs;
      longint cycle = longint'($floor(shifted / real'(length)));
      real position = shifted - real'(cycle) * real'(length);
      longint this_one = position >= real'(open) && position <= real'(close) ? cycle : -1;
      if (result != -3 && (result != this_one || cycle != first_cycle)) return -2;
      result = this_one;
      first_cycle = cycle;
    end
    return result;
  endfunction

  // the verdict of an arrival in every timeline it may be judged in, -2 if they differ
  function longint judge(realtime at, int window);
    int lines[$];
    longint result = -3;
    lines_of(at, lines);
    foreach (lines[i]) begin
      longint this_one = verdict_at(ns_in(lines[i], at), window, tt_cases.tt.cycle_len);
      if (this_one == -2 || (result != -3 && result != this_one)) return -2;
      result = this_one;
    end
    return result;
  endfunction

  // an arrival and the later ones that placement error or a held host beat can give
  function longint judge_spread(realtime at, int window, bit host);
    real spread[$] = host ? '{0.0, 50.0, 100.0, 150.0, 200.0} : '{0.0, 8.0, 16.0};
    longint result = -3;
    foreach (spread[i]) begin
      longint this_one = judge(at + spread[i] * 1000.0, window);
      if (this_one == -2 || (result != -3 && result != this_one)) return -2;
      result = this_one;
    end
    return result;
  endfunction

  // stimulus

  function int stream_of(int source, int kind);
    if (source == HostPort) return BurstHostStream + kind;
    return first_stream + 8 * kind + source;
  endfunction

  function int window_of_kind(int kind);
    if (kind == 0) return 0;
    return kind <= streams_b ? 1 : 2;
  endfunction

  // a TT frame due at an instant, sent only when its verdict cannot depend on the timeline
  function void place(int source, int window, realtime due, string what, real reserve_ns);
    longint verdict;
    int kind;
    int length;
    hg_frame frame;
    hg_placed_t entry;
    if (due < free_at[source]) return;
    verdict = judge_spread(due, window, source == HostPort);
    if (verdict == -2) begin
      skipped++;
      return;
    end
    if (window == 0) kind = 0;
    else if (window == 1 && verdict < 0) kind = 1;
    else if (window == 2 && verdict < 0) kind = 1 + streams_b;
    else if (window == 1) begin
      if (taken[source] == streams_b) begin
        skipped++;
        return;
      end
      kind = 1 + taken[source]++;
    end else begin
      if (taken_late[source] == streams_c) begin
        skipped++;
        return;
      end
      kind = 1 + streams_b + taken_late[source]++;
    end
    length = 60 + $urandom_range(90);
    frame = env.make_frame(stream_mac(stream_of(source, kind)), source, length);
    if (source == HostPort) begin
      frame.host_aim = reference_cycle
          + longint'($ceil((due - reference_edge) / ctrl_vif.core_period)) - 1;
      env.host_driver.send(frame);
    end else burst_feeds[source].add(frame, due);
    free_at[source] = due + feed_gap(length, source == HostPort);
    if (due + reserve_ns * 1000.0 > free_at[source]) free_at[source] = due + reserve_ns * 1000.0;
    entry.frame = frame;
    entry.window = window;
    entry.cycle = verdict;
    entry.what = what;
    entry.in_burst = in_burst(due);
    entry.prior = burst_line - 1;
    if (entry.in_burst) inside_placed++;
    placed.push_back(entry);
  endfunction

  // from the first set of the latest burst until the position may be valid after its last
  function bit in_burst(realtime due);
    return burst_first > 0.0 && due >= burst_first
        && due <= burst_last + real'(SetValidCycles) * ctrl_vif.core_period;
  endfunction

  static function realtime feed_gap(int length, bit host);
    return host ? 300000.0 : hg_burst_feed::wire_time(length) + 60000.0;
  endfunction

  function void place_all(int window, realtime due, real step_ns, string what,
                         real reserve_ns = 0.0);
    if (host_source) place(HostPort, window, due, what, reserve_ns);
    else
      for (int port = 0; port < MacPorts; port++)
        place(port, window, due + real'(port) * step_ns * 1000.0, what, reserve_ns);
  endfunction

  function realtime at_ns(real ns);
    return tt_cases.sim_at(ns);
  endfunction

  task be_load(bit on);
    foreach (burst_feeds[port]) burst_feeds[port].be_on = on;
  endtask

  // HI write cycles of a burst, in core cycles after the first
  function void shape_gaps(hg_burst_shape_e shape, ref int gaps[$]);
    gaps.delete();
    case (shape)
      ShapeBackToBack: repeat (32) gaps.push_back(spacing_min);
      ShapeSpaced40: repeat (16) gaps.push_back(40);
      ShapeSpaced60: repeat (16) gaps.push_back(60);
      ShapeSpaced150: repeat (6) gaps.push_back(150);
      ShapeSpaced600: repeat (4) gaps.push_back(600);
      ShapeGroups:
      for (int i = 0; i < 12; i++) gaps.push_back(i % 4 == 0 ? 300 : spacing_min);
    endcase
    gaps[0] = 0;
  endfunction

  // The write plan of a burst: its HI writes at the given gaps, each setting its own value,
  // and a write of the low word ahead of a set that needs another one
  function void plan_burst(longint first, int gaps[$], longint unsigned values[$],
                           ref bit [15:0] addresses[$], ref bit [31:0] words[$],
                           ref longint cycles[$], ref longint effects[$]);
    longint at = first;
    bit [31:0] low = set_low;
    addresses.delete();
    words.delete();
    cycles.delete();
    effects.delete();
    foreach (values[i]) begin
      bit [63:0] value = 64'(values[i]);
      at += gaps[i];
      if (value[31:0] != low) begin
        if (i > 0 && at < cycles[$] + 2 * spacing_min) at = cycles[$] + 2 * spacing_min;
        addresses.push_back(RegTimeSetLo);
        words.push_back(value[31:0]);
        cycles.push_back(at - spacing_min);
        low = value[31:0];
      end
      addresses.push_back(RegTimeSetHi);
      words.push_back(value[63:32]);
      cycles.push_back(at);
      effects.push_back(at + SetEffectCycles);
    end
  endfunction

  // The model follows each set in the core cycle in which it takes effect. No entry is
  // handled from the first set until the seek after the last one.
  task write_burst(bit [15:0] addresses[$], bit [31:0] words[$], longint cycles[$],
                   longint effects[$], longint unsigned values[$]);
    bit [1:0] responses[$];
    longint performed[$];
    fork
      begin
        foreach (effects[i]) begin
          realtime rising = edge_at(effects[i]);
          if (rising > $realtime) #(rising - $realtime);
          if (i == 0) begin
            tt_cases.tt.advance_all(env.model.ns_at($realtime));
            foreach (tt_cases.tt.cursor_valid[port]) tt_cases.tt.cursor_valid[port] = 1'b0;
          end
          rebase(effects[i], values[i]);
        end
      end
    join_none
    clock.write_at(addresses, words, cycles, $sformatf("burst %0d", bursts), responses, performed);
    foreach (responses[i])
    if (responses[i] != 2'b00)
      tb_error($sformatf("burst %0d: write %0d response %0d", bursts, i, responses[i]));
    foreach (words[i]) if (addresses[i] == RegTimeSetLo) set_low = words[i];
    set_writes += values.size();
    bursts++;
    #(edge_at(effects[$]) - $realtime + 1000.0);
  endtask

  function longint unsigned landing_ns(hg_landing_e landing, longint cycle, ref longint landed);
    longint unsigned length = tt_cases.tt.cycle_len;
    int unsigned offset;
    landed = cycle;
    case (landing)
      LandEdge: offset = BurstOpenB + 10;
      LandInside: offset = BurstOpenB + 600;
      LandBefore: offset = BurstOpenB - 200;
      LandNearClose: offset = BurstCloseB - 40;
      LandBack: offset = BurstOpenB + 400;
      LandAhead: begin
        offset = BurstOpenB + 300;
        landed = cycle + 3;
      end
      LandHighWord: begin
        offset = BurstOpenB + 500;
        landed = cycle + longint'((64'h1_0000_0000 + length - 1) / length) + 10;
      end
    endcase
    return 64'(landed) * length + offset;
  endfunction

  // One round in cluster cycle c. TT frames arrive in window A ahead of the burst, and for a
  // backward landing in window B too. The burst of TIME_SET_HI writes lands in window B's
  // region of cycle c, or of a later cycle when no frame is waiting, and TT frames arrive
  // after its sets. Every entry lies 8 us or more after the landing, clear of the seek.
  task run_round(longint cycle, hg_landing_e landing, hg_burst_shape_e shape, bit wild,
                 output longint next_cycle);
    longint unsigned length = tt_cases.tt.cycle_len;
    real start_pos = landing == LandBack ? 26000.0 : 6000.0;
    bit early = landing != LandAhead && landing != LandHighWord;
    longint landed;
    longint unsigned target = landing_ns(landing, cycle, landed);
    longint unsigned values[$];
    int gaps[$];
    bit [15:0] addresses[$];
    bit [31:0] words[$];
    longint cycles[$];
    longint effects[$];
    real base = real'(cycle) * real'(length);
    real span;
    new_round();
    tt_cases.wait_ns(base + 1000.0);
    begin
      string text = $sformatf("round %0d in cycle %0d: %s, %s", rounds_run, cycle, landing.name(),
                              shape.name());
      if (wild) text = {text, ", one set far back"};
      tb_info(text);
    end
    be_load(1'b1);

    // the burst, every set to the landing except one far back in a wild burst
    shape_gaps(shape, gaps);
    foreach (gaps[i]) begin
      longint unsigned value = target;
      if (wild && i == gaps.size() / 2) value = 64'(cycle - 4) * length + 45000;
      values.push_back(value);
    end
    plan_burst(clock.cycle_reaching(64'(longint'(base + start_pos))), gaps, values, addresses,
               words, cycles, effects);
    add_timelines(effects, values);

    // frames ahead of the burst, in its sets and after the last one
    if (early) begin
      place_all(0, at_ns(base + 2600.0), 37.0, "window A before the burst");
      place_all(0, at_ns(base + 4300.0), 37.0, "after window A, before the burst");
    end
    if (landing == LandBack) begin
      place_all(1, at_ns(base + 20700.0), 41.0, "window B before a backward burst");
      place_all(1, at_ns(base + 23000.0), 41.0, "after window B, before a backward burst");
    end
    place_all(1, at_ns(base + start_pos - 700.0), 23.0, "just before the burst");
    // frames inside the burst leave room for BE frames, which keep the links near line rate
    for (int i = 0; i + 1 < effects.size(); i++)
      place_all(1, edge_at(effects[i]) + real'(10 + (i * 13) % 50) * 1000.0, 7.0,
                "after a set inside the burst", 600.0);
    place_all(1, edge_at(effects[$]) + 12000.0, 11.0, "just after the last set");
    place_all(1, edge_at(effects[$]) + 160000.0, 80.0, "after the last set");
    place_all(1, edge_at(effects[$]) + 1000000.0, 100.0, "1 us after the last set");
    place_all(1, edge_at(effects[$]) + 1900000.0, 50.0, "2 us after the last set");

    tt_cases.wait_ns(base + start_pos - 1500.0);
    write_burst(addresses, words, cycles, effects, values);

    // the dispatcher seeks from entry 0 of the landing cycle once the position is valid
    tt_cases.wait_ns(real'(target) + 300.0);
    tt_cases.tt.seek(real'(target) + 150.0);
    tt_cases.wait_ns(real'(target) + 3000.0);
    be_load(1'b0);
    tt_cases.wait_ns(real'(landed) * real'(length) + 34000.0);
    rounds_run++;
    next_cycle = landed + 1;
  endtask

  function void new_round();
    foreach (taken[s]) begin
      taken[s] = 0;
      taken_late[s] = 0;
      free_at[s] = 0.0;
    end
    burst_first = 0.0;
  endfunction

  function void add_timelines(longint effects[$], longint unsigned values[$]);
    real span;
    burst_line = timelines.size();
    foreach (effects[i])
      timelines.push_back('{cycle: effects[i], value: {values[i], 32'h0}});
    burst_first = edge_at(effects[0]);
    burst_last = edge_at(effects[$]);
    span = (burst_last - burst_first) / 1000.0;
    if (span > round_span_max) round_span_max = span;
  endfunction

  // Stream A for the frames ahead of the burst and the B and C streams for those in and after
  // its sets, so that every frame admitted in a round has an entry of its own. The entries of
  // the C streams precede their window and serve the cycle before their own.
  task add_streams(int source, int egress, ref int streams[$]);
    for (int kind = 0; kind <= streams_b + streams_c; kind++) begin
      int stream = stream_of(source, kind);
      int unsigned open;
      int unsigned close;
      window_of(window_of_kind(kind), open, close);
      tt_cases.sched.add_tt_stream(0, stream, 9'(1 << egress), BurstMaxLen, open, close,
                                   stream_mac(stream));
      tt_cases.tt.tables[0][egress].push_back('{offset: BurstFirstEntry + BurstEntryStep * kind,
                                                stream: stream, next_cycle: 1'b0});
      streams.push_back(stream);
    end
  endtask

  // the shortest spacing of two writes on an idle bus
  task measure_spacing();
    bit [15:0] addresses[$] = '{RegIrqEnable, RegIrqEnable, RegIrqEnable};
    bit [31:0] values[$] = '{32'h0, 32'h0, 32'h0};
    int offsets[$] = '{0, 0, 0};
    bit [1:0] responses[$];
    int accepted[$];
    int answered[$];
    env.bus.write_timed(addresses, values, offsets, responses, accepted, answered);
    spacing_min = answered[1] - answered[0];
    if (answered[2] - answered[1] != spacing_min)
      tb_error($sformatf("writes on an idle bus answered in cycles %0d, %0d and %0d", answered[0],
                         answered[1], answered[2]));
  endtask

  // STATUS.CYCLE_VALID after one set, read back to back from the cycle after it takes effect
  task measure_valid_low();
    bit [31:0] status;
    longint performed = clock.now() + 120;
    longint effect = performed + SetEffectCycles;
    longint unsigned value = 64'(tt_cases.tt.cycle_of(env.model.ns_at($realtime)) + 3)
        * tt_cases.tt.cycle_len + 45000;
    set_time_at(value, performed, "set before the rounds");
    timelines.push_back('{cycle: effect, value: {value, 32'h0}});
    bursts++;
    set_low = value[31:0];
    #(edge_at(effect + 1) - $realtime);
    do env.bus.read(RegStatus, status); while (!status[2] && clock.now() < effect + 2000);
    valid_low = clock.now() - effect;
  endtask

  // the schedule and the feeds of the rounds, started in the cycle returned
  task begin_rounds(bit from_host, ref int streams[$], output longint cycle);
    host_source = from_host;
    tt_cases = new(tests);
    tt_cases.setup(BurstCycleNs);
    clock.measure_delays();
    measure_spacing();
    clock.calibrate();
    mark_edges();
    env.model.exact_clock = clock;
    timelines.push_back('{cycle: clock.base_cycle, value: clock.base_time});
    bursts++;

    // BE from each port to the next, TT to the third port on, or from the host to port 2
    tests.add_port_streams();
    for (int port = 0; port < AllPorts; port++) streams.push_back(100 + port);
    if (from_host) add_streams(HostPort, BurstHostEgress, streams);
    else for (int port = 0; port < MacPorts; port++) add_streams(port, (port + 3) % MacPorts, streams);
    tt_cases.sched.load_tables(0);
    tt_cases.sched.validate_and_compare(0);
    foreach (burst_feeds[port]) begin
      automatic int index = port;
      burst_feeds[index] = new(env, index);
      burst_feeds[index].be_mac = stream_mac(100 + (index + 1) % MacPorts);
      fork
        burst_feeds[index].run();
      join_none
    end

    measure_valid_low();
    wait_cycle_valid("set before the rounds");
    cycle = tt_cases.tt.cycle_of(env.model.ns_at($realtime)) + 1;
    tt_cases.sched.start(0, real'(cycle) * real'(BurstCycleNs) + 1000.0);
    cycle += 1;
  endtask

  task end_rounds(int streams[$], longint cycle, output longint receive_errors,
                  output string receive_text);
    tt_cases.sched.stop(real'(cycle) * real'(BurstCycleNs) + 1000.0);
    foreach (burst_feeds[port]) burst_feeds[port].running = 1'b0;
    tt_cases.stop_feeds();
    tt_cases.finish(streams);
    tests.check_link_errors();
    check_placed();
    check_receive(receive_errors, receive_text);
    if (tt_cases.tt.launched.sum() != admitted_expected() || late_frames() != 0)
      tb_error($sformatf("%0d TT frames sent and %0d counted as TT_LATE, %0d admitted by the model",
                         tt_cases.tt.launched.sum(), late_frames(), admitted_expected()));
  endtask

  task run_set_burst(bit from_host);
    int streams[$];
    longint receive_errors;
    string receive_text;
    string source_text;
    longint cycle;
    hg_landing_e landings[12] = '{LandEdge, LandInside, LandBefore, LandNearClose, LandBack,
                                  LandAhead, LandInside, LandBefore, LandHighWord, LandEdge,
                                  LandNearClose, LandBack};
    hg_burst_shape_e shapes[12] = '{ShapeBackToBack, ShapeSpaced40, ShapeSpaced150,
                                    ShapeSpaced600, ShapeBackToBack, ShapeGroups,
                                    ShapeSpaced60, ShapeSpaced40, ShapeSpaced150,
                                    ShapeSpaced60, ShapeGroups, ShapeSpaced60};
    bit wild[12] = '{0, 1, 0, 0, 1, 0, 0, 1, 0, 0, 0, 0};
    begin_rounds(from_host, streams, cycle);
    foreach (landings[round]) run_round(cycle, landings[round], shapes[round], wild[round], cycle);
    end_rounds(streams, cycle, receive_errors, receive_text);
    source_text = "the links";
    if (from_host) source_text = "the host";
    tests.results = $sformatf(
        {
          "%0d rounds, %0d TIME_SET_HI writes in one burst each (back to back %0d cycles apart, ",
          "longest burst %.0f ns), STATUS.CYCLE_VALID low about %0d core cycles after one set; ",
          "%0d TT frames from %s, %0d placed inside their window and %0d outside, %0d ",
          "placements left out where the timeline decides; %0d of the frames start inside a ",
          "burst; %0d sent by the entries of their admission cycle, %0d counted as TT_WINDOW; ",
          "BE frames offered %0d; receive errors on the links %0d (%s), frames the model did ",
          "not expect %0d; worst start error (frames early/late ns) %s"
        },
        rounds_run,
        set_writes,
        spacing_min,
        round_span_max,
        valid_low,
        placed.size(),
        source_text,
        judged_inside,
        judged_outside,
        skipped,
        inside_placed,
        tt_cases.tt.launched.sum(),
        env.model.count_final(ReasonTtWindow),
        be_offered(),
        receive_errors,
        receive_text,
        env.model.unexpected,
        tt_cases.tt.accuracy_text()
    );
  endtask

  // tt_admission_inside_burst

  static function hg_set_group_t group(int sets, int spacing, int cycle, int offset, int step,
                                       int swing, bit follow, int gap);
    return '{sets: sets, spacing: spacing, cycle: cycle, offset: offset, step: step, swing: swing,
             follow: follow, gap: gap};
  endfunction

  // The groups of each round, cycles relative to the round's own, and whether its BE frames
  // are of 60 bytes with 5-byte gaps. A spacing of 0 is the shortest one of the bus. Every
  // group keeps the time clear of the entries from 30,000 ns on, and window B is only placed
  // in the round's cycle and the next, whose entries the round runs through.
  function void round_groups(int round, ref hg_set_group_t groups[$], output bit dense);
    int high = int'((64'h1_0000_0000 + 64'(BurstCycleNs) - 1) / 64'(BurstCycleNs)) + 10;
    groups.delete();
    dense = round == 8 || round == 9 || round == 11;
    case (round)
      0: begin
        groups.push_back(group(4, 40, 1, 20400, 250, 0, 0, 400));
        groups.push_back(group(4, 40, 0, 44000, 300, 0, 0, 400));
        groups.push_back(group(4, 40, -4, 45000, 0, 0, 0, 400));
        groups.push_back(group(4, 40, 0, 21200, -200, 0, 0, 400));
        groups.push_back(group(4, 40, 0, 49760, 0, 0, 1, 400));
        groups.push_back(group(1, 0, 0, 20100, 0, 0, 0, 0));
      end
      1: begin
        groups.push_back(group(1, 0, 0, 20300, 0, 0, 0, 600));
        groups.push_back(group(1, 0, 0, 17000, 0, 0, 0, 600));
        groups.push_back(group(1, 0, 0, 21000, 0, 0, 0, 600));
        groups.push_back(group(1, 0, 0, 23500, 0, 0, 0, 600));
        groups.push_back(group(1, 0, 1, 20500, 0, 0, 0, 600));
        groups.push_back(group(1, 0, 0, 16500, 0, 0, 0, 600));
        groups.push_back(group(1, 0, 0, 49700, 0, 0, 0, 600));
        groups.push_back(group(1, 0, 0, 20200, 0, 0, 0, 0));
      end
      2: begin
        groups.push_back(group(3, 150, 0, 20300, 0, 400, 1, 150));
        groups.push_back(group(3, 150, 0, 24000, 0, -1000, 1, 150));
        groups.push_back(group(3, 150, 1, 20500, 0, 300, 1, 150));
        groups.push_back(group(3, 150, -4, 45000, 0, 0, 1, 150));
        groups.push_back(group(3, 150, 0, 21000, 0, -600, 1, 150));
        groups.push_back(group(1, 0, 0, 20150, 0, 0, 0, 0));
      end
      3: begin
        groups.push_back(group(24, 0, 0, 20300, 0, 0, 0, 400));
        groups.push_back(group(24, 0, 1, 21300, 0, 0, 0, 400));
        groups.push_back(group(24, 0, high, 45000, 0, 0, 0, 400));
        groups.push_back(group(24, 0, 0, 21000, 0, 0, 0, 400));
        groups.push_back(group(1, 0, 0, 20200, 0, 0, 0, 0));
      end
      4: begin
        groups.push_back(group(8, 60, 0, 20100, 0, 900, 1, 400));
        groups.push_back(group(8, 60, 0, 24000, 0, -7000, 1, 400));
        groups.push_back(group(8, 60, 1, 20200, 0, 1000, 1, 400));
        groups.push_back(group(8, 60, 0, 49650, 0, 0, 1, 400));
        groups.push_back(group(1, 0, 0, 20250, 0, 0, 0, 0));
      end
      5: begin
        groups.push_back(group(4, 40, 0, 49700, 0, 0, 1, 400));
        groups.push_back(group(4, 40, 1, 21500, -300, 0, 0, 400));
        groups.push_back(group(4, 40, 0, 19000, 200, 0, 0, 400));
        groups.push_back(group(4, 40, 0, 20600, 300, 0, 0, 400));
        groups.push_back(group(4, 60, high, 45000, 0, 0, 0, 400));
        groups.push_back(group(1, 0, 0, 21500, 0, 0, 0, 0));
      end
      6: begin
        groups.push_back(group(1, 0, 0, 21800, 0, 0, 0, 600));
        groups.push_back(group(1, 0, 0, 19900, 0, 0, 0, 600));
        groups.push_back(group(1, 0, 1, 21000, 0, 0, 0, 600));
        groups.push_back(group(1, 0, 0, 49650, 0, 0, 0, 600));
        groups.push_back(group(1, 0, -4, 44000, 0, 0, 0, 600));
        groups.push_back(group(1, 0, 0, 20800, 0, 0, 0, 600));
        groups.push_back(group(1, 0, 0, 20050, 0, 0, 0, 0));
      end
      7: begin
        groups.push_back(group(3, 150, 0, 49700, 0, 0, 1, 150));
        groups.push_back(group(3, 150, 0, 21500, 0, -800, 1, 150));
        groups.push_back(group(3, 150, 0, 26000, 0, -1000, 1, 150));
        groups.push_back(group(3, 150, 1, 21200, 0, -500, 1, 150));
        groups.push_back(group(1, 0, 0, 20300, 0, 0, 0, 0));
      end
      8: groups.push_back(group(300, 0, 0, 21500, 0, 0, 0, 0));

      // one long group, which keeps the position invalid until its last set
      9, 10: groups.push_back(group(37, 44, 0, 18800, 0, 0, 1, 0));
      11: groups.push_back(group(20, 44, 0, 19400, 0, 0, 1, 0));
      default: tb_error($sformatf("no round %0d", round));
    endcase
  endfunction

  // the HI write gaps of a burst of groups, in core cycles, and the value of each set
  function void plan_groups(longint cycle, hg_set_group_t groups[$], ref int gaps[$],
                            ref longint unsigned values[$]);
    longint unsigned length = tt_cases.tt.cycle_len;
    int gap = 0;
    gaps.delete();
    values.delete();
    foreach (groups[g]) begin
      int spacing = groups[g].spacing > 0 ? groups[g].spacing : spacing_min;
      longint first = (cycle + longint'(groups[g].cycle)) * longint'(length)
          + longint'(groups[g].offset);
      for (int k = 0; k < groups[g].sets; k++) begin
        longint value = first + longint'(groups[g].step) * k;
        if (k % 2 == 1) value += longint'(groups[g].swing);
        if (groups[g].follow) value += longint'($floor(real'(k * spacing) * incr_ns()));
        gaps.push_back(k == 0 ? gap : spacing);
        values.push_back(64'(value));
      end
      gap = groups[g].gap;
    end
    gaps[0] = 0;
  endfunction

  // BE frames of 60 bytes with 5-byte gaps behind the TT frames placed by division
  function void dense_load(bit on);
    foreach (burst_feeds[port]) begin
      burst_feeds[port].be_min = 60;
      burst_feeds[port].be_max = on ? 60 : 200;
      env.drivers[port].shortest_gaps = on;
    end
  endfunction

  // a frame of window C where every timeline admits it there, else one of window B
  function void place_either(int source, realtime due, string what);
    int window = streams_c > 0 && judge_spread(due, 2, 1'b0) >= 0 ? 2 : 1;
    place(source, window, due, what, InsideReserveNs);
  endfunction

  // One round in cluster cycle c: a burst of groups of TIME_SET_HI writes from 6,000 ns into
  // the cycle, TT frames from every port after each set, and the cycles c and c + 1 run
  // through their entries.
  task inside_round(longint cycle, int round, output longint next_cycle);
    longint unsigned length = tt_cases.tt.cycle_len;
    real base = real'(cycle) * real'(length);
    hg_set_group_t groups[$];
    int gaps[$];
    longint unsigned values[$];
    bit [15:0] addresses[$];
    bit [31:0] words[$];
    longint cycles[$];
    longint effects[$];
    longint unsigned target;
    int first_placed = placed.size();
    bit dense;
    new_round();
    round_groups(round, groups, dense);
    tt_cases.wait_ns(base + 1000.0);
    tb_info($sformatf("round %0d in cycle %0d: %0d groups of sets", round, cycle, groups.size()));
    dense_load(dense);
    be_load(1'b1);
    plan_groups(cycle, groups, gaps, values);
    plan_burst(clock.cycle_reaching(64'(longint'(base + 6000.0))), gaps, values, addresses, words,
               cycles, effects);
    add_timelines(effects, values);

    // each port in turn a little later after each set
    place_all(1, at_ns(base + 5300.0), 23.0, "just before the burst");
    foreach (effects[i]) begin
      realtime rising = edge_at(effects[i]);
      realtime interval = i + 1 < effects.size() ? edge_at(effects[i+1]) - rising : 2000000.0;
      for (int k = 0; k < MacPorts; k++) begin
        realtime due = rising + 10000.0 + real'(k) * interval / 8.0
            + real'((13 * i + 5 * k) % 7) * 1000.0;
        place_either((i + k) % MacPorts, due,
                     i + 1 < effects.size() ? "after a set inside the burst" : "after the last set");
      end
    end

    tt_cases.wait_ns(base + 4500.0);
    write_burst(addresses, words, cycles, effects, values);

    target = values[$];
    tt_cases.wait_ns(real'(target) + 300.0);
    tt_cases.tt.seek(real'(target) + 150.0);
    tt_cases.wait_ns(real'(target) + 3000.0);
    be_load(1'b0);
    tt_cases.wait_ns(real'(cycle + 1) * real'(length) + 35000.0);
    round_losses(round, first_placed);
    rounds_run++;
    next_cycle = cycle + 2;
  endtask

  // the receive drops of a round by port, and its admitted TT frames that have not left
  task round_losses(int round, int first_placed);
    int reasons[2] = '{ReasonTruncated, ReasonRxDropped};
    string text = "";
    for (int i = first_placed; i < placed.size(); i++) begin
      hg_expect outcome = null;
      if (placed[i].cycle < 0) continue;
      foreach (env.model.expects[k]) if (env.model.expects[k].frame == placed[i].frame) outcome = env.model.expects[k];
      if (outcome != null && outcome.delivered != 0) continue;
      text = {text, $sformatf(", port %0d %.0f ns", outcome == null ? -1 : outcome.ingress,
                              (placed[i].frame.start_time - burst_first) / 1000.0)};
    end
    if (text != "")
      tb_info($sformatf("round %0d: admitted TT frames not sent, by port and start after the first set%s",
                        round, text));
    for (int port = 0; port < MacPorts; port++) begin
      longint dropped[2];
      foreach (reasons[r]) begin
        hg_counter_t counter;
        env.api.read_counter(0, 16 * port + reasons[r], counter);
        dropped[r] = longint'(counter.frames);
      end
      if (dropped != dropped_before[port])
        tb_info($sformatf("round %0d: port %0d counted TRUNCATED %0d and RX_DROPPED %0d more", round,
                          port, dropped[0] - dropped_before[port][0],
                          dropped[1] - dropped_before[port][1]));
      dropped_before[port] = dropped;
    end
  endtask

  task run_inside_burst(int rounds[$]);
    int streams[$];
    longint receive_errors;
    string receive_text;
    longint cycle;
    first_stream = InsideFirstStream;
    streams_b = InsideStreamsB;
    streams_c = InsideStreamsC;
    begin_rounds(1'b0, streams, cycle);
    foreach (rounds[i]) inside_round(cycle, rounds[i], cycle);
    end_rounds(streams, cycle, receive_errors, receive_text);
    tests.results = $sformatf(
        {
          "%0d rounds, %0d TIME_SET_HI writes (back to back %0d cycles apart, longest burst ",
          "%.0f ns), STATUS.CYCLE_VALID low about %0d core cycles after one set; %0d TT frames ",
          "from the links, %0d of them starting inside a burst, %0d placements left out where ",
          "the timeline decides; inside a burst %0d admitted (%0d of them in window C at the ",
          "end of the cycle) and %0d of them sent by the entries of their admission cycle, %0d ",
          "counted as TT_WINDOW; in the timeline before the burst %0d of them would get ",
          "another verdict, in that of the first set past the bounds %0d, and %0d of window C ",
          "would be placed from the next cycle if the position became valid 80 core cycles ",
          "after their last set; all frames %0d sent, %0d TT_WINDOW; BE frames offered ",
          "%0d; receive errors on the links %0d (%s), frames the model did not expect %0d; worst ",
          "start error (frames early/late ns) %s"
        },
        rounds_run,
        set_writes,
        spacing_min,
        round_span_max,
        valid_low,
        placed.size(),
        inside_placed,
        skipped,
        inside_admitted,
        late_admitted,
        inside_sent,
        inside_window,
        apart_before,
        apart_after,
        late_borrowed,
        tt_cases.tt.launched.sum(),
        env.model.count_final(ReasonTtWindow),
        be_offered(),
        receive_errors,
        receive_text,
        env.model.unexpected,
        tt_cases.tt.accuracy_text()
    );
  endtask

  // receive errors of the MAC ports, which must all read zero
  task check_receive(output longint errors, output string text);
    int reasons[6] = '{ReasonFcs, ReasonRunt, ReasonOversize, ReasonCode, ReasonTruncated,
                       ReasonRxDropped};
    string names[6] = '{"FCS", "RUNT", "OVERSIZE", "CODE", "TRUNCATED", "RX_DROPPED"};
    errors = 0;
    text = "";
    foreach (reasons[r]) begin
      longint total = 0;
      for (int port = 0; port < MacPorts; port++) begin
        hg_counter_t counter;
        env.api.read_counter(0, 16 * port + reasons[r], counter);
        total += longint'(counter.frames);
        if (counter.frames != 0)
          tb_error($sformatf("port %0d: %0d frames counted as %s", port, counter.frames, names[r]));
      end
      errors += total;
      if (r > 0) text = {text, ", "};
      text = {text, $sformatf("%s %0d", names[r], total)};
    end
  endtask

  function int be_offered();
    int count = 0;
    foreach (burst_feeds[port]) count += burst_feeds[port].be_sent;
    return count;
  endfunction

  // each frame against the timelines of its actual arrival, and the model's verdict
  function void check_placed();
    foreach (placed[i]) begin
      hg_placed_t entry = placed[i];
      hg_expect outcome = null;
      realtime at;
      longint verdict;
      int expected;
      bit host = entry.frame.host_aim >= 0;
      if (host ? entry.frame.host_cycle < 0 : entry.frame.start_time == 0.0) begin
        tb_error($sformatf("%s: %s never started", entry.what, entry.frame.describe()));
        continue;
      end
      at = host ? edge_at(entry.frame.host_cycle + 1) : entry.frame.start_time;
      verdict = judge(at, entry.window);
      if (verdict == -2) begin
        tb_error($sformatf("%s: %s arrived at %.1f ns where the timeline decides its verdict",
                           entry.what, entry.frame.describe(), ns_before(at)));
        continue;
      end
      if (verdict != entry.cycle)
        tb_error($sformatf("%s: %s placed for %0d, arrival gives %0d", entry.what,
                           entry.frame.describe(), entry.cycle, verdict));
      foreach (env.model.expects[k]) if (env.model.expects[k].frame == entry.frame) outcome = env.model.expects[k];
      if (outcome == null) begin
        tb_error($sformatf("%s: the model never saw %s", entry.what, entry.frame.describe()));
        continue;
      end
      expected = verdict < 0 ? ReasonTtWindow : ReasonForwarded;
      if (verdict < 0) judged_outside++;
      else judged_inside++;
      if (entry.in_burst && verdict >= 0) inside_admitted++;
      if (entry.in_burst && verdict >= 0 && entry.window == 2) late_admitted++;
      if (entry.in_burst) count_apart(entry, at, verdict);
      if (entry.in_burst && verdict >= 0 && outcome.delivered != 0) inside_sent++;
      if (entry.in_burst && outcome.final_reason == ReasonTtWindow) inside_window++;
      if (!outcome.allowed[expected])
        tb_error($sformatf("%s: the model allows 0x%04x for %s, placed for reason %0d", entry.what,
                           outcome.allowed, entry.frame.describe(), expected));
    end
  endfunction

  function void count_apart(hg_placed_t entry, realtime at, longint verdict);
    longint unsigned length = tt_cases.tt.cycle_len;
    int lines[$];
    realtime valid_at;
    longint earlier;
    longint later = verdict;
    lines_of(at, lines);
    earlier = verdict_at(ns_in(entry.prior, at), entry.window, length);
    if (lines[$] + 1 < timelines.size())
      later = verdict_at(ns_in(lines[$] + 1, at), entry.window, length);
    if (earlier != verdict && earlier != -2) apart_before++;
    if (later != verdict && later != -2) apart_after++;
    valid_at = edge_at(timelines[lines[$]].cycle + SetValidCycles);
    if (entry.window == 2 && verdict >= 0
        && longint'($floor(ns_in(lines[$], valid_at) / real'(length))) > verdict)
      late_borrowed++;
  endfunction

  // bank_after_set

  // a frame and the outcome that the bank rules give it
  function void bank_frame(int source, int stream, real at_ns, int reason, bit [8:0] mask,
                           string what);
    hg_frame frame = env.make_frame(stream_mac(stream), source, 100);
    hg_bank_plan_t entry;
    if (source == HostPort) begin
      frame.host_aim = clock.cycle_reaching(64'(longint'(at_ns))) - 1;
      env.host_driver.send(frame);
    end else tt_cases.send_tt_at(source, frame, at_ns);
    entry.frame = frame;
    entry.reason = reason;
    entry.mask = mask;
    entry.what = what;
    bank_plans.push_back(entry);
  endfunction

  // a BE stream of class BE0 with a port mask of its own in each bank
  task banked_be(int stream, bit [8:0] mask_0, bit [8:0] mask_1, ref int streams[$]);
    hg_stream_rec_t record = '{default: 0};
    int code;
    record.valid = 1'b1;
    record.max_len = 9216;
    for (int bank = 0; bank < 2; bank++) begin
      record.port_mask = bank == 0 ? mask_0 : mask_1;
      env.api.write_stream(bank, stream, record, code);
      if (code != TblOk) tb_error($sformatf("STREAM_WRITE %0d bank %0d: status %0d", stream, bank, code));
    end
    env.api.insert_key(stream_mac(stream), 12'd1, stream, code);
    if (code != TblOk) tb_error($sformatf("INSERT stream %0d: status %0d", stream, code));
    streams.push_back(stream);
  endtask

  // the core cycle from which since no longer holds the boundary cycle
  function longint release_cycle(longint boundary);
    return clock.cycle_reaching(64'(boundary) * tt_cases.tt.cycle_len) + BankFlipSeen + BankSinceHold;
  endfunction

  // the model takes the active bank for every cycle from the end of the retire interval on
  task follow_release(int index, longint cycle);
    fork
      begin
        realtime rising = edge_at(cycle);
        #(rising - $realtime);
        tt_cases.tt.release_since(index, env.model.ns_at($realtime));
      end
    join_none
  endtask

  // a commit of the shadow bank at a boundary two cycles on, returned with the cycle that ends its retire interval
  task commit_next(hg_reconfig_api api, int index, output longint boundary, output longint since_end);
    boundary = tt_cases.tt.cycle_of(env.model.ns_at($realtime)) + 2;
    api.expect_commit(boundary, SchedResultArmed, $sformatf("commit %0d", index));
    tt_cases.tt.activations.push_back(boundary);
    since_end = release_cycle(boundary);
    follow_release(index, since_end);
  endtask

  // every frame's outcome in the model must be the one that the bank rules give
  function void check_banks(ref int discriminating);
    foreach (bank_plans[i]) begin
      hg_bank_plan_t entry = bank_plans[i];
      hg_expect outcome = null;
      foreach (env.model.expects[k]) if (env.model.expects[k].frame == entry.frame) outcome = env.model.expects[k];
      if (outcome == null) begin
        tb_error($sformatf("%s: the model never saw %s", entry.what, entry.frame.describe()));
        continue;
      end
      if (!outcome.allowed[entry.reason]
          || (entry.reason == ReasonForwarded && outcome.mask != entry.mask))
        tb_error($sformatf("%s: the model allows 0x%04x to ports 0x%03x, the bank rules give reason %0d to 0x%03x",
                           entry.what, outcome.allowed, outcome.mask, entry.reason, entry.mask));
      discriminating++;
    end
  endfunction

  // Two commits, each followed within the retire interval by a move of the time base to a
  // cycle before its boundary: a TIME_SET two cycles back after the first and a CYCLE_LEN
  // write that puts the time one cycle back after the second. Frames arrive before and
  // after the end of the retire interval and take the retired bank before it and the active
  // bank after it. The streams route, or place the TT window, differently in the two banks.
  task run_bank_after_set();
    hg_reconfig_api api;
    int streams[$];
    int e0 = BankBeFirst;
    int e1 = BankBeFirst + 1;
    int e2 = BankBeFirst + 2;
    int ta = BankTtFirst;
    int tb = BankTtFirst + 1;
    int ta2 = BankTtFirst + 2;
    int tb2 = BankTtFirst + 3;
    bit [8:0] tt_mask = 9'(1 << BankTtEgress);
    int checked = 0;
    longint cycle;
    longint boundary;
    longint since_end;
    longint unsigned length = BankCycleNs;
    longint unsigned moved_length;
    real base;
    real since_end_ns;
    real change_ns;
    tt_cases = new(tests);
    api = new(env, tt_cases.sched);
    tt_cases.setup(BankCycleNs);
    clock.measure_delays();
    clock.calibrate();
    mark_edges();
    env.model.exact_clock = clock;

    // E0 from port 0 to port 4 or 5, E1 from port 1 to the host or port 6, E2 from the host to
    // port 7 or 4; TA and TA2 open at 2,000 ns in bank 0 and 8,000 ns in bank 1, TB and TB2
    // at 8,000 and 19,000 ns, every TT entry at the same offset in both banks
    banked_be(e0, 9'h010, 9'h020, streams);
    banked_be(e1, 9'h100, 9'h040, streams);
    banked_be(e2, 9'h080, 9'h010, streams);
    for (int bank = 0; bank < 2; bank++) begin
      tt_cases.sched.add_tt_stream(bank, ta, tt_mask, BurstMaxLen, bank ? 8000 : 2000,
                                   bank ? 9500 : 5000, stream_mac(ta));
      tt_cases.sched.add_tt_stream(bank, tb, tt_mask, BurstMaxLen, bank ? 19000 : 8000,
                                   bank ? 20500 : 9500, stream_mac(tb));
      tt_cases.sched.add_tt_stream(bank, ta2, tt_mask, BurstMaxLen, bank ? 8000 : 2000,
                                   bank ? 9500 : 5000, stream_mac(ta2));
      tt_cases.sched.add_tt_stream(bank, tb2, tt_mask, BurstMaxLen, bank ? 19000 : 8000,
                                   bank ? 20500 : 9500, stream_mac(tb2));
      for (int k = 0; k < 4; k++)
        tt_cases.tt.tables[bank][BankTtEgress].push_back('{offset: 22000 + 400 * k,
                                                           stream: BankTtFirst + k, next_cycle: 1'b0});
      tt_cases.sched.load_tables(bank);
    end
    streams = '{e0, e1, e2, ta, tb, ta2, tb2};
    tt_cases.sched.validate_and_compare(0);
    cycle = tt_cases.tt.cycle_of(env.model.ns_at($realtime)) + 2;
    tt_cases.sched.start(0, real'(cycle) * real'(length) + 1000.0);
    tt_cases.sched.validate_and_compare(1);

    // first commit, to bank 1, then a set from 1,500 ns into the boundary cycle back to 1,200 ns
    // into the cycle two before it
    commit_next(api, 0, boundary, since_end);
    base = real'(boundary - 1) * real'(length);
    bank_frame(0, e0, base + 10000.0, ReasonForwarded, 9'h010, "E0 in the cycle before the boundary");
    bank_frame(BankTtSource, ta, base + 3000.0, ReasonForwarded, tt_mask,
               "TA in the cycle before the boundary");
    bank_frame(0, e0, base + 25300.0, ReasonForwarded, 9'h020, "E0 in the boundary cycle");
    tt_cases.wait_ns(base + 25000.0 + 1000.0);
    tt_cases.tt.advance_all(env.model.ns_at($realtime));
    set_time_at(64'(boundary - 2) * length + 1200, clock.cycle_reaching(64'(boundary) * length + 1500),
                "set back two cycles after the first activation");
    tt_cases.tt.seek(real'(boundary - 2) * real'(length) + 1400.0);
    wait_cycle_valid("set after the first activation");
    base = real'(boundary - 2) * real'(length);
    since_end_ns = env.model.ns_at(edge_at(since_end));
    if (since_end_ns - base < 12000.0 || since_end_ns - base > 18000.0)
      tb_error($sformatf("the retire interval ends %.0f ns into the cycle after the set", since_end_ns - base));
    bank_frame(0, e0, base + 2000.0, ReasonForwarded, 9'h010, "E0 two cycles back, retire interval");
    bank_frame(HostPort, e2, base + 3000.0, ReasonForwarded, 9'h080, "E2 two cycles back, retire interval");
    bank_frame(BankTtSource, ta, base + 3500.0, ReasonForwarded, tt_mask,
               "TA in the bank 0 window, retire interval");
    bank_frame(1, e1, base + 5000.0, ReasonForwarded, 9'h100, "E1 two cycles back, retire interval");
    bank_frame(0, e0, base + 6000.0, ReasonForwarded, 9'h010, "E0 two cycles back, retire interval");
    bank_frame(BankTtSource, ta2, base + 8800.0, ReasonTtWindow, 9'h000,
               "TA2 in the bank 1 window only, retire interval");
    bank_frame(BankTtSource, tb, base + 9200.0, ReasonForwarded, tt_mask,
               "TB in the bank 0 window, retire interval");
    bank_frame(0, e0, since_end_ns - 1500.0, ReasonForwarded, 9'h010, "E0 1.5 us before the end of the retire interval");
    bank_frame(HostPort, e2, since_end_ns - 1200.0, ReasonForwarded, 9'h080, "E2 1.2 us before the end of the retire interval");
    bank_frame(0, e0, since_end_ns + 1200.0, ReasonForwarded, 9'h020, "E0 1.2 us after the end of the retire interval");
    bank_frame(HostPort, e2, since_end_ns + 1500.0, ReasonForwarded, 9'h010, "E2 1.5 us after the end of the retire interval");
    bank_frame(1, e1, since_end_ns + 1800.0, ReasonForwarded, 9'h040, "E1 1.8 us after the end of the retire interval");
    bank_frame(BankTtSource, tb2, base + 19800.0, ReasonForwarded, tt_mask,
               "TB2 in the bank 1 window after the end of the retire interval");
    base += real'(length);
    bank_frame(0, e0, base + 3000.0, ReasonForwarded, 9'h020, "E0 one cycle back after the end of the retire interval");
    bank_frame(BankTtSource, ta, base + 8500.0, ReasonForwarded, tt_mask,
               "TA in the bank 1 window one cycle back");
    bank_frame(BankTtSource, tb, base + 9000.0, ReasonTtWindow, 9'h000,
               "TB in the bank 0 window one cycle back");
    tt_cases.wait_ns(base + real'(length) + 3000.0);
    api.expect_result(SchedResultActivated, "first commit");

    // second commit, back to bank 0, then a cycle length that puts the time from 1,500 ns into
    // the boundary cycle to about 1,200 ns into the cycle before it
    tt_cases.sched.validate_and_compare(0);
    commit_next(api, 1, boundary, since_end);
    tt_cases.wait_ns(real'(boundary) * real'(length) + 1500.0);
    tt_cases.tt.advance_all(env.model.ns_at($realtime));
    change_ns = env.model.ns_at($realtime) + 200.0;
    moved_length = (64'(longint'(change_ns)) - 1200) / 64'(boundary - 1);
    tt_cases.sched.set_cycle_len(moved_length);
    tt_cases.tt.seek(env.model.ns_at($realtime) + 250.0);
    wait_cycle_valid("cycle length change after the second activation");
    if (tt_cases.tt.cycle_of(env.model.ns_at($realtime)) != boundary - 1)
      tb_error($sformatf("cycle %0d after the length change to %0d ns, expected %0d",
                         tt_cases.tt.cycle_of(env.model.ns_at($realtime)), moved_length, boundary - 1));
    base = real'(boundary - 1) * real'(moved_length);
    since_end_ns = env.model.ns_at(edge_at(since_end));
    bank_frame(0, e0, base + 3000.0, ReasonForwarded, 9'h020, "E0 one cycle back, retire interval");
    bank_frame(BankTtSource, ta2, base + 3500.0, ReasonTtWindow, 9'h000,
               "TA2 in the bank 0 window only, retire interval");
    bank_frame(HostPort, e2, base + 5000.0, ReasonForwarded, 9'h010, "E2 one cycle back, retire interval");
    bank_frame(BankTtSource, ta, base + 8700.0, ReasonForwarded, tt_mask,
               "TA in the bank 1 window, retire interval");
    bank_frame(0, e0, base + 9000.0, ReasonForwarded, 9'h020, "E0 one cycle back, retire interval");
    bank_frame(BankTtSource, tb, base + 9200.0, ReasonTtWindow, 9'h000,
               "TB in the bank 0 window only, retire interval");
    bank_frame(1, e1, since_end_ns - 1300.0, ReasonForwarded, 9'h040, "E1 1.3 us before the end of the retire interval");
    bank_frame(1, e1, since_end_ns + 1300.0, ReasonForwarded, 9'h100, "E1 1.3 us after the end of the retire interval");
    bank_frame(0, e0, since_end_ns + 1600.0, ReasonForwarded, 9'h010, "E0 1.6 us after the end of the retire interval");
    bank_frame(BankTtSource, tb2, base + 19600.0, ReasonTtWindow, 9'h000,
               "TB2 in the bank 1 window only, after the end of the retire interval");
    base += real'(moved_length);
    bank_frame(0, e0, base + 2000.0, ReasonForwarded, 9'h010, "E0 in the boundary cycle");
    bank_frame(BankTtSource, ta, base + 3000.0, ReasonForwarded, tt_mask,
               "TA in the bank 0 window in the boundary cycle");
    tt_cases.wait_ns(base + 26000.0);
    api.expect_result(SchedResultActivated, "second commit");

    tt_cases.sched.stop(base + 26500.0);
    tt_cases.stop_feeds();
    tt_cases.finish(streams);
    tests.check_link_errors();
    check_banks(checked);
    if (tt_cases.tt.launched.sum() != admitted_expected() || late_frames() != 0)
      tb_error($sformatf("%0d TT frames sent and %0d counted as TT_LATE, %0d admitted by the model",
                         tt_cases.tt.launched.sum(), late_frames(), admitted_expected()));
    tests.results = $sformatf(
        {
          "%0d frames against the bank rules after a TIME_SET two cycles back and a CYCLE_LEN ",
          "write to %0d ns one cycle back, each 1.5 us after an activation; TT frames sent %0d, ",
          "counted as TT_WINDOW %0d; worst start error (frames early/late ns) %s"
        },
        checked,
        moved_length,
        tt_cases.tt.launched.sum(),
        env.model.count_final(ReasonTtWindow),
        tt_cases.tt.accuracy_text()
    );
  endtask
endclass
