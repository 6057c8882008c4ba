localparam int ArrivalSyncStream = 750;
localparam int ArrivalPlainStream = 751;
localparam int ArrivalLinkStream = 752;
localparam int ArrivalTaggedVid = 90;
localparam int AdmissionStream = 760;
localparam int AdmissionLaterStream = 780;
localparam int StepMasterStream = 770;
localparam int StepMasterPort = 7;
localparam int unsigned StepSyncCycleNs = 50000;
localparam int StepMasterOffset = 40;
localparam int unsigned StepCloseDelay = 20902;

// a close's step takes effect 38 core cycles after the close
localparam int StepEffectCycles = 38;

// a TIME_SET_HI write performed in cycle w sets the time of cycle w + 8
localparam int SetEffectCycles = 8;

// a host frame and the core cycle whose rising edge ends the transfer of its first beat
typedef struct {
  hg_frame frame;
  longint  taken;
  int      held;
  bit      spaced;
} hg_host_stamp_t;

// a master's sync frame whose master_ns is its arrival in switch time plus a chosen offset
class hg_offset_sync_frame extends hg_sync_frame;
  hg_arrival_tests owner;
  longint          offset_ns;

  function new(const ref hg_bytes_t bytes);
    super.new(bytes);
  endfunction

  virtual function void prepare_wire(realtime start);
    master_ns = longint'($floor(owner.sync_ns_at(start))) + offset_ns;
    put64(payload + 8, 64'(master_ns));
  endfunction
endclass

class hg_arrival_tests;
  hg_tests          tests;
  hg_env            env;
  hg_cycle_clock    clock;
  hg_sync_tests     sync_cases;

  // a core cycle and the time of the rising edge that starts it
  longint           reference_cycle;
  realtime          reference_edge;

  // synchronized time less continuous time in whole ns, as read back
  longint           continuous_offset;

  hg_tt_tests       tt_cases;
  real              nearest_after = 1.0e9;
  real              farthest_after;
  int               early_frames;
  int               served_cycles;
  longint           step_made;
  hg_frame          tracked     [$];

  hg_host_stamp_t   host_sync   [$];
  bit        [63:0] received[int];
  int               host_held;
  int               held_frames;

  function new(hg_tests base);
    tests = base;
    env = base.env;
    clock = new(base.env.bus);
    sync_cases = new(base);
  endfunction

  task run(string name);
    case (name)
      "host_arrival_stamps": run_host_arrival_stamps();
      "tt_admission_after_set": run_tt_admission_after_set();
      default: tb_error($sformatf("unknown arrival test %s", name));
    endcase
  endtask

  // time base references

  task mark_edges();
    @(negedge ctrl_vif.clk_core);
    reference_cycle = ctrl_vif.core_cycles;
    reference_edge  = $realtime - ctrl_vif.core_period / 2.0;
  endtask

  function realtime edge_at(longint cycle);
    return reference_edge + real'(cycle - reference_cycle) * ctrl_vif.core_period;
  endfunction

  static function real time_real(bit [95:0] value);
    return real'(value[95:32]) + real'(value[31:0]) / 4294967296.0;
  endfunction

  // synchronized time at any instant, between the values of two rising edges
  function real sync_ns_at(realtime at);
    longint cycle = reference_cycle + longint'($floor((at - reference_edge) / ctrl_vif.core_period));
    real part = (at - edge_at(cycle)) / ctrl_vif.core_period;
    return time_real(clock.time_at(cycle)) + part * time_real(TimeIncrement);
  endfunction

  // continuous time runs beside synchronized time, and a read of TIME_NS_LO latches both
  task measure_continuous();
    longint offsets[$];
    for (int read = 0; read < 4; read++) begin
      longint cycle;
      bit [95:0] value;
      bit placed;
      bit [31:0] low;
      bit [31:0] high;
      clock.read_time(cycle, value, placed);
      env.bus.read(RegTimeContLo, low);
      env.bus.read(RegTimeContHi, high);
      offsets.push_back(longint'(value[95:32]) - longint'({high, low}));
      repeat (37 * read + 11) @(negedge ctrl_vif.clk_core);
    end
    continuous_offset = offsets[0];
    foreach (offsets[i])
    if (offsets[i] != offsets[0])
      tb_error($sformatf("synchronized less continuous time reads %0d and %0d ns", offsets[0],
                         offsets[i]));
  endtask

  // host input

  function void fill_beat(hg_frame frame, int beat, int beats);
    for (int lane = 0; lane < 8; lane++) begin
      int index = 8 * beat + lane;
      host_in_vif.tkeep[lane] = index < frame.data.size();
      host_in_vif.tdata[8*lane+:8] = index < frame.data.size() ? frame.data[index] : 8'h00;
    end
    host_in_vif.tlast = beat == beats - 1;
    host_in_vif.tuser = '0;
    host_in_vif.tvalid = 1'b1;
  endfunction

  // Frames back to back with tvalid high in every cycle, each beat offered in the cycle
  // after the handshake of the beat before it. gaps[i] idle cycles follow frame i.
  task drive_host(hg_frame frames[$], int gaps[$], bit spaced, ref hg_host_stamp_t stamps[$]);
    if (!env.host_driver.idle()) tb_error("host driver busy under a back-to-back run");
    @(negedge ctrl_vif.clk_core);
    foreach (frames[i]) begin
      hg_frame frame = frames[i];
      int beats = (frame.data.size() + 7) / 8;
      hg_host_stamp_t stamp;
      stamp.frame = frame;
      stamp.held = 0;
      stamp.spaced = spaced;
      for (int beat = 0; beat < beats; beat++) begin
        fill_beat(frame, beat, beats);
        forever begin
          bit fire;
          #1;
          fire = host_in_vif.tready;
          if (fire && beat == 0) begin
            frame.start_time = $realtime;
            frame.host_cycle = ctrl_vif.core_cycles;
            stamp.taken = frame.host_cycle + 1;
            env.ingress_started(frame, HostPort);
          end else if (beat == 0) stamp.held++;
          @(negedge ctrl_vif.clk_core);
          if (fire) break;
        end
      end
      stamps.push_back(stamp);
      if (stamp.held > 0) held_frames++;
      if (stamp.held > host_held) host_held = stamp.held;
      if (gaps[i] > 0) begin
        host_in_vif.tvalid = 1'b0;
        host_in_vif.tlast  = 1'b0;
        repeat (gaps[i]) @(negedge ctrl_vif.clk_core);
      end
    end
    host_in_vif.tvalid = 1'b0;
    host_in_vif.tlast  = 1'b0;
  endtask

  // a sync frame for the host output with a random received correction
  function hg_sync_frame host_sync_frame(int source_port, int tags, int length);
    longint whole = longint'($urandom_range(2000000)) - 1000000;
    bit [63:0] correction = 64'(whole * 65536 + longint'($urandom_range(65535)));
    hg_sync_frame frame = sync_cases.make_sync(
        stream_mac(source_port == HostPort ? ArrivalSyncStream : ArrivalLinkStream),
        source_port,
        $urandom_range(7),
        $urandom,
        correction,
        tags == 0 ? -1 : ArrivalTaggedVid,
        tags == 2 ? 7 : -1,
        length
    );
    received[int'(frame.id)] = correction;
    return frame;
  endfunction

  // arrival in continuous time from the field of a sync copy on the host output
  function bit copy_arrival(hg_frame copy, output int unsigned id, output longint arrival);
    int payload = hg_model::sync_payload(copy.data);
    bit [63:0] field;
    bit [63:0] removed;
    if (payload < 0 || copy.error_char || copy.data.size() < payload + 28) return 1'b0;
    id = {copy.data[payload+27], copy.data[payload+26], copy.data[payload+25], copy.data[payload+24]};
    if (!received.exists(int'(id))) return 1'b0;
    field = hg_sync_frame::get64(copy.data, payload + 16);
    removed = received[int'(id)] - field;
    if (removed[15:0] != 0)
      tb_error($sformatf("sync frame %0d: correction fraction changed by 0x%04x", id, removed[15:0]));
    arrival = longint'(removed) >>> 16;
    return 1'b1;
  endfunction

  static function string run_kind(bit spaced, bit behind_sync);
    string kind = spaced ? "five idle cycles apart" : "back to back";
    if (behind_sync) kind = {kind, ", two sync frames first"};
    return kind;
  endfunction

  // host frames: the first beat's handshake edge, within 1 ns

  task run_host_arrival_stamps();
    hg_host_stamp_t plain_last[$];
    hg_frame link_frames[$];
    real host_worst[2] = '{0.0, 0.0};
    int host_outside[2] = '{0, 0};
    int host_checked[2] = '{0, 0};
    real read_worst[2] = '{0.0, 0.0};
    int read_outside[2] = '{0, 0};
    int reads[2] = '{0, 0};
    real link_low = 1.0e9;
    real link_high = -1.0e9;
    int link_outside = 0;
    int link_checked = 0;
    int code;
    int streams[$] = '{ArrivalSyncStream, ArrivalPlainStream, ArrivalLinkStream};

    env.api.add_stream(stream_mac(ArrivalSyncStream), 12'd1, ArrivalSyncStream, 2, 9'h100);
    env.api.insert_key(stream_mac(ArrivalSyncStream), 12'(ArrivalTaggedVid), ArrivalSyncStream,
                       code);
    env.api.add_stream(stream_mac(ArrivalPlainStream), 12'd1, ArrivalPlainStream, 0, 9'h008);
    env.api.add_stream(stream_mac(ArrivalLinkStream), 12'd1, ArrivalLinkStream, 3, 9'h100);
    env.api.insert_key(stream_mac(ArrivalLinkStream), 12'(ArrivalTaggedVid), ArrivalLinkStream,
                       code);
    env.keep_captures = 1'b1;
    clock.calibrate();
    mark_edges();
    env.model.exact_clock = clock;
    measure_continuous();

    // sync frames back to back, then the same with five idle cycles between them
    for (int run = 0; run < 48; run++) begin
      hg_frame frames[$];
      int gaps[$];
      bit spaced = run % 6 == 5;
      int count = 2 + run % 4;
      for (int i = 0; i < count; i++) begin
        frames.push_back(host_sync_frame(HostPort, (run + i) % 3, 60 + $urandom_range(200)));
        gaps.push_back(spaced ? 5 : 0);
      end
      gaps[count-1] = 40 + $urandom_range(200);
      drive_host(frames, gaps, spaced, host_sync);
    end

    // ordinary frames back to back, the last one's arrival read 300 cycles after its end
    for (int run = 0; run < 40; run++) begin
      hg_frame frames[$];
      int gaps[$];
      hg_host_stamp_t stamps[$];
      longint unsigned arrival;
      real expected;
      real error;
      bit spaced = run % 5 == 4;
      int count = 2 + run % 4;
      for (int i = 0; i < count; i++) begin
        // every third run starts behind two sync frames
        if (i < 2 && run % 3 == 1)
          frames.push_back(host_sync_frame(HostPort, i, 60 + $urandom_range(120)));
        else
          frames.push_back(env.make_frame(stream_mac(ArrivalPlainStream), HostPort,
                                          60 + $urandom_range(120)));
        gaps.push_back(spaced ? 5 : 0);
      end
      gaps[count-1] = 0;
      drive_host(frames, gaps, spaced, stamps);
      repeat (300) @(negedge ctrl_vif.clk_core);
      env.api.read_arrival(HostPort, arrival);
      expected = time_real(clock.time_at(stamps[$].taken));
      error = real'(arrival) - expected;
      reads[spaced]++;
      if ((error < 0 ? -error : error) > (read_worst[spaced] < 0 ? -read_worst[spaced] : read_worst[spaced]))
        read_worst[spaced] = error;
      if (error > 1.0 || error < -1.0) begin
        read_outside[spaced]++;
        if (read_outside.sum() <= 5)
          tb_error($sformatf(
                   "ARRIVAL of port 8 reads %0d ns after a run of %0d (%s), first beat of the last taken at %.2f ns (core cycle %0d)",
                   arrival,
                   count,
                   run_kind(spaced, run % 3 == 1),
                   expected,
                   stamps[$].taken
                   ));
      end
      foreach (stamps[i]) if (hg_model::sync_payload(stamps[i].frame.data) >= 0)
        host_sync.push_back(stamps[i]);
      repeat (20 + $urandom_range(100)) @(negedge ctrl_vif.clk_core);
    end

    // sync frames at line rate on two links, port 1 with the shortest gaps
    env.drivers[1].shortest_gaps = 1'b1;
    for (int i = 0; i < 48; i++) begin
      int port = i % 2;
      hg_frame frame = host_sync_frame(port, (i / 2) % 3, 60 + $urandom_range(200));
      link_frames.push_back(frame);
      env.drivers[port].send(frame);
    end
    while (!env.drivers_idle()) #(100000.0);
    env.drivers[1].shortest_gaps = 1'b0;

    tests.finish_and_check(streams);

    // every host copy of a sync frame against its first beat
    foreach (env.captures[i]) begin
      hg_frame copy = env.captures[i];
      int unsigned id;
      longint arrival;
      if (copy.egress != HostPort || !copy_arrival(copy, id, arrival)) continue;
      foreach (host_sync[k]) begin
        real expected;
        real error;
        bit spaced;
        if (host_sync[k].frame.id != id) continue;
        spaced = host_sync[k].spaced;
        expected = time_real(clock.time_at(host_sync[k].taken)) - real'(continuous_offset);
        error = real'(arrival) - expected;
        host_checked[spaced]++;
        if ((error < 0 ? -error : error) > (host_worst[spaced] < 0 ? -host_worst[spaced] : host_worst[spaced]))
          host_worst[spaced] = error;
        if (error > 1.0 || error < -1.0) begin
          host_outside[spaced]++;
          if (host_outside.sum() <= 5)
            tb_error($sformatf(
                     "host sync frame %0d: correction gives arrival %0d ns, first beat taken at %.2f ns (core cycle %0d, %0d cycles held)",
                     id,
                     arrival,
                     expected,
                     host_sync[k].taken,
                     host_sync[k].held
                     ));
        end
      end
      foreach (link_frames[k]) begin
        real expected;
        real error;
        if (link_frames[k].id != id) continue;
        expected = sync_ns_at(link_frames[k].start_time) - real'(continuous_offset);
        error = real'(arrival) - expected;
        link_checked++;
        if (error < link_low) link_low = error;
        if (error > link_high) link_high = error;
        if (error > 5.2 || error < -5.2) begin
          link_outside++;
          if (link_outside <= 5)
            tb_error($sformatf(
                     "sync frame %0d from port %0d: correction gives arrival %0d ns, start character at %.2f ns",
                     id,
                     link_frames[k].data[11],
                     arrival,
                     expected
                     ));
        end
      end
    end
    if (host_checked.sum() != host_sync.size())
      tb_error($sformatf("%0d host sync copies checked of %0d sent", host_checked.sum(),
                         host_sync.size()));
    if (link_checked != link_frames.size())
      tb_error($sformatf("%0d link sync copies checked of %0d sent", link_checked,
                         link_frames.size()));

    tests.results = $sformatf(
        {
          "host sync frames back to back %0d, worst arrival error in the correction %.2f ns, ",
          "%0d beyond 1 ns, spaced %0d, worst %.2f ns, %0d beyond; ARRIVAL reads after frames ",
          "back to back %0d, worst error %.2f ns, %0d beyond 1 ns, spaced %0d, worst %.2f ns, ",
          "%0d beyond; %0d host first beats held by tready, up to %0d cycles; %0d sync frames ",
          "from ports 0 and 1 at line rate, error %.2f to %.2f ns, %0d beyond 5.2 ns"
        },
        host_checked[0],
        host_worst[0],
        host_outside[0],
        host_checked[1],
        host_worst[1],
        host_outside[1],
        reads[0],
        read_worst[0],
        read_outside[0],
        reads[1],
        read_worst[1],
        read_outside[1],
        held_frames,
        host_held,
        link_checked,
        link_low,
        link_high,
        link_outside
    );
  endtask

  // TT admission right after a time set, a cycle length change and a synchronization step

  // the time base holds ns with a zero fraction from this core cycle on
  function void rebase(longint cycle, longint unsigned ns);
    real previous = env.model.ns_at(edge_at(cycle));
    clock.base_cycle = cycle;
    clock.base_time = {ns, 32'h0};
    env.model.time_origin = edge_at(cycle);
    env.model.ns_origin = real'(ns);
    if (tt_cases != null) tt_cases.tt.moved(real'(ns) - previous);
  endfunction

  // a TIME_SET whose high word is performed in the given core cycle
  task set_time_at(longint unsigned ns, longint cycle, string what);
    bit [15:0] addresses[$] = {RegTimeSetHi};
    bit [31:0] values[$] = {ns[63:32]};
    longint cycles[$] = {cycle};
    bit [1:0] responses[$];
    longint performed[$];
    env.bus.write(RegTimeSetLo, ns[31:0]);
    rebase(cycle + SetEffectCycles, ns);
    clock.write_at(addresses, values, cycles, what, responses, performed);
    if (responses[0] != 2'b00) tb_error($sformatf("%s: TIME_SET_HI response %0d", what, responses[0]));
  endtask

  task wait_cycle_valid(string what);
    bit [31:0] status;
    for (int poll = 0; poll < 200; poll++) begin
      env.bus.read(RegStatus, status);
      if (status[2]) return;
    end
    tb_error($sformatf("%s: STATUS.CYCLE_VALID stays low", what));
  endtask

  // one TT frame whose start character is sampled after the instant
  function hg_frame tt_frame_after(int port, int stream, realtime instant, real delay_ns,
                                   int length);
    hg_frame frame = env.make_frame(stream_mac(stream), port, length);
    frame.not_before = instant + delay_ns * 1000.0;
    frame.force_lane = 0;
    env.drivers[port].send(frame);
    return frame;
  endfunction

  // the admission cycle shows in the cycle whose entries send the frames: the time is set
  // back two cycles, the schedule runs through the frames' cycle and stops again
  task serve_cycle(longint cycle, string what);
    real length = real'(tt_cases.tt.cycle_len);
    longint performed;
    performed = clock.now() + 100;
    set_time_at(64'((cycle - 2) * longint'(tt_cases.tt.cycle_len) + 500), performed,
                $sformatf("%s, set back", what));
    wait_cycle_valid(what);
    tt_cases.sched.start(0, real'(cycle - 2) * length + 1500.0);
    tt_cases.wait_ns(real'(cycle) * length + 8500.0);
    tt_cases.sched.stop(real'(cycle) * length + 8500.0);
    served_cycles++;
  endtask

  // frames after a set to offset ns into cluster cycle, first frames 9 to 100 ns after it
  task set_batch(int batch, longint cycle, int unsigned offset, real first_low, real first_high,
                 real second_low, real second_high);
    longint performed = clock.now() + 150;
    realtime instant = edge_at(performed + SetEffectCycles);
    hg_frame frames[$];
    for (int port = 0; port < MacPorts; port++) begin
      real span = first_high - first_low;
      real first = first_low + span * real'((port * 5 + batch * 3) % 16) / 15.0;
      real second = second_low + (second_high - second_low) * real'((port * 3 + batch * 7) % 8) / 7.0;
      frames.push_back(tt_frame_after(port, AdmissionStream + port, instant, first,
                                      60 + (port * 17 + batch * 29) % 140));
      frames.push_back(tt_frame_after(port, AdmissionLaterStream + port, instant, second,
                                      60 + (port * 23 + batch * 13) % 140));
    end
    set_time_at(64'(cycle * longint'(tt_cases.tt.cycle_len) + offset), performed,
                $sformatf("set %0d", batch));
    while (!env.drivers_idle()) #(100000.0);
    #(2000000.0);
    foreach (frames[i]) note_after(frames[i], instant);
  endtask

  // start of a frame after the change it follows
  function void note_after(hg_frame frame, realtime instant);
    real after = (frame.start_time - instant) / 1000.0;
    if (after < nearest_after) nearest_after = after;
    if (after > farthest_after) farthest_after = after;
    if (after < 100.0) early_frames++;
    tracked.push_back(frame);
  endfunction

  task run_tt_admission_after_set();
    int streams[$];
    int batch = 0;
    longint cycle;
    tt_cases = new(tests);
    tt_cases.setup(10000);
    clock.measure_delays();
    clock.calibrate();
    mark_edges();

    // Two streams per ingress port, window 1,000 to 2,000 ns, served on the third port on,
    // one for the frames within 100 ns of a change and one for the later frames. An entry
    // sends one frame, so each frame has an entry of its own in its admission cycle.
    for (int later = 0; later < 2; later++) begin
      for (int port = 0; port < MacPorts; port++) begin
        int stream = (later ? AdmissionLaterStream : AdmissionStream) + port;
        int egress = (port + 3) % MacPorts;
        tt_cases.sched.add_tt_stream(0, stream, 9'(1 << egress), 1522, 1000, 2000,
                                     stream_mac(stream));
        tt_cases.tt.tables[0][egress].push_back(
            '{offset: 4000 + 2000 * later + 150 * egress, stream: stream, next_cycle: 1'b0});
        streams.push_back(stream);
      end
    end
    // the sync master's stream ends at admission, written before the bank is validated
    env.api.add_stream(stream_mac(StepMasterStream), 12'd1, StepMasterStream, 1, 9'h000);
    streams.push_back(StepMasterStream);
    tt_cases.sched.load_tables(0);
    tt_cases.sched.validate_and_compare(0);

    // sets to 1,010 ns into a cycle, then 910 ns (the first frames before the window) and
    // 1,930 ns (the second frames after it)
    for (int round = 0; round < 18; round++) begin
      int unsigned offset = round < 12 ? 1010 : round < 15 ? 910 : 1930;
      cycle = 400 + 7 * round;
      if (offset == 910) set_batch(batch++, cycle, offset, 9.0, 70.0, 150.0, 750.0);
      else if (offset == 1930) set_batch(batch++, cycle, offset, 9.0, 45.0, 100.0, 750.0);
      else set_batch(batch++, cycle, offset, 9.0, 100.0, 150.0, 790.0);
      serve_cycle(cycle, $sformatf("set %0d", round));
    end

    step_case();

    // a new cycle length of 12,500 ns 1,010 ns into a cycle of either length
    begin
      longint unsigned base = 64'd25_000_000;
      longint set_cycle = clock.now() + 150;
      longint change_cycle = set_cycle + SetEffectCycles + 600;
      realtime instant = edge_at(change_cycle);
      real elapsed = time_real(TimeIncrement) * 600.0;
      bit [15:0] addresses[$] = {RegCycleLen};
      bit [31:0] values[$] = {32'd12500};
      longint cycles[$] = {change_cycle};
      bit [1:0] responses[$];
      longint performed[$];
      hg_frame frames[$];
      set_time_at(base + 1010 - longint'($floor(elapsed)), set_cycle, "set before the length change");
      for (int port = 0; port < MacPorts; port++) begin
        frames.push_back(tt_frame_after(port, AdmissionStream + port, instant,
                                        20.0 + 10.0 * real'(port), 60 + 11 * port));
        frames.push_back(tt_frame_after(port, AdmissionLaterStream + port, instant,
                                        200.0 + 70.0 * real'(port), 100));
      end
      tt_cases.tt.cycle_len = 12500;
      clock.write_at(addresses, values, cycles, "cycle length change", responses, performed);
      while (!env.drivers_idle()) #(100000.0);
      #(2000000.0);
      foreach (frames[i]) note_after(frames[i], instant);
      tt_cases.sched.validate_and_compare(0);
      serve_cycle(64'(base / 12500), "cycle length change");
    end

    tt_cases.stop_feeds();
    tt_cases.finish(streams);
    tests.check_link_errors();
    if (tt_cases.tt.launched.sum() != admitted_expected() || late_frames() != 0)
      tb_error($sformatf("%0d TT frames sent and %0d counted as TT_LATE, %0d admitted by the model",
                         tt_cases.tt.launched.sum(), late_frames(), admitted_expected()));
    tests.results = $sformatf(
        {
          "%0d TT frames after %0d time sets and a cycle length change, starts %.1f to %.1f ns ",
          "after the change, %0d of them within 100 ns; %0d sent by the entries of their ",
          "admission cycle in %0d served cycles, %0d counted as TT_WINDOW; worst start error ",
          "(frames early/late ns) %s"
        },
        tracked.size(),
        batch,
        nearest_after,
        farthest_after,
        early_frames,
        tt_cases.tt.launched.sum(),
        served_cycles,
        env.model.count_final(ReasonTtWindow),
        tt_cases.tt.accuracy_text()
    );
  endtask

  task offset_sync_at(longint collection, longint offset);
    hg_sync_frame base = sync_cases.make_sync(stream_mac(StepMasterStream), StepMasterPort, 0,
                                              32'(collection), 64'h0, -1, -1, 80);
    hg_offset_sync_frame frame = new(base.data);
    frame.id = base.id;
    frame.payload = base.payload;
    frame.int_cycle = base.int_cycle;
    frame.owner = this;
    frame.offset_ns = offset;
    frame.not_before = edge_at(clock.cycle_reaching(64'(collection * StepSyncCycleNs + 12000)));
    env.drivers[StepMasterPort].send(frame);
  endtask

  // The close that takes the time base from INTEGRATING to SYNCHRONIZED still steps, so
  // a master steps the time by 40 ns to about 1,010 ns into a cluster cycle while the time
  // base counts as synchronized. SYNC_CYCLES is 1, so this is the second close after the
  // enable, the first stepping by 300 ns out of COLDSTART.
  task step_case();
    longint first = 1200;
    longint close_cycle;
    longint effect;
    longint performed = clock.now() + 150;
    realtime instant;
    bit [31:0] value;
    bit [95:0] stepped;
    hg_frame frames[$];

    // the master's first record reaches the unit more than 8,192 ns after the set
    set_time_at(64'(first * StepSyncCycleNs + 1000), performed, "set before the step");
    sync_cases.configure_master(0, 1'b1, StepMasterPort, StepMasterStream, 0);
    env.bus.write(RegSyncCycleLen, StepSyncCycleNs);
    env.bus.write(RegSyncCloseDelay, StepCloseDelay);
    env.bus.write(RegSyncLimits, 32'h000f_0101);
    env.bus.write(RegSyncPrecision, 32'd500);
    tt_cases.wait_ns(real'(first * StepSyncCycleNs) + 3000.0);
    tt_cases.sched.write_control(1'b1, 0, 1'b0);
    offset_sync_at(first, 300);

    // the first step out of COLDSTART, then the clock again from a read
    tt_cases.wait_ns(real'(first * StepSyncCycleNs + StepCloseDelay) + 2000.0);
    clock.calibrate();
    rebase_exact(clock.base_cycle, clock.base_time);
    env.bus.read(RegSyncStatus, value);
    if (value[1:0] != SyncIntegrating)
      tb_error($sformatf("SYNC_STATUS 0x%08x after the first close, expected INTEGRATING", value));

    // frames 25 to 100 ns after the second step, which takes effect 38 cycles after its close
    offset_sync_at(first + 1, StepMasterOffset);
    close_cycle = clock.cycle_reaching(64'((first + 1) * StepSyncCycleNs + StepCloseDelay)) + 1;
    effect = close_cycle + StepEffectCycles;
    instant = edge_at(effect);
    for (int port = 0; port < StepMasterPort; port++)
      frames.push_back(tt_frame_after(port, AdmissionStream + port, instant,
                                      25.0 + 12.0 * real'(port), 60 + 20 * port));
    stepped = clock.time_at(effect) + {64'(StepMasterOffset), 32'h0};
    #(instant - 1000000.0 - $realtime);
    rebase_exact(effect, stepped);
    while (!env.drivers_idle()) #(100000.0);
    #(2000000.0);
    foreach (frames[i]) note_after(frames[i], instant);

    // the step as the unit made it, from the offset of the collection
    env.bus.read(RegSyncStatus, value);
    if (value[1:0] != SyncSynchronized)
      tb_error($sformatf("SYNC_STATUS 0x%08x after the second close, expected SYNCHRONIZED", value));
    env.bus.read(RegSyncOffset, value);
    step_made = longint'($floor(real'(int'(value)) / 256.0 + 0.5));
    rebase_exact(effect, clock.time_at(effect) + {64'(step_made - StepMasterOffset), 32'h0});
    env.bus.read(RegSyncSteps, value);
    if (value != 2) tb_error($sformatf("SYNC_STEPS %0d after two closes, expected 2", value));

    // back to the free-running time base, then the cycle of the frames
    tt_cases.sched.write_control(1'b0, 0, 1'b0);
    serve_cycle(tt_cases.tt.cycle_of(env.model.ns_at(instant) + 50.0), "step");
  endtask

  function void rebase_exact(longint cycle, bit [95:0] value);
    clock.base_cycle = cycle;
    clock.base_time = value;
    env.model.time_origin = edge_at(cycle);
    env.model.ns_origin = time_real(value);
  endfunction

  function int late_frames();
    int count = 0;
    foreach (tt_cases.tt.late[port]) count += int'(tt_cases.tt.late[port].frames);
    return count;
  endfunction

  function int admitted_expected();
    int count = 0;
    foreach (env.model.expects[i])
    if (env.model.expects[i].class_code == ClassTt
        && env.model.expects[i].final_reason == ReasonForwarded)
      count++;
    return count;
  endfunction
endclass
