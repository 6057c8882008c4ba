localparam int unsigned RC_POOL = 8;

int unsigned check_errors;
int unsigned pool_stream[RC_POOL];
hg_stream_rec_t pool_record[RC_POOL];

// The checks are static methods of a class because Verilator would otherwise
// inline every task at each call site, and the initial process would take
// minutes to compile.
class bench;

  // records and frames
  static function hg_port_mask_t random_mask();
    return hg_port_mask_t'($urandom_range(511, 1));
  endfunction

  static function hg_stream_rec_t be_record(hg_class_e tclass, hg_port_mask_t mask);
    hg_stream_rec_t record;
    record.valid        = 1'b1;
    record.tclass       = tclass;
    record.port_mask    = mask;
    record.pcp_rewrite  = 1'($urandom_range(1));
    record.pcp          = 3'($urandom_range(7));
    record.max_len      = hg_len_t'($urandom_range(16383));
    record.window_open  = hg_cycle_ns_t'($urandom_range(500_000));
    record.window_close = hg_cycle_ns_t'($urandom_range(999_999, 500_000));
    record.rc_interval  = $urandom;
    record.rc_jitter    = $urandom;
    return record;
  endfunction

  static function hg_stream_rec_t rc_record(hg_class_e tclass, int unsigned interval,
                                            int unsigned jitter);
    hg_stream_rec_t record = be_record(tclass, random_mask());
    record.rc_interval = interval;
    record.rc_jitter   = jitter;
    return record;
  endfunction

  static function hg_stream_rec_t tt_record(int unsigned max_len, int unsigned open,
                                            int unsigned close);
    hg_stream_rec_t record = be_record(HG_TC_TT, hg_port_mask_t'($urandom_range(255, 1)));
    record.max_len      = hg_len_t'(max_len);
    record.window_open  = hg_cycle_ns_t'(open);
    record.window_close = hg_cycle_ns_t'(close);
    return record;
  endfunction

  static function void set_arrival(frame_c frame, longint continuous);
    frame.rec.arrival.continuous_ns = hg_ns_t'(continuous);
    frame.rec.arrival.ns            = hg_ns_t'(continuous + offset_ns);
  endfunction

  static function frame_c make_frame(int unsigned port, int unsigned stream, hg_stream_rec_t record,
                                     int unsigned length);
    frame_c      frame = new();
    int unsigned cells = (length + HG_CELL_BYTES - 1) / HG_CELL_BYTES;
    frame.id                    = next_id++;
    frame.rec                   = '0;
    frame.rec.port              = hg_port_t'(port);
    frame.rec.status            = HG_RX_OK;
    frame.rec.hit               = 1'b1;
    frame.rec.stream            = hg_stream_t'(stream % STREAMS);
    frame.rec.rec               = record;
    frame.rec.pcp               = 3'($urandom_range(7));
    frame.rec.is_sync           = $urandom_range(7) == 0;
    frame.rec.length            = hg_len_t'(length);
    frame.rec.chain.head        = hg_cell_t'(frame.id);
    frame.rec.chain.tail        = hg_cell_t'($urandom);
    frame.rec.chain.cells       = hg_cell_count_t'(cells);
    frame.rec.arrival.cycle_valid = 1'b1;
    frame.rec.arrival.cycle_num = $urandom;
    frame.rec.arrival.cycle_ns  = hg_cycle_ns_t'($urandom_range(999_999));
    if (record.tclass == HG_TC_TT && record.window_close >= record.window_open) begin
      frame.rec.arrival.cycle_ns = record.window_open +
          hg_cycle_ns_t'($urandom_range(record.window_close - record.window_open));
    end
    set_arrival(frame, now_ns - 40);
    frame.refuse = '0;
    return frame;
  endfunction

  static function void send(frame_c frame);
    port_queue[frame.rec.port].push_back(frame);
  endfunction

  static function void expect_send(frame_c frame, hg_in_reason_e reason);
    frame.expect_valid  = 1'b1;
    frame.expect_reason = reason;
    send(frame);
  endfunction

  static function int unsigned queued();
    int unsigned total = 0;
    for (int port = 0; port < HG_PORTS; port++) total += port_queue[port].size();
    return total;
  endfunction

  static function bit quiet();
    return queued() == 0 && eof_valid == '0 && evaluated == admitted.size()
        && responses.size() == 0 && free_due.size() == 0 && stream_due.size() == 0;
  endfunction

  static task wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  static task drain();
    int unsigned guard = 0;
    while (!quiet() && guard < 20_000) begin
      @(posedge clk);
      guard++;
    end
    if (!quiet()) begin
      error("traffic did not drain");
      for (int port = 0; port < HG_PORTS; port++) port_queue[port].delete();
      evaluated = admitted.size();
      free_due.delete();
      stream_due.delete();
      responses.delete();
    end
    wait_cycles(4);
  endtask

  // fast time
  static task advance(longint span, longint step);
    step_ns = step;
    wait_cycles(int'(span / step));
    step_ns = 2;
    wait_cycles(2);
  endtask

  static task set_readies(int unsigned percent);
    free_percent   = percent;
    in_percent     = percent;
    stream_percent = percent;
  endtask

  // a bucket changes only while no frame is in flight, and it passes through
  // the disabled state so that it starts full
  static task configure_rate(int unsigned bank, int unsigned port, bit enable, int unsigned rate,
                             int unsigned burst);
    be_rate[bank][port] = '{enable: 1'b0, rate: 24'(rate), burst: 24'(burst)};
    wait_cycles(3);
    be_rate[bank][port].enable = enable;
    wait_cycles(3);
  endtask

  static task disable_rates();
    for (int bank = 0; bank < 2; bank++) begin
      for (int port = 0; port < HG_PORTS; port++) begin
        be_rate[bank][port] = '{enable: 1'b0, rate: '0, burst: 24'd16384};
      end
    end
    wait_cycles(3);
  endtask

  // named checks
  static function void begin_check(string name);
    check_name   = name;
    check_errors = errors;
    $display("[%0d] %s", cycle, name);
  endfunction

  static function void require(bit condition, string what);
    if (!condition) error(what);
  endfunction

  static function void end_check(string detail);
    if (errors == check_errors) begin
      passed++;
      $display("PASS %s: %s", check_name, detail);
    end else begin
      failed++;
      $display("FAIL %s: %s", check_name, detail);
    end
  endfunction

  static task reset_dut();
    rst_n = 1'b0;
    taken = '0;
    wait_cycles(3);
    model::clear();
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // frames offered from the first cycle wait for the state sweep
  static task check_init();
    longint released;
    longint waited;
    begin_check("init_sweep");
    for (int port = 0; port < HG_PORTS; port++) begin
      expect_send(make_frame(port, port, be_record(HG_TC_BE0, random_mask()), 60), HG_IN_FORWARDED);
    end
    reset_dut();
    released = cycle;
    while (!init_done && cycle - released < 2 * STREAMS + 64) @(posedge clk);
    waited = cycle - released;
    require(init_done, "no init_done");
    require(waited <= STREAMS + 16, $sformatf("init took %0d cycles", waited));
    drain();
    end_check($sformatf("ready %0d cycles after reset", waited));
  endtask

  // one frame for each reason, each also failing every later check it can
  static task check_reasons();
    hg_stream_rec_t tt;
    hg_stream_rec_t rc;
    frame_c         frame;
    int unsigned    seen;
    begin_check("drop_reasons_in_order");
    configure_rate(1, 1, 1'b1, 0, 100);
    tt = tt_record(1000, 200_000, 300_000);
    tt.port_mask = 9'h00e;
    rc = rc_record(HG_TC_RC0, 1_000_000, 0);

    for (int status = 1; status <= 5; status++) begin
      frame = make_frame(0, 2, tt, 997);
      frame.rec.status = hg_rx_status_e'(status);
      frame.rec.hit = 1'b0;
      frame.rec.rec.valid = 1'b0;
      frame.rec.arrival.cycle_ns = 300_001;
      frame.rec.chain.denied = 1'b1;
      expect_send(frame, model::status_reason(hg_rx_status_e'(status)));
    end
    frame = make_frame(0, 2, tt, 997);
    frame.rec.hit = 1'b0;
    frame.rec.rec.valid = 1'b0;
    frame.rec.chain.cells = '0;
    frame.rec.chain.denied = 1'b1;
    expect_send(frame, HG_IN_MISS);
    for (int variant = 0; variant < 3; variant++) begin
      frame = make_frame(1, 2, tt, 997);
      if (variant == 0) frame.rec.rec.valid = 1'b0;
      if (variant == 1) frame.rec.rec.port_mask = '0;
      if (variant == 2) frame.rec.rec.port_mask[HG_HOST_PORT] = 1'b1;
      frame.rec.arrival.cycle_ns = 100;
      frame.rec.chain.denied = 1'b1;
      expect_send(frame, HG_IN_STREAM_INVALID);
    end
    drain();

    synced = 1'b0;
    wait_cycles(3);
    frame = make_frame(2, 2, tt, 997);
    frame.rec.arrival.cycle_ns = 300_001;
    frame.rec.chain.denied = 1'b1;
    expect_send(frame, HG_IN_TT_UNSYNC);
    expect_send(make_frame(2, 0, be_record(HG_TC_BE5, 9'h100), 64), HG_IN_FORWARDED);
    drain();
    synced = 1'b1;
    wait_cycles(3);

    frame = make_frame(3, 2, tt, 997);
    frame.rec.arrival.cycle_ns = 300_001;
    frame.rec.chain.denied = 1'b1;
    expect_send(frame, HG_IN_TT_LENGTH);
    for (int side = 0; side < 2; side++) begin
      frame = make_frame(3, 2, tt, 996);
      frame.rec.arrival.cycle_ns = side ? 300_001 : 199_999;
      frame.rec.chain.denied = 1'b1;
      expect_send(frame, HG_IN_TT_WINDOW);
    end
    frame = make_frame(3, 2, tt, 996);
    frame.rec.arrival.cycle_ns = 300_000;
    frame.rec.chain.denied = 1'b1;
    frame.rec.chain.cells = 8'd3;
    expect_send(frame, HG_IN_BUFFER);
    frame = make_frame(3, 2, tt, 996);
    frame.refuse = 8'hff;
    expect_send(frame, HG_IN_TT_SLOT_FULL);
    frame = make_frame(3, 2, tt, 996);
    frame.refuse = 8'h04;
    expect_send(frame, HG_IN_FORWARDED);
    frame = make_frame(3, 2, tt, 996);
    frame.rec.arrival.cycle_ns = 200_000;
    expect_send(frame, HG_IN_FORWARDED);

    // the first RC frame conforms and counts as BUFFER, the early second one
    // is policed although its buffer was refused too
    frame = make_frame(4, 1, rc, 300);
    frame.rec.chain.denied = 1'b1;
    expect_send(frame, HG_IN_BUFFER);
    frame = make_frame(4, 1, rc, 300);
    frame.rec.chain.denied = 1'b1;
    expect_send(frame, HG_IN_RC_POLICED);

    frame = make_frame(1, 0, be_record(HG_TC_BE3, 9'h010), 101);
    frame.rec.epoch = 1'b1;
    frame.rec.chain.denied = 1'b1;
    expect_send(frame, HG_IN_BE_RATE);
    frame = make_frame(1, 0, be_record(HG_TC_BE3, 9'h010), 100);
    frame.rec.epoch = 1'b1;
    frame.rec.chain.denied = 1'b1;
    expect_send(frame, HG_IN_BUFFER);
    frame = make_frame(1, 0, be_record(HG_TC_BE3, 9'h010), 60);
    frame.rec.epoch = 1'b1;
    expect_send(frame, HG_IN_BE_RATE);

    // every class forwarded
    for (int tclass = 0; tclass <= 5; tclass++) begin
      expect_send(make_frame(5, 0, be_record(hg_class_e'(tclass), random_mask()), 60 + tclass),
                  HG_IN_FORWARDED);
    end
    expect_send(make_frame(6, 3, rc_record(HG_TC_RC0, 100, 0), 80), HG_IN_FORWARDED);
    expect_send(make_frame(6, 4, rc_record(HG_TC_RC1, 100, 0), 80), HG_IN_FORWARDED);
    drain();
    configure_rate(1, 1, 1'b0, 0, 16384);

    seen = 0;
    for (int reason = 0; reason < 15; reason++) seen += reason_count[reason] != 0;
    require(seen == 15, $sformatf("%0d of 15 reasons seen", seen));
    end_check($sformatf("%0d reasons", seen));
  endtask

  // one RC stream on several ports, taken in consecutive cycles
  static task check_rc_ports();
    localparam longint INTERVAL = 20_000;
    localparam longint JITTER = 12_000;
    int unsigned    streams                               [2];
    hg_stream_rec_t records                               [2];
    int unsigned    ambiguous_start = ambiguous;
    int unsigned    same_start = interlock_same_port;
    int unsigned    other_start = interlock_other_port;
    int unsigned    conform_edge_start = boundary_conform;
    int unsigned    police_edge_start = boundary_police;
    int unsigned    conformed_start = rc_conformed;
    int unsigned    policed_start = rc_policed;
    int unsigned    offers_start = same_cycle_offers;
    string          detail;
    begin_check("rc_several_ports");
    streams[0] = 5;
    streams[1] = 6;
    records[0] = rc_record(HG_TC_RC0, INTERVAL, JITTER);
    records[1] = rc_record(HG_TC_RC1, INTERVAL, JITTER);
    step_ns = 8;
    for (int batch = 0; batch < 120; batch++) begin
      int unsigned mode;
      int unsigned count;
      int unsigned port;
      frame_c      frames[$];
      mode  = batch % 3;
      count = $urandom_range(7, 4);
      port  = $urandom_range(8);
      frames.delete();
      set_readies((batch % 4 == 3) ? 60 : 100);
      wait_cycles($urandom_range(1000, 200));

      // Frames 0 to 2 belong to the first stream and frame 3 to the second.
      // Frame 0 arrives one ns before next - jitter and frame 1 at next -
      // jitter. The batch waits until a recent frame of the first stream
      // conforms, and frame 3 arrives no earlier than next - jitter once that
      // has passed. Neither stream can then reach its next without a frame,
      // so neither could have been made idle, and frame 2 follows an update.
      while (now_ns < rc_next_high[streams[0]] - JITTER + 1000) @(posedge clk);
      for (int k = 0; k < count; k++) begin
        int unsigned which = (k < 3) ? 0 : (k == 3) ? 1 : $urandom_range(1);
        int unsigned stream = streams[which];
        longint      arrival = now_ns - longint'($urandom_range(6000));
        longint      earliest = rc_next_high[stream] - JITTER;
        frame_c      frame;
        if (mode != 2) port = $urandom_range(8);
        frame = make_frame(port, stream, records[which], $urandom_range(1500, 60));
        if (k >= 1 && k <= 3) arrival = now_ns - longint'($urandom_range(500));
        if (k == 3 && arrival < earliest && earliest <= now_ns) arrival = earliest;
        if (k < 2 && !rc_idle[stream] && rc_next_low[stream] == rc_next_high[stream]) begin
          longint boundary = earliest - 1 + k;
          if (boundary <= now_ns && boundary >= now_ns - 6000) arrival = boundary;
        end
        set_arrival(frame, arrival);
        frames.push_back(frame);
      end
      if (mode == 1) begin
        foreach (frames[index]) begin
          send(frames[index]);
          @(posedge clk);
        end
      end else begin
        gate_open = 1'b0;
        foreach (frames[index]) send(frames[index]);
        @(posedge clk);
        gate_open = 1'b1;
      end
      drain();
    end
    step_ns = 2;
    set_readies(100);
    require(ambiguous == ambiguous_start, "ambiguous RC verdicts");
    require(same_cycle_offers > offers_start, "no frames offered in one cycle");
    require(interlock_same_port > same_start, "no back-to-back frames from one port");
    require(interlock_other_port > other_start, "no back-to-back frames from two ports");
    require(boundary_conform > conform_edge_start, "no frame at next - jitter");
    require(boundary_police > police_edge_start, "no frame just before next - jitter");
    detail = $sformatf("%0d conformed, %0d policed", rc_conformed - conformed_start,
                       rc_policed - policed_start);
    end_check($sformatf(
              "%s, %0d right after an update, %0d at the edge",
              detail,
              interlock_same_port + interlock_other_port - same_start - other_start,
              boundary_conform + boundary_police - conform_edge_start - police_edge_start
              ));
  endtask

  // synchronized time steps and host time sets leave RC verdicts alone
  static task check_rc_time_step();
    hg_stream_rec_t record;
    frame_c         frame;
    longint         start;
    begin_check("rc_time_step_and_set");
    step_ns = 2;
    record  = rc_record(HG_TC_RC0, 1_000_000, 0);

    frame   = make_frame(0, 7, record, 200);
    start   = longint'(frame.rec.arrival.continuous_ns);
    expect_send(frame, HG_IN_FORWARDED);
    drain();
    offset_ns += 64'sd5_000_000_000;
    advance(500_000, 100);
    expect_send(make_frame(1, 7, record, 200), HG_IN_RC_POLICED);
    drain();
    offset_ns -= 64'sd1_500_000_000;
    advance(start + 1_020_000 - now_ns, 100);
    frame = make_frame(2, 7, record, 200);
    set_arrival(frame, start + 1_000_000 + 10_000);
    expect_send(frame, HG_IN_FORWARDED);
    drain();

    // several sweep rounds pass after each change of synchronized time
    for (int direction = 0; direction < 2; direction++) begin
      expect_send(make_frame(3, 8 + direction, record, 200), HG_IN_FORWARDED);
      drain();
      offset_ns += direction ? 64'sd1_000_000_000 : -64'sd3_000_000_000;
      advance(600_000, 20);
      expect_send(make_frame(4, 8 + direction, record, 200), HG_IN_RC_POLICED);
      drain();
    end
    end_check($sformatf("synchronized time now %0d s from continuous", offset_ns / 1_000_000_000));
  endtask

  // streams silent for 2.2, 3.0 and 4.0 s of continuous time, with the time
  // bus driven at 20 us a cycle
  static task check_rc_silent();
    hg_stream_rec_t record;
    begin_check("rc_silent_3s");
    record = rc_record(HG_TC_RC1, 1_000_000, 0);
    expect_send(make_frame(0, 12, record, 100), HG_IN_FORWARDED);
    drain();
    advance(64'd1_000_000_000, 20_000);
    expect_send(make_frame(1, 10, record, 100), HG_IN_FORWARDED);
    expect_send(make_frame(1, 10, record, 100), HG_IN_RC_POLICED);
    drain();
    advance(64'd800_000_000, 20_000);
    expect_send(make_frame(3, 11, record, 100), HG_IN_FORWARDED);
    drain();
    advance(64'd2_200_000_000, 20_000);
    expect_send(make_frame(4, 10, record, 100), HG_IN_FORWARDED);
    expect_send(make_frame(5, 11, record, 100), HG_IN_FORWARDED);
    expect_send(make_frame(6, 12, record, 100), HG_IN_FORWARDED);
    expect_send(make_frame(4, 10, record, 100), HG_IN_RC_POLICED);
    drain();
    end_check("silent 2.2 s, 3.0 s and 4.0 s");
  endtask

  // Streams go stale while the time bus runs at 40 us a cycle, and each
  // gets an on-time frame 8 to 10 ms after its next has passed, when the
  // sweep may be about to mark it idle, and an early frame right behind it.
  static task check_rc_sweep();
    localparam longint INTERVAL = 2_000_000;
    localparam int unsigned SWEPT = 16;
    hg_stream_rec_t record;
    longint         due       [SWEPT];
    int unsigned    pairs = 0;
    begin_check("rc_sweep_meets_frames");
    record  = rc_record(HG_TC_RC0, INTERVAL, 0);
    step_ns = 40_000;
    for (int stream = 0; stream < SWEPT; stream++) due[stream] = now_ns + INTERVAL;
    repeat (8000) begin
      @(posedge clk);
      for (int stream = 0; stream < SWEPT; stream++) begin
        if (now_ns >= due[stream]) begin
          int unsigned port = $urandom_range(8);
          frame_c      first = make_frame(port, stream, record, 64);
          frame_c      second = make_frame(port, stream, record, 64);
          set_arrival(first, now_ns - 2000);
          set_arrival(second, now_ns - 1000);
          expect_send(first, HG_IN_FORWARDED);
          expect_send(second, HG_IN_RC_POLICED);
          due[stream] = now_ns - 2000 + INTERVAL + 64'd8_000_000 +
              longint'($urandom_range(2_000_000));
          pairs++;
        end
      end
    end
    drain();

    // let every next pass, so later checks find these streams conforming
    advance(INTERVAL + 64'd1_000_000, 40_000);
    end_check($sformatf("%0d pairs on %0d streams", pairs, SWEPT));
  endtask

  static function frame_c be_frame(int unsigned port, int unsigned bank, int unsigned length);
    frame_c frame = make_frame(
        port, 13, be_record(hg_class_e'($urandom_range(5)), random_mask()), length
    );
    frame.rec.epoch = 1'(bank);
    return frame;
  endfunction

  // offered in time to be taken in cycle when
  static task expect_at(frame_c frame, hg_in_reason_e reason, longint when);
    while (cycle < when - 2) @(negedge clk);
    @(posedge clk);
    set_arrival(frame, now_ns - 40);
    expect_send(frame, reason);
    @(posedge clk);
    @(negedge clk);
    require(frame.taken_cycle == when, $sformatf(
            "frame %0d taken in cycle %0d, not %0d", frame.id, frame.taken_cycle, when));
  endtask

  // buckets checked against rate in 1/65536 byte a cycle and burst in bytes
  static task check_be_arithmetic();
    int unsigned ambiguous_start = ambiguous;
    frame_c      frame;
    longint      start;
    begin_check("be_bucket_arithmetic");
    set_readies(100);
    gap_percent = 0;
    configure_rate(0, 2, 1'b1, 0, 1000);
    configure_rate(1, 2, 1'b1, 0, 500);
    configure_rate(0, 4, 1'b1, 0, 1000);
    configure_rate(1, 5, 1'b1, 24'h018000, 3000);
    configure_rate(0, 6, 1'b1, 24'h000100, 200);

    // no refill, at least the length passes, two banks of one port
    expect_send(be_frame(2, 0, 400), HG_IN_FORWARDED);
    expect_send(be_frame(2, 1, 500), HG_IN_FORWARDED);
    expect_send(be_frame(2, 0, 400), HG_IN_FORWARDED);
    expect_send(be_frame(2, 0, 201), HG_IN_BE_RATE);
    expect_send(be_frame(2, 1, 60), HG_IN_BE_RATE);
    expect_send(be_frame(2, 0, 200), HG_IN_FORWARDED);
    expect_send(be_frame(2, 0, 60), HG_IN_BE_RATE);
    expect_send(be_frame(3, 0, 9000), HG_IN_FORWARDED);

    // a frame refused a buffer still takes its bytes, RC frames take none
    frame = be_frame(4, 0, 700);
    frame.rec.chain.denied = 1'b1;
    expect_send(frame, HG_IN_BUFFER);
    frame = make_frame(4, 14, rc_record(HG_TC_RC0, 0, 100_000_000), 900);
    expect_send(frame, HG_IN_FORWARDED);
    expect_send(be_frame(4, 0, 400), HG_IN_BE_RATE);
    expect_send(be_frame(4, 0, 300), HG_IN_FORWARDED);

    // configured before reset and not used since
    expect_send(be_frame(7, 1, 1500), HG_IN_FORWARDED);
    expect_send(be_frame(7, 1, 60), HG_IN_BE_RATE);
    drain();

    // full again after being disabled
    configure_rate(0, 2, 1'b1, 0, 1000);
    expect_send(be_frame(2, 0, 1000), HG_IN_FORWARDED);
    drain();

    // 1.5 bytes a cycle up to 3000 bytes while bank 1 is active, and no
    // refill while bank 0 is
    active_bank = 1'b1;
    expect_send(be_frame(5, 1, 3000), HG_IN_FORWARDED);
    drain();
    wait_cycles(400);
    expect_send(be_frame(5, 1, 560), HG_IN_FORWARDED);
    expect_send(be_frame(5, 1, 100), HG_IN_BE_RATE);
    drain();
    active_bank = 1'b0;
    wait_cycles(2100);
    expect_send(be_frame(5, 1, 1000), HG_IN_BE_RATE);
    drain();
    active_bank = 1'b1;
    wait_cycles(2100);
    expect_send(be_frame(5, 1, 3000), HG_IN_FORWARDED);
    expect_send(be_frame(5, 1, 60), HG_IN_BE_RATE);
    drain();
    active_bank = 1'b0;

    // 1/256 byte a cycle gives 60 bytes after 15,360 cycles. The two rounds
    // lie 100 cycles apart in the 256-cycle refill pattern, so a fraction
    // kept from the full bucket would show in one of them.
    start = cycle;
    for (int round = 0; round < 2; round++) begin
      longint debit;
      configure_rate(0, 6, 1'b1, 24'h000100, 200);
      debit = cycle + 8;
      debit = debit + ((start + 100 * round - debit) % 256 + 256) % 256;
      expect_at(be_frame(6, 0, 200), HG_IN_FORWARDED, debit);
      expect_at(be_frame(6, 0, 60), HG_IN_BE_RATE, debit + 256 * 60 - 64);
      expect_at(be_frame(6, 0, 60), HG_IN_FORWARDED, debit + 256 * 60 + 64);
      drain();
    end
    disable_rates();
    gap_percent = 20;
    require(ambiguous == ambiguous_start, $sformatf(
            "%0d ambiguous BE verdicts", ambiguous - ambiguous_start));
    end_check("burst, refill 1.5 and 1/256 byte a cycle, banks, inactive bank, disabled");
  endtask

  // frames refused a buffer cell give their chains back, with the free
  // handshake held off most of the time
  static task check_buffer_freed();
    int unsigned frees_start = frees;
    int unsigned expected = 0;
    begin_check("buffer_denied_freed");
    free_percent = 25;
    for (int index = 0; index < 90; index++) begin
      int unsigned    kind = index % 3;
      int unsigned    length = $urandom_range(1514, 60);
      int unsigned    cells = (length + HG_CELL_BYTES - 1) / HG_CELL_BYTES;
      hg_stream_rec_t record;
      frame_c         frame;
      if (kind == 0) record = be_record(hg_class_e'($urandom_range(5)), random_mask());
      if (kind == 1) record = rc_record(hg_class_e'(6 + index % 2), 0, 100_000_000);
      if (kind == 2) record = tt_record(1522, 1000, 900_000);
      frame = make_frame($urandom_range(8), 15 + kind, record, length);
      if (index % 5 == 4) begin
        expect_send(frame, HG_IN_FORWARDED);
      end else begin
        frame.rec.chain.denied = 1'b1;
        frame.rec.chain.cells  = hg_cell_count_t'($urandom_range(cells - 1));
        expected += frame.rec.chain.cells != '0;
        expect_send(frame, HG_IN_BUFFER);
      end
      if (index % 7 == 0) begin
        frame = make_frame($urandom_range(8), 15, record, length);
        frame.rec.status = HG_RX_FCS;
        expected++;
        expect_send(frame, HG_IN_FCS);
      end
      if (index % 3 == 0) wait_cycles($urandom_range(3));
    end
    drain();
    free_percent = 100;
    require(frees - frees_start == expected, $sformatf(
            "%0d frees, expected %0d", frees - frees_start, expected));
    end_check($sformatf("%0d chains freed", frees - frees_start));
  endtask

  // random traffic
  static function frame_c random_frame(int unsigned port);
    int unsigned    kind = $urandom_range(99);
    int unsigned    length = $urandom_range(1514, 60);
    int unsigned    stream = $urandom_range(STREAMS - 1);
    int unsigned    cells;
    int unsigned    refusal;
    hg_cycle_ns_t   edge_offset;
    hg_stream_rec_t record;
    frame_c         frame;
    if ($urandom_range(19) == 0) length = $urandom_range(9212, 1515);
    if (kind < 30) begin
      int unsigned slot = $urandom_range(RC_POOL - 1);
      stream = pool_stream[slot];
      record = pool_record[slot];
    end else if (kind < 50) begin
      record = tt_record($urandom_range(1600, 64), $urandom_range(400_000), 0);
      record.window_close = record.window_open + hg_cycle_ns_t'($urandom_range(500_000));
      if ($urandom_range(9) == 0) record.port_mask[HG_HOST_PORT] = 1'b1;
      if ($urandom_range(1) == 0) length = int'(record.max_len) - 4 + $urandom_range(2) - 1;
      if (length < 60) length = 60;
    end else begin
      record = be_record(hg_class_e'($urandom_range(5)), random_mask());
    end
    if ($urandom_range(19) == 0) record.valid = 1'b0;
    if ($urandom_range(49) == 0) record.port_mask = '0;
    frame = make_frame(port, stream, record, length);
    frame.rec.epoch = 1'($urandom_range(1));
    set_arrival(frame, now_ns - longint'($urandom_range(100)));
    edge_offset = hg_cycle_ns_t'($urandom_range(1));
    if (record.tclass == HG_TC_TT && $urandom_range(2) == 0) begin
      if ($urandom_range(1) == 0) frame.rec.arrival.cycle_ns = record.window_open - edge_offset;
      else frame.rec.arrival.cycle_ns = record.window_close + edge_offset;
    end
    refusal = $urandom_range(3);
    if (refusal == 0) frame.refuse = 8'hff;
    if (refusal == 1) frame.refuse = 8'($urandom);
    cells = frame.rec.chain.cells;
    if ($urandom_range(11) == 0) begin
      frame.rec.status = hg_rx_status_e'($urandom_range(5, 1));
      frame.rec.chain.cells = hg_cell_count_t'($urandom_range(cells));
    end
    if ($urandom_range(11) == 0) begin
      frame.rec.hit = 1'b0;
      frame.rec.chain.cells = '0;
    end
    if ($urandom_range(11) == 0) begin
      frame.rec.chain.denied = 1'b1;
      frame.rec.chain.cells  = hg_cell_count_t'($urandom_range(cells - 1));
    end
    return frame;
  endfunction

  static task random_traffic(int unsigned frames);
    int unsigned sent = 0;
    while (sent < frames) begin
      int unsigned burst = $urandom_range(9, 1);
      for (int index = 0; index < burst && sent < frames; index++) begin
        send(random_frame($urandom_range(8)));
        sent++;
      end
      wait_cycles($urandom_range(6));
      while (queued() > 40) @(posedge clk);
    end
  endtask

  static task configure_random_rates();
    for (int bank = 0; bank < 2; bank++) begin
      for (int port = 0; port < HG_PORTS; port++) begin
        configure_rate(bank, port, 1'($urandom_range(1)), $urandom_range(24'h020000),
                       $urandom_range(20_000, 500));
      end
    end
  endtask

  // exactly one ingress counter event per frame and one stream event per hit,
  // under random back-pressure on every output
  static task check_events();
    int unsigned taken_start = frames_taken;
    int unsigned in_start = in_events;
    int unsigned stream_start = stream_events;
    int unsigned hits_start = hits;
    int unsigned ambiguous_start = ambiguous;
    int unsigned reasons_start[16];
    int unsigned reasons_seen = 0;
    begin_check("one_event_per_frame");
    for (int slot = 0; slot < RC_POOL; slot++) begin
      pool_stream[slot] = (16 + slot) % STREAMS;
      pool_record[slot] =
          rc_record(hg_class_e'(6 + slot % 2), $urandom_range(3000, 300), $urandom_range(300));
    end
    foreach (reason_count[reason]) reasons_start[reason] = reason_count[reason];
    configure_random_rates();
    for (int phase = 0; phase < 8; phase++) begin
      gap_percent        = $urandom_range(90);
      free_percent       = $urandom_range(100, 20);
      in_percent         = $urandom_range(100, 20);
      stream_percent     = $urandom_range(100, 20);
      response_delay_max = $urandom_range(2);
      if (phase == 5) begin
        synced = 1'b0;
        wait_cycles(3);
      end
      random_traffic(400);
      drain();
      synced = 1'b1;
    end
    disable_rates();
    set_readies(100);
    gap_percent = 20;
    response_delay_max = 1;
    foreach (reason_count[reason]) reasons_seen += reason_count[reason] != reasons_start[reason];
    require(frames_taken - taken_start == 3200, "frames lost");
    require(in_events - in_start == frames_taken - taken_start, $sformatf(
            "%0d counter events for %0d frames", in_events - in_start, frames_taken - taken_start));
    require(stream_events - stream_start == hits - hits_start, $sformatf(
            "%0d stream events for %0d hits", stream_events - stream_start, hits - hits_start));
    end_check($sformatf(
              "%0d frames, %0d stream events, %0d reasons, %0d ambiguous verdicts",
              in_events - in_start,
              stream_events - stream_start,
              reasons_seen,
              ambiguous - ambiguous_start
              ));
  endtask

  // all ports offering at once, every output ready
  static task check_full_rate();
    int unsigned count = 0;
    real         rate;
    begin_check("one_frame_per_cycle");
    set_readies(100);
    gap_percent = 0;
    response_delay_max = 1;
    gate_open = 1'b0;
    for (int port = 0; port < HG_PORTS; port++) begin
      for (int index = 0; index < 100; index++) begin
        frame_c frame;
        case (index % 4)
          0: frame = make_frame(port, 20 + port, rc_record(HG_TC_RC0, 0, 100_000_000), 60);
          1: frame = make_frame(port, 30, tt_record(1522, 0, 999_999), 60);
          default: frame = make_frame(port, 40, be_record(HG_TC_BE1, random_mask()), 60);
        endcase
        expect_send(frame, HG_IN_FORWARDED);
        count++;
      end
    end
    first_taken = -1;
    @(posedge clk);
    gate_open = 1'b1;
    drain();
    gap_percent = 20;
    // the state sweep takes about one cycle in nine under full load
    rate = real'(count - 1) / real'(last_taken - first_taken);
    require(rate >= 0.85, $sformatf("%0.3f frames a cycle", rate));
    end_check($sformatf("%0d frames at %0.3f a cycle", count, rate));
  endtask

endclass

initial begin
  int unsigned seed;
  if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
  passed             = 0;
  failed             = 0;
  errors             = 0;
  check_name         = "setup";
  verbose            = $test$plusargs("verbose");
  cycle              = 0;
  now_ns             = 64'd1_000_000_000_000 + longint'($urandom);
  offset_ns          = 64'sd37_000_000_000_123;
  step_ns            = 2;
  synced             = 1'b1;
  next_id            = 1;
  evaluated          = 0;
  last_due           = 0;
  first_taken        = -1;
  last_taken         = 0;
  gate_open          = 1'b1;
  gap_percent        = 20;
  response_delay_max = 1;
  bench::set_readies(100);
  timebus        = '0;
  timebus.synced = 1'b1;
  for (int bank = 0; bank < 2; bank++) begin
    for (int port = 0; port < HG_PORTS; port++) begin
      be_rate[bank][port] = '{enable: 1'b0, rate: '0, burst: 24'd16384};
    end
  end
  be_rate[1][7] = '{enable: 1'b1, rate: '0, burst: 24'd1500};
  active_bank = 1'b0;

  bench::check_init();
  bench::check_reasons();
  bench::check_rc_ports();
  bench::check_rc_time_step();
  bench::check_rc_silent();
  bench::check_rc_sweep();
  bench::check_be_arithmetic();
  bench::check_buffer_freed();
  bench::check_events();
  bench::check_full_rate();

  $display("%0d passed, %0d failed", passed, failed);
  if (failed != 0) $fatal(1, "policer unit test failed");
  $finish;
end
