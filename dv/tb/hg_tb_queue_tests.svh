class hg_queue_tests;
  hg_tests          tests;
  hg_env            env;

  // port 7 figures of class_wait_drr
  int unsigned      waits_checked;
  realtime          longest_wait;
  realtime          least_margin                = 1.0e12;
  int unsigned      wait_violations;
  int unsigned      next_after_wire;
  int unsigned      behind_taken;
  int unsigned      close_behind;
  realtime          widest_gap;

  // RC0 frames aimed at the empty entries of port 2, by frame id, and what they did
  real              aimed[int];
  int unsigned      left_ahead;
  int unsigned      held;
  realtime          earliest_held               = 1.0e12;
  realtime          latest_held;
  int unsigned      held_early;

  // BE1 and BE0 departures of port 7 in order, per queue lengths, and the turn of each in a replay
  int               drr_order[$];
  int               drr_lengths[2][$];
  int               drr_turn_of[$];

  function new(hg_tests owner);
    tests = owner;
    env   = owner.env;
  endfunction

  task run(string name);
    case (name)
      "tt_multicast_slot": run_multicast_slot();
      "class_wait_drr": run_wait_drr();
      default: tb_error($sformatf("unknown queue test %s", name));
    endcase
  endtask

  // TT slots full on some ports of a multicast stream

  task check_tt_counters(hg_tt_tests dispatch, int ports[$], string when);
    hg_counter_t counter;
    dispatch.tt.advance_all(dispatch.sched.now_ns());
    foreach (ports[i]) begin
      int port = ports[i];
      env.api.read_counter(1, EgressKinds * port + KindTtLate, counter);
      if (counter.frames != dispatch.tt.late[port].frames
          || counter.bytes != dispatch.tt.late[port].bytes)
        tb_error($sformatf(
                 "%s: port %0d TT_LATE %0d frames %0d bytes, expected %0d/%0d",
                 when,
                 port,
                 counter.frames,
                 counter.bytes,
                 dispatch.tt.late[port].frames,
                 dispatch.tt.late[port].bytes
                 ));
      env.api.read_counter(1, EgressKinds * port + KindTtEmpty, counter);
      if (counter.frames != dispatch.tt.empty[port].frames || counter.bytes != 0)
        tb_error($sformatf(
                 "%s: port %0d TT_EMPTY %0d frames %0d bytes, expected %0d/0",
                 when,
                 port,
                 counter.frames,
                 counter.bytes,
                 dispatch.tt.empty[port].frames
                 ));
    end
  endtask

  task check_slot_full(int port, int frames, string when);
    hg_counter_t counter;
    env.api.read_counter(0, 16 * port + ReasonTtSlotFull, counter);
    if (counter.frames != frames)
      tb_error($sformatf(
               "%s: ingress port %0d TT_SLOT_FULL %0d frames, expected %0d",
               when,
               port,
               counter.frames,
               frames
               ));
  endtask

  // An empty entry resolves at its handling, at most 64 ns after T - 256 ns, and P becomes
  // T + E. A frame that can no longer pass the guard is then committed with the launch time
  // S, the later of P and its decision plus the fetch latency, up to 24 ns late. A frame is
  // decided no later than 512 ns after its last byte.
  function void check_held(hg_tt_tests dispatch);
    hg_expect order[$] = env.model.departures[2];
    realtime starts[$] = env.model.departure_starts[2];
    foreach (order[j]) begin
      real entry_ns;
      realtime entry;
      realtime bound;
      realtime decided;
      if (!aimed.exists(order[j].frame.id)) continue;
      entry_ns = aimed[order[j].frame.id];
      entry = dispatch.sim_at(entry_ns);
      if (starts[j] < entry) begin
        left_ahead++;
        continue;
      end
      held++;
      decided = order[j].queued_at + env.model.admission_bound;
      bound = entry + real'(TtLaunchErrorNs) * 1000.0;
      if (decided + 160000.0 > bound) bound = decided + 160000.0;
      bound += 24000.0 + 6400.0;
      if (decided + 160000.0 <= entry + real'(TtLaunchErrorNs) * 1000.0) held_early++;
      if (starts[j] - entry < earliest_held) earliest_held = starts[j] - entry;
      if (starts[j] - entry > latest_held) latest_held = starts[j] - entry;
      // S is T + E or later, and a launch takes the lane that holds S; the image of T in
      // continuous time may be 1 ns off and the model's time 2 ns
      if (starts[j] < entry + (real'(TtLaunchErrorNs) - 3.2 - 1.0 - dispatch.tt.calibration_ns) * 1000.0)
        tb_error($sformatf(
                 "port 2: RC0 frame held at the empty entry at %.1f ns started %.1f ns after it, before T + E",
                 entry_ns,
                 (starts[j] - entry) * 1.0e-3
                 ));
      if (starts[j] > bound)
        tb_error($sformatf(
                 "port 2: RC0 frame queued by %.1f ns held at the empty entry at %.1f ns started %.1f ns after it, bound %.1f ns",
                 (decided - entry) * 1.0e-3,
                 entry_ns,
                 (starts[j] - entry) * 1.0e-3,
                 (bound - entry) * 1.0e-3
                 ));
    end
    if (left_ahead + held != 24)
      tb_error($sformatf("%0d of 24 RC0 frames to port 2 were found", left_ahead + held));
    if (left_ahead == 0 || held_early == 0 || held == held_early)
      tb_error($sformatf(
               "the sweep sent %0d RC0 frames ahead of an empty entry and held %0d, %0d of them queued in time for its launch",
               left_ahead,
               held,
               held_early
               ));
  endfunction

  task run_multicast_slot();
    hg_tt_tests dispatch = new(tests);
    hg_tt_model tt = dispatch.tt;
    int streams[$] = '{610, 611, 612, 613};
    int ports[$] = '{1, 2, 4};
    longint first_cycle;
    real base;
    hg_counter_t counter;
    dispatch.setup(100000);

    // two streams to ports 1, 2 and 4, whose entries on port 2 (both) and port 4 (610 only)
    // fall inside the activation margin of the start
    dispatch.sched.add_tt_stream(0, 610, 9'h016, 1522, 10000, 20000, dispatch.tt_mac(610));
    dispatch.sched.add_tt_stream(0, 611, 9'h016, 1522, 10000, 20000, dispatch.tt_mac(611));
    tt.tables[0][1].push_back('{offset: 60000, stream: 610, next_cycle: 1'b0});
    tt.tables[0][1].push_back('{offset: 62000, stream: 611, next_cycle: 1'b0});
    tt.tables[0][2].push_back('{offset: 30000, stream: 610, next_cycle: 1'b0});
    tt.tables[0][2].push_back('{offset: 32000, stream: 611, next_cycle: 1'b0});
    tt.tables[0][4].push_back('{offset: 36000, stream: 610, next_cycle: 1'b0});
    tt.tables[0][4].push_back('{offset: 82000, stream: 611, next_cycle: 1'b0});

    // BE0 of up to 9,216 bytes at line rate to ports 1 and 4 around their entries, RC0 to port 2
    env.api.add_stream(stream_mac(612), 12'd1, 612, 0, 9'h012);
    env.api.add_stream(stream_mac(613), 12'd1, 613, ClassRc0, 9'h004, 1'b0, 3'd0, 0, 1000000);
    env.model.buffer_may_drop = 1'b1;
    dispatch.sched.load_tables(0);
    dispatch.sched.validate_and_compare(0);
    dispatch.feeds[5].be_mac = stream_mac(612);
    dispatch.feeds[5].be_max = 9212;
    dispatch.feeds[5].be_on  = 1'b1;

    // while stopped, two frames of each stream fill all three slots and a third finds them full
    first_cycle = tt.cycle_of(dispatch.sched.now_ns()) + 2;
    base = dispatch.cycle_start(first_cycle);
    dispatch.send_tt_at(6, env.make_frame(dispatch.tt_mac(610), 6, 200), base + 12000.0);
    dispatch.send_tt_at(6, env.make_frame(dispatch.tt_mac(611), 6, 250), base + 13000.0);
    dispatch.send_tt_at(6, env.make_frame(dispatch.tt_mac(610), 6, 300), base + 14000.0);
    dispatch.send_tt_at(6, env.make_frame(dispatch.tt_mac(611), 6, 350), base + 15000.0);
    dispatch.send_tt_at(6, env.make_frame(dispatch.tt_mac(610), 6, 1514), base + 16000.0);
    dispatch.sched.start(0, base + 25000.0);

    // The entries on ports 1 and 4 send the oldest frame, so the next frame of 610 finds room on
    // port 1 alone and that of 611 on ports 1 and 4, and one more of each finds every slot full.
    // No counter kind is given for a copy that a full slot refuses, so the model counts the
    // frame as forwarded and moves no counter of the full ports.
    base = dispatch.cycle_start(first_cycle + 1);
    dispatch.send_tt_at(6, env.make_frame(dispatch.tt_mac(610), 6, 400), base + 12000.0);
    dispatch.send_tt_at(6, env.make_frame(dispatch.tt_mac(611), 6, 450), base + 13000.0);
    dispatch.send_tt_at(6, env.make_frame(dispatch.tt_mac(610), 6, 500), base + 16000.0);
    dispatch.send_tt_at(6, env.make_frame(dispatch.tt_mac(611), 6, 550), base + 17000.0);
    dispatch.wait_ns(base + 25000.0);
    check_slot_full(6, 3, "ahead of the second cycle's entries");
    check_tt_counters(dispatch, ports, "ahead of the second cycle's entries");
    env.api.read_counter(1, EgressKinds * 2 + KindSent, counter);
    if (counter.frames != 0)
      tb_error($sformatf("port 2 SENT %0d frames before its first handled entry", counter.frames));

    // each entry discards the frames of the first cycle left in its slot
    dispatch.wait_ns(base + 90000.0);
    check_tt_counters(dispatch, ports, "after the second cycle's entries");
    if (tt.late[2].frames != 4 || tt.late[4].frames != 3 || tt.late[1].frames != 2)
      tb_error($sformatf(
               "scenario: the model discards %0d, %0d and %0d frames on ports 1, 2 and 4",
               tt.late[1].frames,
               tt.late[2].frames,
               tt.late[4].frames
               ));

    // one frame of each in the third cycle leaves every port, and the next twelve cycles are empty
    base = dispatch.cycle_start(first_cycle + 2);
    dispatch.send_tt_at(6, env.make_frame(dispatch.tt_mac(610), 6, 600), base + 12000.0);
    dispatch.send_tt_at(6, env.make_frame(dispatch.tt_mac(611), 6, 650), base + 13000.0);

    // RC0 frames to port 2 ending ahead of its empty entries, 1,518 bytes from 2,000 to 900 ns
    // ahead of the first and 64 bytes from 700 to 40 ns ahead of the second
    env.model.record_departures = 1'b1;
    for (int k = 0; k < 24; k++) begin
      int  length = k % 2 == 0 ? 1514 : 60;
      real ahead = k % 2 == 0 ? 2000.0 - 100.0 * real'(k / 2) : 700.0 - 60.0 * real'(k / 2);
      real entry_ns = dispatch.cycle_start(first_cycle + 3 + k / 2) + (k % 2 == 0 ? 30000.0 : 32000.0);
      hg_frame frame = env.make_frame(stream_mac(613), 3, length);
      aimed[frame.id] = entry_ns;
      dispatch.send_tt_at(3, frame, entry_ns - ahead - real'(length + 12) * 0.8);
    end
    base = dispatch.cycle_start(first_cycle + 14);
    dispatch.wait_ns(base + 95000.0);
    check_tt_counters(dispatch, ports, "after the last cycle's entries");
    dispatch.sched.stop(base + 95000.0);
    dispatch.stop_feeds();

    // the drain settles 2 us after the last capture, less than a jumbo frame on the wire, so
    // the BE0 backlog of up to 516 cells is given time to leave first
    #(60000000.0);
    dispatch.finish(streams);
    tests.finish_and_check(streams);
    check_slot_full(6, 3, "at the end");
    check_held(dispatch);
    tests.results = $sformatf(
        {
          "TT_LATE frames on ports 1/2/4 %0d/%0d/%0d, TT_EMPTY %0d/%0d/%0d, TT frames sent %0d/%0d/%0d, ",
          "worst start error %s, guard checked at %0d entries (closest lower-class end %.1f ns ",
          "before an entry), BE0 frames offered %0d; RC0 frames at empty entries: %0d left ahead, ",
          "%0d held (%0d queued in time for T + E), starting %.1f to %.1f ns after the entry"
        },
        tt.late[1].frames,
        tt.late[2].frames,
        tt.late[4].frames,
        tt.empty[1].frames,
        tt.empty[2].frames,
        tt.empty[4].frames,
        tt.launched[1],
        tt.launched[2],
        tt.launched[4],
        tt.accuracy_text(),
        tt.guard_checked,
        tt.closest_end,
        dispatch.feeds[5].be_sent,
        left_ahead,
        held,
        held_early,
        earliest_held * 1.0e-3,
        latest_held * 1.0e-3
    );
  endtask

  // wait of a higher class behind a lower-class frame

  function realtime wire_end(hg_expect outcome, realtime start);
    return start + real'(outcome.out_bytes.size() + 12) * 800.0;
  endfunction

  // The egress port takes a frame only while at most 248 byte times (198.4 ns) of earlier
  // frames remain, and a frame it takes starts within those bytes, the gap and the fetch
  // latency. A frame is queued by 512 ns after its last byte.
  function void check_waits(int port, int first);
    hg_expect order[$] = env.model.departures[port];
    realtime starts[$] = env.model.departure_starts[port];
    realtime backlog = 248.0 * 800.0;
    realtime fetch = 160000.0;
    realtime gap = 12000.0;
    realtime lane = 6400.0;
    for (int j = first + 1; j < order.size(); j++) begin
      int level = tests.priority_level(order[j].queue);
      realtime queued = order[j].queued_at + env.model.admission_bound;
      realtime ahead_end = wire_end(order[j-1], starts[j-1]);
      realtime bound;
      realtime taken_after;
      if (level > 2) continue;
      waits_checked++;
      bound = queued + backlog + gap + fetch;
      if (ahead_end + gap + fetch > bound) bound = ahead_end + gap + fetch;
      bound += lane;
      if (starts[j] - order[j].queued_at > longest_wait) longest_wait = starts[j] - order[j].queued_at;
      if (bound - starts[j] < least_margin) least_margin = bound - starts[j];
      if (starts[j] > bound) begin
        wait_violations++;
        tb_error($sformatf(
                 {
                   "port %0d: class %0d len %0d queued by %.1f ns started at %.1f ns, bound %.1f ns ",
                   "(frame ahead class %0d len %0d ends %.1f ns)"
                 },
                 port,
                 order[j].queue,
                 order[j].out_bytes.size(),
                 queued * 1.0e-3,
                 starts[j] * 1.0e-3,
                 bound * 1.0e-3,
                 order[j-1].queue,
                 order[j-1].out_bytes.size(),
                 ahead_end * 1.0e-3
                 ));
      end

      // taken and fetched before the frame ahead ends, so the gap is at most 15 bytes
      if (queued + fetch <= ahead_end) begin
        close_behind++;
        if (starts[j] > ahead_end + 15.0 * 800.0 + 100.0) begin
          wait_violations++;
          tb_error($sformatf(
                   "port %0d: class %0d queued by %.1f ns started %.1f ns after the end of the frame ahead at %.1f ns",
                   port,
                   order[j].queue,
                   queued * 1.0e-3,
                   (starts[j] - ahead_end) * 1.0e-3,
                   ahead_end * 1.0e-3
                   ));
        end
      end

      // the lower-class frame ahead was taken no earlier than this, so it must not have been
      // taken after the higher one was queued
      if (tests.priority_level(order[j-1].queue) <= level) continue;
      if (starts[j-1] <= order[j].queued_at && order[j].queued_at < ahead_end) begin
        next_after_wire++;
        if (starts[j] - ahead_end > widest_gap) widest_gap = starts[j] - ahead_end;
      end else if (starts[j-1] > order[j].queued_at) begin
        behind_taken++;
      end
      taken_after = starts[j-1] - backlog - gap - fetch - lane;
      if (j >= 2 && wire_end(order[j-2], starts[j-2]) - backlog - lane > taken_after)
        taken_after = wire_end(order[j-2], starts[j-2]) - backlog - lane;
      if (queued < taken_after) begin
        wait_violations++;
        tb_error($sformatf(
                 "port %0d: class %0d len %0d started at %.1f ns ahead of class %0d queued by %.1f ns",
                 port,
                 order[j-1].queue,
                 order[j-1].out_bytes.size(),
                 starts[j-1] * 1.0e-3,
                 order[j].queue,
                 queued * 1.0e-3
                 ));
      end
    end
  endfunction

  task send_at(int port, hg_frame frame, realtime at);
    if (at > $realtime) #(at - $realtime);
    env.drivers[port].send(frame);
  endtask

  task wait_idle();
    env.drain(100000000.0, 3000000.0);
  endtask

  task run_waits();
    int higher[3] = '{632, 633, 634};
    realtime delay;
    realtime origin;

    // one jumbo alone gives the delay from a frame's last byte to its start on port 7
    env.drivers[0].send(env.make_frame(stream_mac(630), 0, 9212));
    wait_idle();
    delay = env.model.departure_starts[7][0] - env.model.departures[7][0].queued_at;

    // A jumbo or a 1,514-byte BE0 frame on the wire with a BE1 frame queued behind it, and a
    // higher frame queued from 3 us before its end to 300 ns after, in steps of 25.6 ns. The
    // BE1 frame is taken about 200 ns before the end.
    for (int i = 0; i < 48; i++) begin
      int length = i < 8 ? 9212 : 1514;
      int source = 1 + i % 3;
      realtime lower_end;
      realtime offset = i < 8 ? -3000000.0 + real'(i) * 400000.0 : -600000.0 + real'(i - 8) * 25600.0;
      origin = $realtime;
      env.drivers[0].send(env.make_frame(stream_mac(630), 0, length));
      env.drivers[0].send(env.make_frame(stream_mac(631), 0, 1514));
      lower_end = origin + real'(length + 12) * 800.0 + delay + real'(length + 12) * 800.0;
      send_at(source, env.make_frame(stream_mac(higher[i%3]), source, i % 5 == 4 ? 1514 : 60),
              lower_end + offset - delay + 160000.0 - 72.0 * 800.0);
      wait_idle();
    end

    // a BE0 and BE1 backlog from port 0 at line rate, higher frames at a period that slides
    // across the lower frames
    origin = $realtime;
    for (int i = 0; i < 36; i++) begin
      int lengths[6] = '{9212, 1514, 60, 1514, 9212, 600};
      env.drivers[0].send(env.make_frame(stream_mac(630 + i % 2), 0, lengths[i%6]));
    end
    for (int i = 0; i < 40; i++) begin
      int source = 1 + i % 3;
      send_at(source, env.make_frame(stream_mac(higher[i%3]), source, i % 4 == 3 ? 1514 : 60),
              origin + 2000000.0 + real'(i) * 2903700.0);
    end
    wait_idle();
    check_waits(7, 1);
    if (next_after_wire == 0 || behind_taken == 0)
      tb_error($sformatf(
               "the sweep put %0d higher frames right behind the lower frame on the wire and %0d behind one started after their end",
               next_after_wire,
               behind_taken
               ));
  endtask

  // deficit round robin of BE1 and BE0 with every frame queued before the first choice

  // replays the specification's deficit round robin from the given first turn, the new quanta
  // taking effect at turn switch_turn, against the observed order of queues; turns ends as the
  // turn of the first mismatch or the number of turns
  function bit drr_replay(int first, int quantum_old[2], int quantum_new[2], int switch_turn,
                          output int matched, output int turns);
    int head[2] = '{0, 0};
    longint deficit[2] = '{0, 0};
    int queue = first;
    int turn = 0;
    matched = 0;
    drr_turn_of.delete();
    while (head[0] < drr_lengths[0].size() || head[1] < drr_lengths[1].size()) begin
      if (head[queue] < drr_lengths[queue].size()) begin
        int quantum = turn >= switch_turn ? quantum_new[queue] : quantum_old[queue];
        if (quantum == 0) quantum = 1518;
        deficit[queue] += quantum;
        while (head[queue] < drr_lengths[queue].size()
               && drr_lengths[queue][head[queue]] <= deficit[queue]) begin
          if (drr_order[matched] != queue) begin
            turns = turn;
            return 1'b0;
          end
          deficit[queue] -= drr_lengths[queue][head[queue]];
          head[queue]++;
          matched++;
          drr_turn_of.push_back(turn);
        end
        if (head[queue] == drr_lengths[queue].size()) deficit[queue] = 0;
      end
      turn++;
      queue = 1 - queue;
    end
    turns = turn;
    return 1'b1;
  endfunction

  // The specification does not say which queue has the first turn or in which core cycle a
  // DRR_QUANTUM write reaches the scheduler, so both first turns and every turn are tried.
  // A turn may use the new quanta only if its first frame starts after the write, and the
  // old ones only if it may have begun within 100 ns of the write.
  function void drr_search(int quantum_old[2], int quantum_new[2], int index[$],
                           hg_expect departures[$], realtime starts[$], realtime written,
                           output int found_first, output int found_turn, output int best_matched);
    found_first  = -1;
    found_turn   = -1;
    best_matched = 0;
    for (int first = 0; first < 2 && found_turn < 0; first++) begin
      for (int switch_turn = 0; found_turn < 0; switch_turn++) begin
        int matched;
        int turns;
        bit timing = 1'b1;
        bit replayed = drr_replay(first, quantum_old, quantum_new, switch_turn, matched, turns);
        if (matched > best_matched) best_matched = matched;
        if (!replayed) begin
          if (turns < switch_turn) break;
          continue;
        end
        foreach (drr_turn_of[k]) begin
          if (drr_turn_of[k] >= switch_turn) begin
            if (starts[index[k]] < written) timing = 1'b0;
            break;
          end
        end
        for (int k = drr_turn_of.size() - 1; k >= 0; k--) begin
          if (drr_turn_of[k] < switch_turn - 1) begin
            realtime taken = wire_end(departures[index[k]-1], starts[index[k]-1]) - 198400.0 - 6400.0;
            if (taken > written + 100000.0) timing = 1'b0;
            break;
          end
        end
        if (timing) begin
          found_turn  = switch_turn;
          found_first = first;
        end
        if (turns < switch_turn) break;
      end
    end
  endfunction

  // lengths that fill about 470 cells, boundary lengths first
  function void fill_source(int port, int stream, int lengths[$], output int bytes,
                            output int frames);
    int cells = 0;
    bytes  = 0;
    frames = 0;
    foreach (lengths[i]) begin
      env.drivers[port].send(env.make_frame(stream_mac(stream), port, lengths[i]));
      cells += (lengths[i] + 63) / 64;
      bytes += lengths[i];
      frames++;
    end
    while (cells < 470) begin
      int length = $urandom_range(11) == 0 ? 9212 : 60 + $urandom_range(1454);
      if (cells + (length + 63) / 64 > 480) length = 60;
      env.drivers[port].send(env.make_frame(stream_mac(stream), port, length));
      cells += (length + 63) / 64;
      bytes += length;
      frames++;
    end
  endfunction

  task run_drr(output string figures);
    int quantum_old[2] = '{300, 1000};
    int quantum_new[2] = '{0, 700};
    int index[$];
    int offered[2] = '{0, 0};
    int bytes;
    int frames;
    int total = 0;
    int found_turn = -1;
    int found_first = -1;
    int best_matched = 0;
    int departed;
    int first_drr = -1;
    int both_until;
    int left[2] = '{0, 0};
    realtime written;
    realtime latest_queued = 0.0;
    hg_expect departures[$];
    realtime starts[$];
    longint unsigned sent[2] = '{0, 0};
    longint unsigned phase_bytes[2][2] = '{default: 0};

    env.bus.write(reg_drr_quantum(7), {16'(quantum_old[1]), 16'(quantum_old[0])});
    env.model.departures[7].delete();
    env.model.departure_starts[7].delete();

    // BE2 from ports 0 to 2 keeps port 7 busy for about 73 us, while ports 3 and 4 queue
    // BE1 and ports 5 and 6 queue BE0 behind it
    for (int port = 0; port < 3; port++)
      for (int i = 0; i < 20; i++) env.drivers[port].send(env.make_frame(stream_mac(635), port, 1514));
    #(3000000.0);
    fill_source(3, 631, '{9212, 1000, 1001, 700, 701, 60, 1514}, bytes, frames);
    offered[1] += bytes;
    total += frames;
    fill_source(4, 631, '{1000, 999, 60, 9212, 701, 1514}, bytes, frames);
    offered[1] += bytes;
    total += frames;
    fill_source(5, 630, '{300, 301, 9212, 299, 60, 1514, 1514}, bytes, frames);
    offered[0] += bytes;
    total += frames;
    fill_source(6, 630, '{301, 300, 60, 1514, 9212}, bytes, frames);
    offered[0] += bytes;
    total += frames;

    // change the quanta once a third of the BE1 and BE0 frames have left
    do begin
      #(200000.0);
      departed = 0;
      for (int j = 0; j < env.model.departures[7].size(); j++)
      if (env.model.departures[7][j].queue <= 1) departed++;
    end while (departed < total / 3);
    env.bus.write(reg_drr_quantum(7), {16'(quantum_new[1]), 16'(quantum_new[0])});
    written = $realtime - 2.0 * env.model.core_period;
    wait_idle();

    departures = env.model.departures[7];
    starts = env.model.departure_starts[7];
    drr_order.delete();
    drr_lengths[0].delete();
    drr_lengths[1].delete();
    foreach (departures[j]) begin
      int queue = departures[j].queue;
      if (queue > 1) begin
        if (first_drr >= 0) tb_error("a BE2 frame left after the first BE1 or BE0 frame");
        continue;
      end
      if (first_drr < 0) first_drr = j;
      if (departures[j].queued_at > latest_queued) latest_queued = departures[j].queued_at;
      drr_order.push_back(queue);
      index.push_back(j);
      drr_lengths[queue].push_back(departures[j].out_bytes.size());
      sent[queue] += departures[j].out_bytes.size();
    end
    if (first_drr < 1) begin
      tb_error("no BE1 or BE0 frame left port 7 behind BE2");
      return;
    end
    if (latest_queued + env.model.admission_bound > starts[first_drr] - 400000.0)
      tb_error($sformatf(
               "setup: a BE1 or BE0 frame was queued at %.1f ns, after the first choice near %.1f ns",
               latest_queued * 1.0e-3,
               starts[first_drr] * 1.0e-3
               ));
    if (sent[0] != longint'(offered[0]) || sent[1] != longint'(offered[1]))
      tb_error($sformatf(
               "BE0 and BE1 sent %0d and %0d bytes of %0d and %0d",
               sent[0],
               sent[1],
               offered[0],
               offered[1]
               ));

    drr_search(quantum_old, quantum_new, index, departures, starts, written, found_first,
               found_turn, best_matched);
    if (found_turn < 0)
      tb_error($sformatf(
               {
                 "deficit round robin: no first turn and quantum change reproduce the order of ",
                 "%0d BE1 and BE0 frames, the longest replay matches %0d departures (next start %.1f ns)"
               },
               drr_order.size(),
               best_matched,
               best_matched < index.size() ? starts[index[best_matched]] * 1.0e-3 : 0.0
               ));

    // the order must tell the quanta apart, so a BE0 quantum 10% off must not reproduce it
    if (found_turn >= 0) begin
      int wrong_first;
      int wrong_turn;
      int wrong_matched;
      int matched;
      int turns;
      int wrong_old[2] = '{330, quantum_old[1]};
      int wrong_new[2] = '{1670, quantum_new[1]};
      drr_search(wrong_old, quantum_new, index, departures, starts, written, wrong_first,
                 wrong_turn, wrong_matched);
      if (wrong_turn >= 0) tb_error("deficit round robin: the order also fits a BE0 quantum of 330");
      drr_search(quantum_old, wrong_new, index, departures, starts, written, wrong_first,
                 wrong_turn, wrong_matched);
      if (wrong_turn >= 0) tb_error("deficit round robin: the order also fits a BE0 quantum of 1,670");
      void'(drr_replay(found_first, quantum_old, quantum_new, found_turn, matched, turns));
      foreach (drr_turn_of[k])
      phase_bytes[drr_turn_of[k] >= found_turn][drr_order[k]] += departures[index[k]].out_bytes.size();
    end

    // departures while both queues still held frames
    foreach (drr_order[k]) left[drr_order[k]]++;
    both_until = drr_order.size();
    foreach (drr_order[k]) begin
      left[drr_order[k]]--;
      if (left[drr_order[k]] == 0) begin
        both_until = k + 1;
        break;
      end
    end
    figures = $sformatf(
        {
          "DRR %0d frames, BE1/BE0 %0d/%0d bytes, quanta %0d/%0d then %0d/%0d, ",
          "first turn BE%0d, new quanta from turn %0d, both backlogged for %0d departures, ",
          "BE1/BE0 bytes %0d/%0d under the first quanta and %0d/%0d under the second"
        },
        drr_order.size(),
        sent[1],
        sent[0],
        quantum_old[1],
        quantum_old[0],
        quantum_new[1],
        quantum_new[0],
        found_first,
        found_turn,
        both_until,
        phase_bytes[0][1],
        phase_bytes[0][0],
        phase_bytes[1][1],
        phase_bytes[1][0]
    );
  endtask

  task run_wait_drr();
    int streams[$] = '{630, 631, 632, 633, 634, 635};
    string figures;
    env.api.add_stream(stream_mac(630), 12'd1, 630, 0, 9'h080);
    env.api.add_stream(stream_mac(631), 12'd1, 631, 1, 9'h080);
    env.api.add_stream(stream_mac(632), 12'd1, 632, ClassRc0, 9'h080, 1'b0, 3'd0, 0, 1000000);
    env.api.add_stream(stream_mac(633), 12'd1, 633, ClassRc1, 9'h080, 1'b0, 3'd0, 0, 1000000);
    env.api.add_stream(stream_mac(634), 12'd1, 634, 5, 9'h080);
    env.api.add_stream(stream_mac(635), 12'd1, 635, 2, 9'h080);
    env.model.record_departures = 1'b1;
    run_waits();
    run_drr(figures);
    tests.finish_and_check(streams);
    tests.results = $sformatf(
        {
          "%0d higher-class frames checked (%0d right behind the lower frame on the wire, at most ",
          "%.1f ns after its end, %0d behind one started later, %0d queued 160 ns before the end ",
          "of the frame ahead), longest wait %.1f ns, least margin %.1f ns, %0d violations; %s"
        },
        waits_checked,
        next_after_wire,
        widest_gap * 1.0e-3,
        behind_taken,
        close_behind,
        longest_wait * 1.0e-3,
        least_margin * 1.0e-3,
        wait_violations,
        figures
    );
  endtask
endclass
