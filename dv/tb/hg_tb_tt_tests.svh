// keeps one frame waiting in a link driver, so a TT frame pushed to the front goes out
// right after the frame on the wire
class hg_tt_feed;
  hg_env                 env;
  hg_xgmii_driver        driver;
  int                    port;
  hg_frame               due_frames[$];
  realtime               due_times [$];
  bit                    running;
  bit                    be_on;
  bit             [47:0] be_mac;
  int                    be_min         = 60;
  int                    be_max         = 1514;
  int unsigned           be_sent;

  function new(hg_env environment, int port_index);
    env    = environment;
    port   = port_index;
    driver = environment.drivers[port_index];
  endfunction

  // frames in any order, kept sorted by the time they are due
  function void add(hg_frame frame, realtime due);
    int index = due_times.size();
    while (index > 0 && due_times[index-1] > due) index--;
    due_times.insert(index, due);
    due_frames.insert(index, frame);
  endfunction

  task run();
    running = 1'b1;
    while (running) begin
      @(negedge driver.vif.clk);
      if (due_times.size() > 0 && due_times[0] <= $realtime) begin
        hg_frame frame = due_frames.pop_front();
        real now_ns = env.model.ns_at($realtime);
        void'(due_times.pop_front());
        if (env.model.tt != null && env.model.tt.trace)
          $display("tt: ingress %0d offers len %0d at %.1f ns", port, frame.data.size(), now_ns);
        driver.pending.push_front(frame);
      end else if (be_on && driver.pending.size() == 0) begin
        driver.send(env.make_frame(be_mac, port, $urandom_range(be_max, be_min)));
        be_sent++;
      end
    end
  endtask

  function bit idle();
    return due_times.size() == 0;
  endfunction
endclass

