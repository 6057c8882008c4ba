localparam longint unsigned WrapCycleNs = 100000;
localparam longint WrapSetBelowNs = 30000;

class hg_policing_tests;
  typedef struct {
    longint arrival;
    int     stream;
    int     reason;
    string  what;
  } hg_host_shot_t;

  hg_tests        tests;
  hg_env          env;
  hg_tt_tests     cases;
  hg_tt_model     tt;
  hg_tt_api       sched;
  hg_reconfig_api api;
  hg_cycle_clock  clock;

  // every frame whose verdict the stimulus was built for
  hg_frame        planned        [$];
  int             planned_reason [$];
  string          planned_what   [$];
  int unsigned    arrival_checks;

  // host frames of the wrap, sent in arrival order
  hg_host_shot_t  shots          [$];
  int unsigned    position_checks;

  function new(hg_tests owner);
    tests = owner;
    env   = owner.env;
    cases = new(owner);
    tt    = cases.tt;
    sched = cases.sched;
    api   = new(env, sched);
    clock = new(env.bus);
  endfunction

  task run(string name);
    case (name)
      "policing_edges": run_policing_edges();
      "mac_start_in_frame": run_start_in_frame();
      "policing_wrap_short_cut": run_wrap_short_cut();
      default: tb_error($sformatf("unknown policing test %s", name));
    endcase
  endtask

  function void plan(hg_frame frame, int reason, string what);
    planned.push_back(frame);
    planned_reason.push_back(reason);
    planned_what.push_back(what);
  endfunction

  // a host frame whose first beat is offered in the given core cycle
  function hg_frame host_at(int stream, int length, longint cycle, int reason, string what);
    hg_frame frame = env.make_frame(stream_mac(stream), HostPort, length);
    frame.host_aim = cycle;
    env.host_driver.send(frame);
    plan(frame, reason, what);
    return frame;
  endfunction

  function hg_frame link_at(int port, int stream, int length, real at_ns, int reason, string what);
    hg_frame frame = env.make_frame(stream_mac(stream), port, length);
    frame.not_before = cases.sim_at(at_ns);
    env.drivers[port].send(frame);
    plan(frame, reason, what);
    return frame;
  endfunction

  // the arrival of a host frame is the time of the cycle after the transfer of its first beat
  static function longint transfer_for(longint arrival_cycle);
    return arrival_cycle - 1;
  endfunction

  function longint unsigned cycle_ns(longint cycle);
    bit [95:0] value = clock.time_at(cycle);
    return longint'(value >> 32);
  endfunction

  // Once the frame is admitted, with no host frame after it, ARRIVAL of the host port must
  // hold the time of the cycle after the transfer of its first beat.
  task check_host_arrival(hg_frame frame, string what);
    longint unsigned arrival;
    while (frame.host_cycle < 0) @(negedge ctrl_vif.clk_core);
    #(real'(frame.data.size()) * 1000.0 + 2000000.0);
    env.api.read_arrival(HostPort, arrival);
    arrival_checks++;
    if (arrival != cycle_ns(frame.host_aim + 1))
      tb_error($sformatf("%s: ARRIVAL of the host port %0d ns, expected %0d ns of core cycle %0d",
                         what, arrival, cycle_ns(frame.host_aim + 1), frame.host_aim + 1));
  endtask

  function void check_placement();
    foreach (planned[i])
    if (planned[i].host_aim >= 0 && planned[i].host_cycle != planned[i].host_aim)
      tb_error($sformatf("%s: first beat taken in core cycle %0d, aimed at %0d", planned_what[i],
                         planned[i].host_cycle, planned[i].host_aim));
  endfunction

  // the model must reach the verdict that each frame was placed for
  function void check_plan();
    foreach (planned[i]) begin
      hg_expect outcome = null;
      foreach (env.model.expects[k])
      if (env.model.expects[k].frame == planned[i]) outcome = env.model.expects[k];
      if (outcome == null)
        tb_error($sformatf("%s: the model never saw the frame", planned_what[i]));
      else if (outcome.final_reason != planned_reason[i])
        tb_error($sformatf("%s: the model settles on %s, the stimulus is built for %s",
                           planned_what[i], reason_name(outcome.final_reason),
                           reason_name(planned_reason[i])));
    end
  endfunction

  static function string reason_name(int reason);
    hg_reason_e value = hg_reason_e'(reason);
    return value.name();
  endfunction

  function int planned_count(int reason);
    int count = 0;
    foreach (planned_reason[i]) if (planned_reason[i] == reason) count++;
    return count;
  endfunction

  task rc_stream(int stream, int class_code, int unsigned interval, int unsigned jitter,
                 int unsigned max_len = 9216, bit [8:0] mask = 9'h004);
    hg_stream_rec_t record = '{default: 0};
    int code;
    record.valid = 1'b1;
    record.class_code = class_code;
    record.port_mask = mask;
    record.max_len = max_len;
    record.rc_interval = interval;
    record.rc_jitter = jitter;
    env.api.write_stream(0, stream, record, code);
    env.api.insert_key(stream_mac(stream), 12'd1, stream, code);
  endtask

  // Host frames of one RC stream in core cycles after its first. The time base runs free
  // at its reset increment, which makes 23 cycles 40 ns plus 3 x 2^-32 ns, so frames a
  // multiple of 23 cycles apart arrive exactly 40 ns apart, whatever the fraction at the
  // first. One cycle less lands 1 or 2 ns earlier.
  task rc_sequence(int stream, int class_code, int unsigned interval, int unsigned jitter,
                   int offsets[$], bit policed[$]);
    longint base;
    hg_frame last;
    rc_stream(stream, class_code, interval, jitter);
    base = clock.now() + 100;
    foreach (offsets[i])
    last = host_at(stream, 60, base + offsets[i], policed[i] ? ReasonRcPoliced : ReasonForwarded,
                   $sformatf("stream %0d (interval %0d, jitter %0d) frame at %0d ns", stream,
                             interval, jitter, cycle_ns(base + offsets[i]) - cycle_ns(base)));
    check_host_arrival(last, $sformatf("stream %0d, last frame", stream));
  endtask

  task check_rc_edges();
    rc_sequence(340, ClassRc0, 2000, 400, '{0, 920, 2070, 3219, 3243}, '{0, 0, 0, 1, 0});
    rc_sequence(341, ClassRc1, 2001, 400, '{0, 920, 943, 2070, 2093}, '{0, 1, 0, 1, 0});
    rc_sequence(342, ClassRc0, 1600, 0, '{0, 920, 1839, 1863}, '{0, 0, 1, 0});
    rc_sequence(343, ClassRc1, 1000, 1000, '{0, 23, 46, 575, 1127, 1150}, '{0, 0, 1, 0, 1, 0});
    rc_sequence(344, ClassRc0, 520, 2000, '{0, 23, 46, 69, 92, 115, 345}, '{0, 0, 0, 0, 0, 1, 0});
  endtask

  // max_len belongs to TT streams, so an RC frame one byte over it is forwarded, while a
  // frame over 9,216 wire bytes is OVERSIZE and leaves the policer untouched
  task check_rc_lengths();
    longint base;
    real start_ns;
    rc_stream(345, ClassRc0, 0, 0, 200);
    base = clock.now() + 100;
    void'(host_at(345, 196, base, ReasonForwarded, "RC host frame at max_len"));
    void'(host_at(345, 197, base + 2300, ReasonForwarded, "RC host frame one byte over max_len"));
    start_ns = sched.now_ns() + 8000.0;
    void'(link_at(1, 345, 196, start_ns, ReasonForwarded, "RC link frame at max_len"));
    void'(link_at(1, 345, 197, start_ns + 2000.0, ReasonForwarded,
                  "RC link frame one byte over max_len"));

    rc_stream(346, ClassRc1, 20000, 0, 9216, 9'h020);
    start_ns = sched.now_ns() + 8000.0;
    void'(link_at(4, 346, 60, start_ns, ReasonForwarded, "first frame of an idle stream"));
    void'(link_at(4, 346, 9213, start_ns + 20500.0, ReasonOversize, "9,217 wire bytes"));
    void'(link_at(4, 346, 60, start_ns + 30000.0, ReasonForwarded,
                  "frame that conforms only if the oversize frame moved nothing"));
    void'(link_at(4, 346, 9212, start_ns + 50500.0, ReasonForwarded, "9,216 wire bytes"));
    void'(link_at(4, 346, 60, start_ns + 60000.0, ReasonRcPoliced,
                  "frame inside the interval of the 9,216-byte frame"));
    void'(link_at(4, 346, 60, start_ns + 70600.0, ReasonForwarded, "frame after that interval"));
    cases.wait_ns(start_ns + 80000.0);
  endtask

  task be_stream(int stream, int class_code, bit [8:0] mask);
    hg_stream_rec_t record;
    int code;
    env.api.add_stream(stream_mac(stream), 12'd1, stream, class_code, mask);
    record = env.model.streams[0][stream];
    env.api.write_stream(1, stream, record, code);
  endtask

  // Each bank keeps its own bucket, with no refill, through two commits. The host port
  // takes 1,000 bytes in bank 0 and 700 in bank 1, port 6 1,600 and 1,000 bytes.
  task check_be_commits(output longint boundaries[$]);
    longint cycle;
    longint first;
    longint second;
    longint reached;
    hg_frame last;

    be_stream(347, 0, 9'h008);
    be_stream(348, 1, 9'h010);
    be_stream(349, 2, 9'h002);
    env.api.set_be_rate(0, HostPort, 1'b1, 0, 1000);
    env.api.set_be_rate(1, HostPort, 1'b1, 0, 700);
    env.api.set_be_rate(0, 6, 1'b1, 0, 1600);
    env.api.set_be_rate(1, 6, 1'b1, 0, 1000);
    sched.load_tables(0);
    sched.load_tables(1);
    sched.validate_and_compare(0);
    cycle = tt.cycle_of(sched.now_ns()) + 2;
    sched.start(0, cases.cycle_start(cycle) + 3000.0);
    sched.validate_and_compare(1);

    // background traffic into port 1
    cases.feeds[0].be_mac = stream_mac(349);
    cases.feeds[0].be_on  = 1'b1;

    // bank 0 until the first boundary
    void'(host_at(347, 300, clock.now() + 100, ReasonForwarded, "bank 0, 300 of 1,000 bytes"));
    void'(host_at(347, 300, clock.now() + 400, ReasonForwarded, "bank 0, 300 of 700 bytes"));
    first = tt.cycle_of(sched.now_ns()) + 2;
    api.expect_commit(first, SchedResultArmed, "commit to bank 1");
    tt.activations.push_back(first);
    boundaries.push_back(first);
    reached = clock.cycle_reaching(longint'(first) * tt.cycle_len);
    void'(host_at(347, 450, transfer_for(reached - 1), ReasonBeRate,
                  "arrival in the last cycle before the boundary, 450 of 400 bytes left in bank 0"));
    void'(host_at(347, 450, reached + 80, ReasonForwarded,
                  "after the boundary, 450 of 700 bytes in bank 1"));
    void'(host_at(347, 251, reached + 200, ReasonBeRate, "bank 1, 251 of 250 bytes"));
    void'(host_at(347, 250, reached + 400, ReasonForwarded, "bank 1, 250 of 250 bytes"));
    last = host_at(347, 60, reached + 600, ReasonBeRate, "bank 1, empty");
    void'(link_at(6, 348, 1500, cases.cycle_start(first) - 100.0, ReasonForwarded,
                  "port 6, 1,500 bytes arriving 100 ns before the boundary, bank 0"));
    void'(link_at(6, 348, 1000, cases.cycle_start(first) + 2000.0, ReasonForwarded,
                  "port 6, 1,000 of 1,000 bytes in bank 1"));
    void'(link_at(6, 348, 60, cases.cycle_start(first) + 4000.0, ReasonBeRate,
                  "port 6, bank 1 empty"));
    check_host_arrival(last, "after the first boundary");
    cases.wait_ns(cases.cycle_start(first) + 30000.0);
    api.expect_result(SchedResultActivated, "first commit");

    // back to bank 0, whose buckets kept 400 and 100 bytes
    sched.validate_and_compare(0);
    second = tt.cycle_of(sched.now_ns()) + 2;
    api.expect_commit(second, SchedResultArmed, "commit back to bank 0");
    tt.activations.push_back(second);
    boundaries.push_back(second);
    reached = clock.cycle_reaching(longint'(second) * tt.cycle_len);
    void'(host_at(347, 60, reached - 12, ReasonBeRate,
                  "before the second boundary, bank 1 empty"));
    void'(host_at(347, 400, transfer_for(reached), ReasonForwarded,
                  "arrival in the first cycle of the second boundary, 400 bytes kept in bank 0"));
    last = host_at(347, 60, reached + 60, ReasonBeRate, "bank 0 empty again");
    void'(link_at(6, 348, 60, cases.cycle_start(second) - 3000.0, ReasonBeRate,
                  "port 6 before the second boundary, bank 1 empty"));
    void'(link_at(6, 348, 100, cases.cycle_start(second) + 2000.0, ReasonForwarded,
                  "port 6, 100 of 100 bytes kept in bank 0"));
    void'(link_at(6, 348, 60, cases.cycle_start(second) + 4000.0, ReasonBeRate,
                  "port 6, bank 0 empty"));
    check_host_arrival(last, "after the second boundary");
    cases.wait_ns(cases.cycle_start(second) + 30000.0);
    api.expect_result(SchedResultActivated, "second commit");
    sched.stop(cases.cycle_start(second) + 40000.0);
    cases.feeds[0].be_on = 1'b0;
  endtask

  task run_policing_edges();
    longint boundaries[$];
    cases.setup(100000);
    clock.calibrate();
    env.model.exact_clock = clock;

    check_rc_edges();
    check_rc_lengths();
    check_be_commits(boundaries);

    cases.stop_feeds();
    cases.finish('{340, 341, 342, 343, 344, 345, 346, 347, 348, 349});
    check_placement();
    check_plan();
    tests.results = $sformatf(
        {
          "%0d planned frames, %0d policed, %0d refused by the BE buckets, %0d oversize, ",
          "%0d host arrival times read, commits of cycles %0d and %0d"
        },
        planned.size(),
        planned_count(ReasonRcPoliced),
        planned_count(ReasonBeRate),
        planned_count(ReasonOversize),
        arrival_checks,
        boundaries[0],
        boundaries[1]
    );
  endtask

  // A start character inside a frame ends it as CODE with the bytes before it, less four for
  // the FCS. The specification ignores the bytes after it up to the next start, which is
  // read here to include a whole frame that begins with that start character.
  function void cut_frame(int port, int stream, int length, int cut, hg_frame restart, string what);
    hg_frame frame = env.make_frame(stream_mac(stream), port, length);
    frame.code_error_at = cut;
    frame.code_char = 8'hfb;
    frame.force_lane = (port + cut) % 8 < 4 ? 0 : 4;
    if (restart != null) begin
      restart.unseen = 1'b1;
      frame.restart = restart;
    end
    env.drivers[port].send(frame);
    plan(frame, ReasonCode, what);
  endfunction

  function void good_frame(int port, int stream, int length);
    hg_frame frame = env.make_frame(stream_mac(stream), port, length);
    env.drivers[port].send(frame);
    plan(frame, ReasonForwarded, $sformatf("port %0d good frame", port));
  endfunction

  task run_start_in_frame();
    bit [31:0] idle_free;
    bit [31:0] value;
    tests.add_port_streams();
    env.bus.read(RegFreeCells, idle_free);

    for (int port = 0; port < 8; port++) begin
      int stream = 100 + (port + 3) % 8;
      hg_frame restart;
      good_frame(port, stream, 100);

      // a whole frame starts in place of byte 64, 60, 8 and of the terminate
      cut_frame(port, stream, 300, 64, env.make_frame(stream_mac(stream), port, 200),
                $sformatf("port %0d cut after 64 bytes", port));
      good_frame(port, stream, 60);
      cut_frame(port, stream, 500, 60, env.make_frame(stream_mac(stream), port, 1000),
                $sformatf("port %0d cut after 60 bytes", port));
      good_frame(port, stream, 60);
      cut_frame(port, stream, 120, 8, env.make_frame(stream_mac(stream), port, 300),
                $sformatf("port %0d cut after 8 bytes", port));
      good_frame(port, stream, 200);
      cut_frame(port, stream, 120, 124, env.make_frame(stream_mac(stream), port, 250),
                $sformatf("port %0d start in place of the terminate", port));
      good_frame(port, stream, 60);

      // a start on any lane, in the data and in the FCS, the rest of the frame following it
      cut_frame(port, stream, 400, 101 + port, null,
                $sformatf("port %0d start in the data", port));
      good_frame(port, stream, 100);
      cut_frame(port, stream, 200, 200 + port % 4, null,
                $sformatf("port %0d start in the FCS", port));
      good_frame(port, stream, 9212);
      good_frame(port, stream, 60);
    end

    tests.finish_and_check('{100, 101, 102, 103, 104, 105, 106, 107});
    check_plan();
    env.bus.read(RegFreeCells, value);
    if (value != idle_free)
      tb_error($sformatf("FREE_CELLS %0d after the cut frames, %0d before", value, idle_free));
    tests.check_link_errors();
    tests.results = $sformatf(
        "%0d frames in all, %0d cut by a start character (CODE %0d), %0d forwarded",
        env.model.expects.size(),
        planned_count(ReasonCode),
        env.model.count_final(ReasonCode),
        env.model.count_final(ReasonForwarded)
    );
  endtask

  // first core cycle whose synchronized time is at or past ns, where a time below 0 stands for
  // one just below 2^64
  function longint cycle_at(longint ns);
    bit [95:0] offset = {64'(ns), 32'h0} - clock.base_time;
    if (offset[95]) return clock.base_cycle - longint'((96'd0 - offset) / TimeIncrement);
    return clock.base_cycle + longint'((offset + TimeIncrement - 96'd1) / TimeIncrement);
  endfunction

  function longint signed_ns(longint cycle);
    return longint'(64'(clock.time_at(cycle) >> 32));
  endfunction

  // the window rule on the time as the switch holds it, modulo 2^64
  static function longint unsigned wrap_position(longint ns);
    return 64'(ns) % WrapCycleNs;
  endfunction

  function void rc_shots(int stream, longint first, int offsets[$], bit policed[$]);
    foreach (offsets[i])
    shots.push_back(hg_host_shot_t'{
        first + offsets[i],
        stream,
        policed[i] ? ReasonRcPoliced : ReasonForwarded,
        $sformatf("RC stream %0d frame %0d, %0d cycles from the wrap", stream, i,
                  first + offsets[i] - cycle_at(0))
    });
  endfunction

  function void tt_shot(longint arrival, int stream, int unsigned open, int unsigned close,
                        string where);
    longint unsigned position = wrap_position(signed_ns(arrival));
    shots.push_back(hg_host_shot_t'{
        arrival,
        stream,
        position >= open && position <= close ? ReasonForwarded : ReasonTtWindow,
        $sformatf("TT stream %0d %s, %0d ns into its cycle", stream, where, position)
    });
  endfunction

  // TIME_CYCLE_NUM and TIME_CYCLE_NS of the latched time, floor(t / L) modulo 2^32 and t mod L
  task check_position(string what);
    bit [31:0] low;
    bit [31:0] high;
    bit [31:0] number;
    bit [31:0] position;
    bit [63:0] held;
    env.bus.read(RegTimeNsLo, low);
    env.bus.read(RegTimeNsHi, high);
    env.bus.read(RegTimeCycleNum, number);
    env.bus.read(RegTimeCycleNs, position);
    held = {high, low};
    position_checks++;
    if (number != 32'(held / WrapCycleNs) || position[29:0] != 30'(held % WrapCycleNs))
      tb_error($sformatf("%s: time %0d ns reads cycle %0d at %0d ns, expected cycle %0d at %0d ns",
                         what, held, number, position[29:0], 32'(held / WrapCycleNs),
                         held % WrapCycleNs));
  endtask

  // Frames cut by an idle or a start character 0 to 8 bytes after the SFD, started on lane 0
  // and on lane 4, each followed by a good frame on its port. Port k takes the cuts after
  // k bytes, and port 0 those after 8 as well, so the CODE row of each port shows one length.
  // A cut on lane 0 or 4 puts the start character where a new frame could begin, which must
  // not start one.
  task check_short_cuts();
    for (int cut = 0; cut <= 8; cut++)
    for (int lane = 0; lane <= 4; lane += 4)
    for (int kind = 0; kind < 2; kind++) begin
      int port = cut % 8;
      int stream = 100 + (port + 3) % 8;
      hg_frame frame = env.make_frame(stream_mac(stream), port, 100);
      frame.code_error_at = cut;
      frame.code_char = kind == 0 ? 8'h07 : 8'hfb;
      frame.force_lane = lane;
      env.drivers[port].send(frame);
      plan(frame, ReasonCode, $sformatf("port %0d, %s %0d bytes after an SFD of a lane-%0d start",
                                        port, kind == 0 ? "idle" : "start", cut, lane));
      good_frame(port, stream, 60);
    end
    while (!env.drivers_idle()) #(100000.0);
  endtask

  // The time is set 30 us below 2^64 into a 100,000 ns cluster cycle, which does not divide
  // 2^64, so the last cycle before the wrap is 51,616 ns long. RC streams from the host keep
  // 23-cycle multiples around the wrap, and one RC link stream spans the set and the wrap.
  task check_wrap(output hg_frame before_wrap, output hg_frame last);
    int tt_streams[7] = '{356, 357, 359, 360, 358, 354, 355};
    int unsigned opens[7] = '{4000, 10000, 0, 0, 60000, 30000, 36000};
    int unsigned closes[7] = '{8000, 12000, 3000, 3000, 99990, 34000, 40000};
    int unsigned entries[7] = '{15000, 16000, 17000, 18000, 20000, 42000, 47000};
    bit [63:0] value = 64'(-WrapSetBelowNs);
    bit [95:0] old_time;
    bit [95:0] shift;
    longint reference;
    longint wrap;
    longint last_start;
    real first_ns;
    real shift_ns;
    real before_ns;
    real start_ns;
    realtime sampled;

    rc_stream(350, ClassRc0, 2000, 0, 9216, 9'h008);
    rc_stream(351, ClassRc1, 1000, 1000, 9216, 9'h008);
    rc_stream(352, ClassRc0, 520, 2000, 9216, 9'h008);
    rc_stream(353, ClassRc1, 20000, 0, 9216, 9'h008);
    foreach (tt_streams[k]) begin
      sched.add_tt_stream(0, tt_streams[k], 9'h004, 200, opens[k], closes[k],
                          stream_mac(tt_streams[k]));
      tt.tables[0][2].push_back('{offset: entries[k], stream: tt_streams[k], next_cycle: 1'b0});
    end
    sched.load_tables(0);
    sched.validate_and_compare(0);

    // link stream 353 before the set, in continuous time
    first_ns = sched.now_ns() + 3000.0;
    void'(link_at(5, 353, 60, first_ns, ReasonForwarded, "RC stream 353 before the set"));
    cases.wait_ns(first_ns + 7000.0);

    // the set, followed in the exact clock and in continuous time
    reference = clock.now();
    old_time = clock.time_at(reference);
    env.bus.write(RegTimeSetLo, value[31:0]);
    env.bus.write(RegTimeSetHi, value[63:32]);
    #(20.0 * env.model.core_period);
    sampled = $realtime;
    before_ns = env.model.ns_at(sampled);
    env.api.calibrate_time();
    clock.calibrate();
    shift = clock.time_at(reference) - old_time;
    shift_ns = real'(longint'(64'(shift >> 32))) + real'(shift[31:0]) / 4294967296.0;
    env.model.set_shift_ns += shift_ns;
    tt.moved(env.model.ns_at(sampled) - before_ns);

    // the cycle position is worked out again for up to 80 core cycles after the set
    #(100.0 * env.model.core_period);
    check_position("after the set");

    start_ns = sched.now_ns() + 1000.0;
    if (start_ns > -real'(WrapSetBelowNs) + 6000.0)
      tb_error($sformatf("the set took until %.0f ns", start_ns));
    sched.start(0, start_ns);

    // link stream 353 after the set, 17 and 21 us after its first frame, then 1 us either
    // side of its next arrival past the wrap
    void'(link_at(5, 353, 60, first_ns + shift_ns + 17000.0, ReasonRcPoliced,
                  "RC stream 353 17 us after its first frame, across the set"));
    void'(link_at(5, 353, 60, first_ns + shift_ns + 21000.0, ReasonForwarded,
                  "RC stream 353 21 us after its first frame, across the set"));
    void'(link_at(5, 353, 60, first_ns + shift_ns + 40000.0, ReasonRcPoliced,
                  "RC stream 353 19 us after its last conforming frame, across the wrap"));
    void'(link_at(5, 353, 60, first_ns + shift_ns + 42000.0, ReasonForwarded,
                  "RC stream 353 21 us after its last conforming frame, across the wrap"));

    // TT windows on the short cycle before the wrap, at the wrap and after it
    wrap = cycle_at(0);
    last_start = -longint'(tt.wrap_length());
    tt_shot(cycle_at(last_start + 30000) - 1, 354, 30000, 34000, "one cycle before its window");
    tt_shot(cycle_at(last_start + 34001) - 1, 354, 30000, 34000, "in the last cycle of its window");
    tt_shot(cycle_at(last_start + 36000), 355, 36000, 40000, "in the first cycle of its window");
    tt_shot(cycle_at(last_start + 40001), 355, 36000, 40000, "one cycle after its window");
    tt_shot(wrap - 9, 358, 60000, 99990, "nine cycles before the wrap");
    tt_shot(wrap, 359, 0, 3000, "in the first cycle after the wrap");
    tt_shot(cycle_at(4000) - 1, 356, 4000, 8000, "one cycle before its window");
    tt_shot(cycle_at(8001) - 1, 356, 4000, 8000, "in the last cycle of its window");
    tt_shot(cycle_at(10000), 357, 10000, 12000, "in the first cycle of its window");
    tt_shot(cycle_at(12001), 357, 10000, 12000, "one cycle after its window");
    void'(link_at(6, 359, 60, -60.0, ReasonTtWindow,
                  "TT stream 359 from a link about 50 ns before the wrap"));
    void'(link_at(7, 360, 60, 40.0, ReasonForwarded,
                  "TT stream 360 from a link about 50 ns after the wrap"));

    // RC streams at and one cycle below their edges, with the wrap between frames
    rc_shots(350, wrap - 2000, '{0, 1150, 2300, 3449, 3473}, '{0, 0, 0, 1, 0});
    rc_shots(351, wrap - 770, '{0, 23, 46, 575, 1149, 1173}, '{0, 0, 1, 0, 1, 0});
    rc_shots(352, wrap - 150, '{0, 23, 46, 69, 92, 344, 368}, '{0, 0, 0, 0, 0, 1, 0});

    shots.sort(shot) with (shot.arrival);
    foreach (shots[i]) begin
      hg_frame frame = host_at(shots[i].stream, 60, transfer_for(shots[i].arrival),
                               shots[i].reason, shots[i].what);
      if (signed_ns(shots[i].arrival) < -10000) before_wrap = frame;
      last = frame;
    end

    // the schedule seeks again at the wrap
    check_host_arrival(before_wrap, "last host frame before the wrap");
    cases.wait_ns(-3000.0);
    tt.advance_all(sched.now_ns());
    cases.wait_ns(1000.0);
    tt.seek(200.0);
    check_position("after the wrap");
    check_host_arrival(last, "last host frame after the wrap");
    sched.stop(60000.0);
  endtask

  task run_wrap_short_cut();
    int streams[$] = '{100, 101, 102, 103, 104, 105, 106, 107, 350, 351, 352, 353, 354, 355, 356,
                       357, 358, 359, 360};
    hg_frame before_wrap;
    hg_frame last;
    cases.setup(WrapCycleNs);
    clock.calibrate();
    env.model.exact_clock = clock;
    tests.add_port_streams();

    check_short_cuts();
    check_wrap(before_wrap, last);

    cases.stop_feeds();
    cases.finish(streams);
    tests.check_link_errors();
    check_placement();
    check_plan();
    tests.results = $sformatf(
        {
          "%0d planned frames: %0d cut 0 to 8 bytes after the SFD (CODE), %0d RC policed, ",
          "%0d TT outside their windows, %0d forwarded, TT sent on port 2 %0d, ",
          "%0d host arrival times and %0d cycle positions read"
        },
        planned.size(),
        planned_count(ReasonCode),
        planned_count(ReasonRcPoliced),
        planned_count(ReasonTtWindow),
        planned_count(ReasonForwarded),
        tt.launched[2],
        arrival_checks,
        position_checks
    );
  endtask
endclass