class hg_tt_tests;
  hg_tests           tests;
  hg_env             env;
  hg_tt_model        tt;
  hg_tt_api          sched;
  hg_tt_feed         feeds     [MacPorts];
  bit         [31:0] idle_free;

  function new(hg_tests base);
    tests = base;
    env   = base.env;
    tt    = new(env.model);
    sched = new(env.api, tt);
    foreach (feeds[port]) feeds[port] = new(env, port);
  endfunction

  task run(string name);
    case (name)
      "tt_accuracy": run_accuracy();
      "tt_guard": run_guard();
      "tt_gap_drop": run_gap_drop();
      "tt_late_full_empty": run_late_full_empty();
      "tt_window_wrap": run_window_wrap();
      "tt_empty_gap": run_empty_gap();
      default: tb_error($sformatf("unknown test %s", name));
    endcase
  endtask

  task start_feeds();
    foreach (feeds[index]) begin
      automatic int port = index;
      fork
        feeds[port].run();
      join_none
    end
  endtask

  function realtime sim_at(real ns);
    return env.model.time_origin + (ns - env.model.ns_origin) / env.model.ns_per_cycle
        * env.model.core_period;
  endfunction

  function real cycle_start(longint cycle);
    return real'(cycle) * real'(tt.cycle_len);
  endfunction

  // the frame's start character leaves the driver at due, give or take the frame ahead of it
  function void send_tt_at(int port, hg_frame frame, real due_ns);
    feeds[port].add(frame, sim_at(due_ns));
  endfunction

  task wait_ns(real at_ns);
    realtime target = sim_at(at_ns);
    if (target > $realtime) #(target - $realtime);
  endtask

  task wait_feeds_idle();
    foreach (feeds[port]) while (!feeds[port].idle()) #(100000.0);
  endtask

  task stop_feeds();
    foreach (feeds[port]) begin
      feeds[port].be_on   = 1'b0;
      feeds[port].running = 1'b0;
    end
  endtask

  task read_free(output bit [31:0] value);
    env.bus.read(RegFreeCells, value);
  endtask

  task setup(longint unsigned cycle_len);
    env.api.calibrate_time();
    if (tt.trace)
      $display(
          "tt: switch time %.1f ns at %.1f ns of simulation",
          env.model.ns_origin,
          env.model.time_origin / 1000.0
      );
    sched.set_cycle_len(cycle_len);
    read_free(idle_free);
    start_feeds();
  endtask

  task finish(int streams[$]);
    int mismatches;
    bit [31:0] free_now;
    env.drain(400000000.0);
    if (tt.slot_frames() != 0)
      tb_error($sformatf("%0d TT frames left in their slots", tt.slot_frames()));
    env.api.check_counters(streams, mismatches);
    tt.check_guard();
    read_free(free_now);
    if (free_now != idle_free)
      tb_error($sformatf("FREE_CELLS reads %0d after the test, %0d before", free_now, idle_free));
  endtask

  function bit [47:0] tt_mac(int stream);
    return stream_mac(stream);
  endfunction

  // a sync frame of the given stored length, correction field at byte 30
  function hg_frame sync_frame(bit [47:0] destination, int source_port, int length,
                               longint unsigned correction);
    hg_bytes_t bytes;
    hg_frame frame;
    int unsigned id = env.next_id++;
    for (int i = 0; i < 6; i++) bytes.push_back(destination[8*i+:8]);
    bytes.push_back(8'h02);
    bytes.push_back(8'h00);
    bytes.push_back(8'h00);
    bytes.push_back(8'h00);
    bytes.push_back(8'h20);
    bytes.push_back(8'(source_port));
    bytes.push_back(8'h88);
    bytes.push_back(8'hb5);
    bytes.push_back(8'h01);
    bytes.push_back(8'h00);
    bytes.push_back(8'h00);
    bytes.push_back(8'h00);
    for (int i = 3; i >= 0; i--) bytes.push_back(8'(id >> (8 * i)));
    for (int i = 7; i >= 0; i--) bytes.push_back(8'(id >> (8 * i)));
    for (int i = 7; i >= 0; i--) bytes.push_back(8'(correction >> (8 * i)));
    while (bytes.size() < length) bytes.push_back(8'($urandom));
    frame = new(bytes);
    frame.id = id;
    return frame;
  endfunction

  // dispatch accuracy with every port busy

  task run_accuracy();
    int cycles;
    longint first_cycle;
    int unsigned offsets[4] = '{1500, 6500, 11500, 16500};
    int streams[$];
    int be_offered;
    int be_forwarded;
    int be_refused;
    int be_copies;
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 75;
    setup(20000);

    // four unicast TT streams per port, the first served before its window
    for (int port = 0; port < MacPorts; port++) begin
      for (int k = 0; k < 4; k++) begin
        int stream = 200 + 8 * k + port;
        int unsigned offset = offsets[k] + 150 * port;
        int unsigned open = k == 0 ? 12000 : offset - 6000;
        sched.add_tt_stream(0, stream, 9'(1 << port), 1522, open, open + 4000, tt_mac(stream));
        tt.tables[0][port].push_back('{offset: offset, stream: stream, next_cycle: 1'b0});
        streams.push_back(stream);
      end
    end

    // two multicast TT streams on four ports each
    sched.add_tt_stream(0, 240, 9'h069, 1522, 12500, 16500, tt_mac(240));
    sched.add_tt_stream(0, 241, 9'h096, 1522, 12500, 16500, tt_mac(241));
    streams.push_back(240);
    streams.push_back(241);
    for (int port = 0; port < MacPorts; port++)
      tt.tables[0][port].push_back('{offset: 19000 + 50 * port,
                                   stream: port inside {0, 3, 5, 6} ? 240 : 241, next_cycle: 1'b0
                                   });

    // best effort at line rate, port p to port p + 1
    tests.add_port_streams();
    for (int port = 0; port < MacPorts; port++) streams.push_back(100 + port);

    // the guards and TT frames of every egress port's entries can hold back the BE0 load of its
    // source
    env.model.buffer_may_drop = 1'b1;
    sched.load_tables(0);
    sched.validate_and_compare(0);

    first_cycle = tt.cycle_of(sched.now_ns()) + 2;
    for (int port = 0; port < MacPorts; port++) begin
      feeds[port].be_mac = stream_mac(100 + (port + 1) % MacPorts);
      feeds[port].be_on  = 1'b1;
    end
    sched.start(0, cycle_start(first_cycle) + 500.0);

    // one frame per stream and cycle, early in its window
    for (longint cycle = first_cycle; cycle < first_cycle + cycles; cycle++) begin
      real base = cycle_start(cycle);
      for (int port = 0; port < MacPorts; port++) begin
        for (int k = 0; k < 4; k++) begin
          int  stream = 200 + 8 * k + port;
          int  source = (port + 2 + k) % MacPorts;
          real due = base + real'(env.model.streams[0][stream].window_open) + 200.0;
          due += real'($urandom_range(600));
          send_tt_at(source, env.make_frame(tt_mac(stream), source, $urandom_range(1500, 60)), due);
        end
      end
      send_tt_at(1, env.make_frame(tt_mac(240), 1, 60 + $urandom_range(200)), base + 12800.0);
      send_tt_at(6, env.make_frame(tt_mac(241), 6, 60 + $urandom_range(200)), base + 13100.0);
    end

    // the last frames before their windows leave in the cycle after the last one
    wait_ns(cycle_start(first_cycle + cycles) + 4000.0);
    sched.stop(cycle_start(first_cycle + cycles) + 4000.0);
    stop_feeds();
    finish(streams);
    tests.check_link_errors();
    tests.stream_figures('{100, 101, 102, 103, 104, 105, 106, 107}, be_offered, be_forwarded,
                         be_refused, be_copies);
    tests.check_captured(be_copies + int'(tt.launched.sum()), "BE copies and TT frames");
    tests.results = $sformatf(
        {
          "%0d TT frames sent in %0d cycles of 20 us, core clock %.0f ppm, worst start error per ",
          "port (frames early/late ns) %s, guard checked at %0d entries (closest lower-class end ",
          "%.1f ns before an entry), BE frames offered %0d, forwarded %0d, refused by buffer ",
          "admission %0d"
        },
        tt.launched.sum(),
        cycles,
        (env.model.core_period / 1739.1304347826087 - 1.0) * 1.0e6,
        tt.accuracy_text(),
        tt.guard_checked,
        tt.closest_end,
        be_offered,
        be_forwarded,
        be_refused
    );
    if (tt.launched.sum() < 2000) tb_error($sformatf("only %0d TT frames", tt.launched.sum()));
  endtask

  // lower classes offered just ahead of entries

  task run_guard();
    int lengths[3] = '{60, 1514, 9212};
    int classes[4] = '{0, 5, ClassRc0, ClassRc1};
    int unsigned offsets[4] = '{12000, 27000, 38000, 39300};
    int unsigned opens[4] = '{1000, 12000, 14000, 15000};
    int unsigned closes[4] = '{8000, 20000, 24000, 25000};
    int streams[$];
    int cycles;
    longint first_cycle;
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 32;
    setup(50000);
    tt.check_sync = 1'b1;

    // four TT streams from port 7 into port 3, the last two entries back to back
    for (int k = 0; k < 4; k++) begin
      int stream = 500 + k;
      sched.add_tt_stream(0, stream, 9'h008, 1522, opens[k], closes[k], tt_mac(stream));
      tt.tables[0][3].push_back('{offset: offsets[k], stream: stream, next_cycle: 1'b0});
      streams.push_back(stream);
    end

    // one lower-class stream per class into port 3, and a BE1 backlog of jumbo frames
    foreach (classes[c]) begin
      env.api.add_stream(stream_mac(520 + c), 12'd1, 520 + c, classes[c], 9'h008);
      streams.push_back(520 + c);
    end
    env.api.add_stream(stream_mac(530), 12'd1, 530, 1, 9'h008);
    streams.push_back(530);
    sched.load_tables(0);
    sched.validate_and_compare(0);

    first_cycle = tt.cycle_of(sched.now_ns()) + 2;
    sched.start(0, cycle_start(first_cycle) + 500.0);

    // even cycles sweep minimum-size sync frames across the guard of each entry, odd cycles
    // offer 64, 1,518 and 9,216-byte frames of every class ahead of the entries behind a backlog
    for (longint cycle = first_cycle; cycle < first_cycle + cycles; cycle++) begin
      int round = int'(cycle - first_cycle);
      for (int k = 0; k < 4; k++) begin
        real entry_ns = cycle_start(cycle) + real'(offsets[k]);
        real due = cycle_start(cycle) + real'(opens[k]) + 300.0;
        int  tt_length = k >= 2 ? 1514 : 60 + (97 * round) % 1400;

        // the frames of 501 are sync frames, whose correction takes the entry time
        if (k == 1) send_tt_at(7, sync_frame(tt_mac(501), 7, tt_length, 64'(round) << 20), due);
        else send_tt_at(7, env.make_frame(tt_mac(500 + k), 7, tt_length), due);
        if (round % 2 == 0) begin
          // ends projected from 40 ns past the entry to 360 ns ahead of it, taking no
          // admission delay, in steps of 3.1 ns over the run
          for (int j = 0; j < 2; j++) begin
            int  c = (round / 2 + k + j) % 4;
            int  step = (round / 2) * 8 + k * 2 + j;
            real lead = real'(tt_wire_ns(60) + 160) - 40.0 + 3.1 * real'(step % 130);
            send_tt_at(4 + j, sync_frame(stream_mac(520 + c), 4 + j, 60, 64'(step) << 16),
                       entry_ns - lead - 0.8 * 72.0);
          end
        end else if (k < 3) begin
          for (int j = 0; j < 2; j++) begin
            int  c = (round / 2 + k + 2 * j) % 4;
            int  length = lengths[(round/2+c+k)%3];
            real lead = real'(tt_wire_ns(length) + 180) - 300.0;
            lead += real'((round * 3 + k) % 24) * 37.0 + 11.0 * c;
            send_tt_at(c, env.make_frame(stream_mac(520 + c), c, length),
                       entry_ns - lead - 0.8 * real'(length + 12));
          end
          send_tt_at(5, sync_frame(stream_mac(522 + k % 2), 5, 90, 64'(round)), entry_ns - 3000.0);
        end
      end
      if (round % 2 == 1) begin
        send_tt_at(6, env.make_frame(stream_mac(530), 6, 9212), cycle_start(cycle) + 2000.0);
        send_tt_at(6, env.make_frame(stream_mac(530), 6, 4000), cycle_start(cycle) + 2100.0);
      end
    end

    wait_ns(cycle_start(first_cycle + cycles) + 5000.0);
    wait_feeds_idle();
    wait_ns(cycle_start(tt.cycle_of(sched.now_ns()) + 1) + 45000.0);
    sched.stop(cycle_start(tt.cycle_of(sched.now_ns())) + 45000.0);
    stop_feeds();
    finish(streams);
    tests.check_link_errors();
    tests.results = $sformatf(
        {
          "%0d TT frames, worst start error (frames early/late ns) %s, guard checked at %0d entries, ",
          "closest lower-class end %.1f ns before an entry, ",
          "%0d sync frames with residence time within %.1f ns of the wire"
        },
        tt.launched.sum(),
        tt.accuracy_text(),
        tt.guard_checked,
        tt.closest_end,
        tt.sync_checked,
        tt.worst_residence
    );
    if (tt.sync_checked == 0) tb_error("no sync frame was checked");
  endtask

  // lower-class frames that fit no gap

  task run_gap_drop();
    int streams[$];
    int drops = 0;
    int other_frames = 0;
    real start_ns;
    real stop_ns;
    int code;
    int result;
    hg_stream_rec_t record = '{default: 0};
    setup(1000000);

    // a thousand single-entry TT streams 1 us apart on port 4, records written with only the
    // window arguments changing
    record.valid = 1'b1;
    record.class_code = ClassTt;
    record.port_mask = 9'h010;
    record.max_len = 64;
    env.api.write_stream(0, 1000, record, code);
    for (int i = 0; i < 1000; i++) begin
      record.window_open  = 1000 * i + 600;
      record.window_close = 1000 * i + 650;
      env.bus.write(RegTblStream, 32'(1000 + i));
      env.bus.write(RegTblRecWindowOpen, record.window_open);
      env.bus.write(RegTblRecWindowClose, record.window_close);
      env.api.table_command(TblStreamWrite, 0, code, result);
      if (code != TblOk) tb_error($sformatf("STREAM_WRITE %0d: status %0d", 1000 + i, code));
      env.model.streams[0][1000+i] = record;
      tt.tables[0][4].push_back('{offset: 1000 * i + 500, stream: 1000 + i, next_cycle: 1'b0});
    end
    env.api.add_stream(stream_mac(600), 12'd1, 600, 0, 9'h010);
    env.api.add_stream(stream_mac(601), 12'd1, 601, 3, 9'h010);
    env.api.add_stream(stream_mac(602), 12'd1, 602, 0, 9'h020);
    env.api.add_stream(stream_mac(603), 12'd1, 603, 0, 9'h040);
    streams = '{600, 601, 602, 603};
    sched.load_tables(0);
    sched.validate_and_compare(0);

    // start so that the start margin ends halfway between two entries, and stop halfway
    // between two handling times
    begin
      real base = cycle_start(tt.cycle_of(sched.now_ns()));
      int  entry = int'($floor((sched.now_ns() - base) / 1000.0)) + 3;
      if (entry > 400) begin
        base += 1000000.0;
        entry = 1;
      end
      start_ns = base + 1000.0 * entry + 712.0;
      stop_ns  = base + 1000.0 * (entry + 400) + 744.0;
    end
    sched.start(0, start_ns);

    // port 1 sends 1,518-byte heads among frames that fit, ports 2 and 3 run at line rate
    // into ports 5 and 6, which have no table
    for (int i = 0; i < 12; i++) begin
      real due = start_ns + 20000.0 + 25000.0 * i;
      send_tt_at(1, env.make_frame(stream_mac(600), 1, 1514), due);
      send_tt_at(1, env.make_frame(stream_mac(600), 1, 400 + 13 * i), due + 50.0);
      send_tt_at(1, env.make_frame(stream_mac(601), 1, 1100), due + 100.0);
      send_tt_at(1, env.make_frame(stream_mac(600), 1, 60), due + 150.0);
      drops++;
    end
    feeds[2].be_mac = stream_mac(602);
    feeds[3].be_mac = stream_mac(603);
    feeds[2].be_min = 1514;
    feeds[3].be_min = 60;
    feeds[2].be_on  = 1'b1;
    feeds[3].be_on  = 1'b1;
    foreach (env.monitors[port]) env.monitors[port].reset_window();

    wait_ns(stop_ns - 20000.0);
    feeds[2].be_on = 1'b0;
    feeds[3].be_on = 1'b0;
    sched.stop(stop_ns);
    stop_feeds();
    finish(streams);
    tests.check_link_errors();
    other_frames = env.monitors[5].window_frames + env.monitors[6].window_frames;
    tests.results = $sformatf(
        {
          "1000 entries 1 us apart on port 4, largest gap %0d ns, gap drops %0d of %0d offered, ",
          "empty entries %0d, port 5 and 6 frames %0d at %.3f and %.3f Mframes/s, guard checked at %0d entries"
        },
        tt.largest_gap[0][4],
        tt.gap_drops[4].frames,
        drops,
        tt.empty[4].frames,
        other_frames,
        env.monitors[5].window_mfps(),
        env.monitors[6].window_mfps(),
        tt.guard_checked
    );
    if (tt.gap_drops[4].frames != drops)
      tb_error($sformatf("model predicts %0d gap drops, %0d offered", tt.gap_drops[4].frames, drops
               ));
    if (feeds[2].be_sent != env.monitors[5].window_frames || feeds[3].be_sent != env.monitors[6].window_frames)
      tb_error("ports 5 and 6 lost frames");
  endtask

  // An empty table leaves the cycle less 128 ns as the usable gap, so in a
  // 6,000 ns cycle a stored length of 7,303 bytes still fits and 7,304 does
  // not, while LARGEST_GAP reads all ones.
  task run_empty_gap();
    int streams[$] = '{610, 611};
    int lengths[$] = '{7303, 7304, 1514, 9212, 7303, 60, 7304, 7303};
    real start_ns;
    real stop_ns;
    int fits = 0;
    setup(6000);

    env.api.add_stream(stream_mac(610), 12'd1, 610, 0, 9'h020);
    env.api.add_stream(stream_mac(611), 12'd1, 611, 2, 9'h040);
    sched.load_tables(0);
    sched.validate_and_compare(0);
    start_ns = cycle_start(tt.cycle_of(sched.now_ns()) + 4) + 3000.0;
    sched.start(0, start_ns);

    // one head at a time into port 5, and the same lengths into port 6 nearly back to back,
    // so that heads to be dropped wait behind frames that fit
    foreach (lengths[i]) begin
      send_tt_at(1, env.make_frame(stream_mac(610), 1, lengths[i]), start_ns + 20000.0 + 30000.0 * i);
      send_tt_at(2, env.make_frame(stream_mac(611), 2, lengths[i]), start_ns + 20000.0 + 8000.0 * i);
      if (tt_wire_ns(lengths[i]) + TtGapNs + TtLaunchErrorNs <= 6000 - 128) fits++;
    end

    stop_ns = start_ns + 20000.0 + 30000.0 * lengths.size() + 40000.0;
    wait_ns(stop_ns - 1000.0);
    sched.stop(stop_ns);
    stop_feeds();
    finish(streams);
    tests.check_link_errors();
    tests.results = $sformatf(
        "6,000 ns cycle with empty tables, %0d of %0d frames fit per port, gap drops %0d and %0d",
        fits,
        lengths.size(),
        tt.gap_drops[5].frames,
        tt.gap_drops[6].frames
    );
    if (tt.gap_drops[5].frames != lengths.size() - fits || tt.gap_drops[6].frames != lengths.size() - fits)
      tb_error($sformatf("model predicts %0d and %0d gap drops, %0d offered on each port",
                         tt.gap_drops[5].frames, tt.gap_drops[6].frames, lengths.size() - fits));
  endtask

  // late, full, empty, window, unsynchronized and scrubbed

  task run_late_full_empty();
    int streams[$] = '{300, 301, 302, 303};
    longint first_cycle;
    real base;
    bit [31:0] value;
    hg_stream_rec_t record;
    int code;
    hg_sync_close_points closes = new(env.model);
    setup(100000);

    sched.add_tt_stream(0, 300, 9'h004, 1522, 10000, 40000, tt_mac(300));
    sched.add_tt_stream(0, 301, 9'h004, 1522, 20000, 50000, tt_mac(301));
    sched.add_tt_stream(0, 302, 9'h00c, 1522, 30000, 60000, tt_mac(302));
    sched.add_tt_stream(0, 303, 9'h004, 1522, 65000, 70000, tt_mac(303));
    tt.tables[0][2].push_back('{offset: 5000, stream: 303, next_cycle: 1'b0});
    tt.tables[0][2].push_back('{offset: 60000, stream: 300, next_cycle: 1'b0});
    tt.tables[0][2].push_back('{offset: 80000, stream: 301, next_cycle: 1'b0});
    tt.tables[0][2].push_back('{offset: 90000, stream: 302, next_cycle: 1'b0});
    tt.tables[0][3].push_back('{offset: 90000, stream: 302, next_cycle: 1'b0});
    sched.load_tables(0);
    sched.validate_and_compare(0);

    first_cycle = tt.cycle_of(sched.now_ns()) + 1;
    sched.start(0, cycle_start(first_cycle) + 1000.0);

    // in the first cycle one frame of 300 is sent, the third of three frames of 301 finds the
    // slot full, and one frame of 300 arrives outside its window and one is too long
    base = cycle_start(first_cycle);
    send_tt_at(5, env.make_frame(tt_mac(300), 5, 200), base + 12000.0);
    send_tt_at(5, env.make_frame(tt_mac(301), 5, 300), base + 21000.0);
    send_tt_at(5, env.make_frame(tt_mac(301), 5, 1200), base + 23000.0);
    send_tt_at(5, env.make_frame(tt_mac(301), 5, 90), base + 25000.0);
    send_tt_at(5, env.make_frame(tt_mac(300), 5, 100), base + 45000.0);
    send_tt_at(5, env.make_frame(tt_mac(300), 5, 1519), base + 30000.0);

    // two frames of 300 in the second cycle, the second one late in the third cycle
    base = cycle_start(first_cycle + 1);
    send_tt_at(5, env.make_frame(tt_mac(300), 5, 400), base + 15000.0);
    send_tt_at(5, env.make_frame(tt_mac(300), 5, 500), base + 17000.0);

    // stop in the third cycle between the entries of 300 and 301, then fill the slots of 302
    // on ports 2 and 3 in the next cycle and delete the stream
    sched.stop(cycle_start(first_cycle + 2) + 70000.0);
    base = cycle_start(first_cycle + 3);
    send_tt_at(5, env.make_frame(tt_mac(302), 5, 700), base + 35000.0);
    send_tt_at(5, env.make_frame(tt_mac(302), 5, 800), base + 40000.0);
    send_tt_at(5, env.make_frame(tt_mac(302), 5, 900), base + 45000.0);
    wait_ns(base + 65000.0);
    if (tt.slot_frames() != 4)
      tb_error($sformatf("model holds %0d slot frames, expected 4", tt.slot_frames()));
    record = env.model.streams[0][302];
    record.valid = 1'b0;
    env.api.write_stream(0, 302, record, code);
    if (code != TblOk) tb_error($sformatf("STREAM_WRITE 302: status %0d", code));
    tt.scrub(302, record);
    #(150000000.0);

    // one sweep of the scrubber takes at most 100 us
    for (int port = 2; port <= 3; port++) begin
      hg_counter_t counter;
      env.api.read_counter(1, EgressKinds * port + KindScrubbed, counter);
      if (counter.frames != tt.scrubbed[port].frames || counter.bytes != tt.scrubbed[port].bytes)
        tb_error($sformatf(
                 "port %0d: SCRUBBED %0d frames %0d bytes 150 us after the delete, expected %0d/%0d",
                 port,
                 counter.frames,
                 counter.bytes,
                 tt.scrubbed[port].frames,
                 tt.scrubbed[port].bytes
                 ));
    end
    read_free(value);
    if (value != idle_free)
      tb_error($sformatf("FREE_CELLS reads %0d after the scrub, %0d idle", value, idle_free));

    // drop the entries of 302 and validate again, then leave a frame of 301 in its slot
    // across the start, which its next entry discards as late
    void'(tt.tables[0][2].pop_back());
    tt.tables[0][3].delete();
    env.bus.write(reg_table_length(0, 2), 3);
    env.bus.write(reg_table_length(0, 3), 0);
    sched.validate_and_compare(0);
    base = cycle_start(tt.cycle_of(sched.now_ns()) + 1);
    send_tt_at(5, env.make_frame(tt_mac(301), 5, 150), base + 25000.0);
    sched.start(0, base + 100000.0 + 1000.0);

    // synchronization turned on without masters after a frame of 300 is in its slot: the frame
    // is still sent, entries keep counting, and new TT frames are refused
    base += 100000.0;
    send_tt_at(5, env.make_frame(tt_mac(300), 5, 250), base + 15000.0);
    wait_ns(base + 30000.0);
    sched.write_control(1'b1, 0, 1'b1);
    closes.enabled();
    tt.synced = 1'b0;
    env.bus.read(RegStatus, value);
    if (value[1]) tb_error("STATUS.SYNCED with synchronization on and no master");
    send_tt_at(5, env.make_frame(tt_mac(301), 5, 100), base + 45000.0);
    send_tt_at(5, env.make_frame(tt_mac(300), 5, 100), base + 112000.0);
    wait_ns(base + 130000.0);
    sched.write_control(1'b0, 0, 1'b1);
    closes.disabled();
    env.api.sync_prediction = closes;
    tt.synced = 1'b1;
    sched.stop(base + 170000.0);
    stop_feeds();
    finish(streams);
    tests.results = $sformatf(
        "port 2: late %0d, empty %0d, scrubbed %0d; port 3: empty %0d, scrubbed %0d; ingress window %0d, slot full %0d, unsync %0d, length %0d",
        tt.late[2].frames,
        tt.empty[2].frames,
        tt.scrubbed[2].frames,
        tt.empty[3].frames,
        tt.scrubbed[3].frames,
        env.model.count_final(
            ReasonTtWindow
        ),
        env.model.count_final(
            ReasonTtSlotFull
        ),
        env.model.count_final(
            ReasonTtUnsync
        ),
        env.model.count_final(
            ReasonTtLength
        )
    );
  endtask

  // windows against entries (the validator) and entries before their windows

  task check_validation(int bank, int code, int port, int index, string what);
    bit [31:0] result;
    sched.validate(bank, result);
    if (result[3:0] != code || (code != 0 && (result[15:12] != port || result[27:16] != index)))
      tb_error($sformatf(
               "%s: VALIDATE_RESULT 0x%08x, expected code %0d port %0d index %0d",
               what,
               result,
               code,
               port,
               index
               ));
  endtask

  task run_window_wrap();
    int unsigned interval_end;
    int streams[$] = '{410, 411, 412};
    longint first_cycle;
    int cycles = 6;
    int wrapped = 0;
    setup(100000);

    // a window that closes after its entry, and one whose interval just reaches it
    interval_end = 40000 + tt_wire_ns(1522 - 4) + TtAdmissionNs + TtLeadNs;
    sched.add_tt_stream(1, 400, 9'h001, 1522, 10000, 40000);
    sched.write_entry(1, 0, 0, 35000, 400);
    env.bus.write(reg_table_length(1, 0), 1);
    check_validation(1, 10, 0, 0, "entry inside its window");
    sched.write_entry(1, 0, 0, interval_end, 400);
    check_validation(1, 10, 0, 0, "entry at the end of its interval");
    sched.write_entry(1, 0, 0, interval_end + 1, 400);
    check_validation(1, 0, 0, 0, "entry just after its interval");

    // an interval that wraps into the next cycle
    sched.add_tt_stream(1, 400, 9'h001, 9216, 90000, 98000);
    interval_end = 98000 + tt_wire_ns(9216 - 4) + TtAdmissionNs + TtLeadNs - 100000;
    sched.write_entry(1, 0, 0, interval_end, 400);
    check_validation(1, 10, 0, 0, "entry in the wrapped part of its interval");
    sched.write_entry(1, 0, 0, interval_end + 1, 400);
    check_validation(1, 0, 0, 0, "entry just after the wrapped interval");

    // 410 and 411 served before their windows (the window of 410 wraps), 412 after its window
    sched.add_tt_stream(0, 410, 9'h001, 9216, 90000, 98000, tt_mac(410));
    sched.add_tt_stream(0, 411, 9'h001, 1522, 60000, 70000, tt_mac(411));
    sched.add_tt_stream(0, 412, 9'h001, 1522, 20000, 40000, tt_mac(412));
    tt.tables[0][0].push_back('{offset: interval_end + 300, stream: 410, next_cycle: 1'b0});
    tt.tables[0][0].push_back('{offset: 50000, stream: 411, next_cycle: 1'b0});
    tt.tables[0][0].push_back('{offset: 85000, stream: 412, next_cycle: 1'b0});
    sched.load_tables(0);
    sched.validate_and_compare(0);
    for (int i = 0; i < 3; i++)
      if (tt.tables[0][0][i].next_cycle != (i < 2))
        tb_error("model next_cycle differs from the plan");

    first_cycle = tt.cycle_of(sched.now_ns()) + 1;
    sched.start(0, cycle_start(first_cycle) + 1000.0);
    for (longint cycle = first_cycle; cycle < first_cycle + cycles; cycle++) begin
      real base = cycle_start(cycle);
      int  round = int'(cycle - first_cycle);
      // a jumbo frame that starts late in the window and ends in the next cycle
      send_tt_at(2, env.make_frame(tt_mac(410), 2, round % 2 == 0 ? 9000 : 200),
                 base + 97000.0 - 100.0 * round);
      send_tt_at(3, env.make_frame(tt_mac(411), 3, 100 + 100 * round), base + 65000.0);
      send_tt_at(4, env.make_frame(tt_mac(412), 4, 1000), base + 30000.0);
    end

    wait_ns(cycle_start(first_cycle + cycles) + 60000.0);
    sched.stop(cycle_start(first_cycle + cycles) + 60000.0);
    stop_feeds();
    finish(streams);
    foreach (env.model.expects[i]) begin
      hg_expect outcome = env.model.expects[i];
      if (outcome.stream == 410 && outcome.delivered[0]) wrapped++;
    end
    tests.results = $sformatf(
        "wrapped window frames sent in the cycle after arrival %0d of %0d, TT frames %0d, errors (early/late ns) %s",
        wrapped,
        cycles,
        tt.launched.sum(),
        tt.accuracy_text()
    );
    if (wrapped != cycles) tb_error($sformatf("%0d of %0d wrapped frames sent", wrapped, cycles));
  endtask
endclass
