localparam int ShortPort = 3;
localparam int ShortSource = 5;
localparam int ShortStream = 720;
localparam int ShortLowerStream = 721;
localparam int unsigned ShortMaxLen = 128;
localparam int unsigned ShortOffset = 200;
localparam int unsigned ShortMinimumNs = 512;
localparam int ShortLowerMax = 1000;
localparam real ShortLowerGapNs = 2500.0;
localparam real ShortSpanNs = 30000.0;

class hg_short_cycle_tests;
  hg_tests          tests;
  hg_env            env;
  hg_reconfig_tests reconfig;
  hg_tt_tests       dispatch;
  hg_tt_model       tt;
  hg_tt_api         sched;
  hg_reconfig_api   api;
  bit               lower_on;
  int               lower_sent;
  int               starts;
  int               ahead_min = 1 << 30;
  int               ahead_max;
  string            ahead_text = "";

  function new(hg_tests base);
    tests    = base;
    env      = base.env;
    reconfig = new(base);
    dispatch = reconfig.dispatch;
    tt       = reconfig.tt;
    sched    = reconfig.sched;
    api      = reconfig.api;
  endfunction

  task run(string name);
    case (name)
      "schedule_start_short_cycle": run_short_cycles();
      default: tb_error($sformatf("unknown test %s", name));
    endcase
  endtask

  function real cycle_start(longint cycle);
    return real'(cycle) * real'(tt.cycle_len);
  endfunction

  // lower-class frames of up to 1,000 bytes at about 15% of line rate, small enough for the
  // largest gap of every table here, so no frame is dropped for its gap
  task feed_lower(int port, int stream);
    while (lower_on) begin
      if (env.drivers[port].pending.size() == 0) begin
        int length = $urandom_range(ShortLowerMax, 60);
        hg_frame frame = env.make_frame(stream_mac(stream), port, length);
        frame.not_before = $realtime + real'($urandom_range(2 * int'(ShortLowerGapNs))) * 1000.0;
        env.drivers[port].send(frame);
        lower_sent++;
      end
      @(negedge ctrl_vif.clk_core);
    end
  endtask

  // One stream, one entry at 200 ns served from the previous cycle, and a window that ends
  // 40 ns before the interval of the entry would reach it.
  task load_schedule(longint unsigned length, output int unsigned open, output int unsigned close);
    int unsigned frame_ns = int'(hg_validator_model::frame_ns(ShortMaxLen));
    close = int'(length) + ShortOffset - frame_ns - TtAdmissionNs - TtLeadNs - 40;
    open  = close - ((close - ShortOffset - 20 > 300) ? 300 : close - ShortOffset - 20);
    sched.set_cycle_len(length);
    api.wait_cycle_valid();
    sched.add_tt_stream(0, ShortStream, 9'(1 << ShortPort), ShortMaxLen, open, close,
                        dispatch.tt_mac(ShortStream));
    tt.tables[0][ShortPort].delete();
    tt.tables[0][ShortPort].push_back('{offset: ShortOffset, stream: ShortStream,
                                        next_cycle: 1'b0});
    sched.load_tables(0);
    api.validate_expect(0, 1'b0, 0, $sformatf("one entry in a %0d ns cycle", length));
  endtask

  // The first entry handled after the start lies at the given fraction of a cycle past the
  // end of the start margin. Frames arrive for every cycle from two before that entry's, so
  // the entry discards one as late and sends the next, and each later entry sends one.
  task start_round(longint unsigned length, real phase, int unsigned open, int unsigned close);
    int unsigned width = close - open;
    int jitter = (int'(width) - 40) / 4 > 60 ? 60 : (int'(width) - 40) / 4;
    int entries = int'($ceil(ShortSpanNs / real'(length)));
    longint first;
    real start_ns;
    real stop_ns;
    int ahead;

    if (entries < 6) entries = 6;
    first = api.cycle_now() + longint'($ceil(real'(TtStartMarginNs) / real'(length))) + 2;
    do begin
      first++;
      start_ns = cycle_start(first) + real'(ShortOffset) - real'(TtStartMarginNs)
          - phase * real'(length);
    end while (start_ns < api.now_ns() + 3000.0
               || cycle_start(first - 2) + real'(open) < api.now_ns() + 2000.0);

    for (longint cycle = first - 2; cycle < first + entries; cycle++) begin
      real due = cycle_start(cycle) + real'(open) + real'(width) / 2.0;
      due += real'($urandom_range(2 * jitter)) - real'(jitter);
      dispatch.send_tt_at(ShortSource, env.make_frame(dispatch.tt_mac(ShortStream), ShortSource,
                                                      $urandom_range(ShortMaxLen - 4, 60)), due);
    end

    sched.start(0, start_ns);
    starts++;
    if (tt.cursor_cycle[ShortPort] != first || tt.cursor_index[ShortPort] != 0)
      tb_error($sformatf("start at %.0f ns: the model seeks to cycle %0d entry %0d, planned %0d",
                         start_ns, tt.cursor_cycle[ShortPort], tt.cursor_index[ShortPort], first));
    ahead = int'(first - tt.cycle_of(start_ns));
    if (ahead < ahead_min) ahead_min = ahead;
    if (ahead > ahead_max) ahead_max = ahead;
    ahead_text = {ahead_text, ahead_text == "" ? "" : " ", $sformatf("%0d", ahead)};

    // the last entry has sent its frame, and the next one is half a cycle away
    stop_ns = cycle_start(first + entries) + real'(ShortOffset) - real'(TtLeadNs)
        + real'(length) / 2.0;
    sched.stop(stop_ns);
  endtask

  task run_short_cycles();
    longint unsigned lengths[4] = '{1200, 2500, 5987, 7000};
    real phases[2] = '{0.25, 0.75};
    int streams[$] = '{103, ShortLowerStream, ShortStream};
    int unsigned open;
    int unsigned close;
    int tt_late = 0;
    int tt_empty = 0;
    int lower_offered;
    int lower_forwarded;
    int lower_refused;
    int lower_copies;
    string windows = "";

    dispatch.setup(100000);
    tests.add_port_streams();
    env.api.add_stream(stream_mac(ShortLowerStream), 12'd1, ShortLowerStream, 5,
                       9'(1 << ShortPort));
    lower_on = 1'b1;
    fork
      feed_lower(0, 103);
      feed_lower(1, ShortLowerStream);
    join_none

    // the shortest cycle leaves no room for an entry outside its stream's interval
    sched.set_cycle_len(ShortMinimumNs);
    api.wait_cycle_valid();
    sched.add_tt_stream(0, ShortStream, 9'(1 << ShortPort), 64, 100, 150,
                        dispatch.tt_mac(ShortStream));
    tt.tables[0][ShortPort].delete();
    tt.tables[0][ShortPort].push_back('{offset: 20, stream: ShortStream, next_cycle: 1'b0});
    sched.load_tables(0);
    api.validate_expect(0, 1'b0, 0, "one entry in a 512 ns cycle", CheckInterval);

    foreach (lengths[i]) begin
      load_schedule(lengths[i], open, close);
      windows = {windows, windows == "" ? "" : ", ", $sformatf("%0d ns (window %0d to %0d)",
                                                              lengths[i], open, close)};
      foreach (phases[k]) start_round(lengths[i], phases[k], open, close);
    end

    lower_on = 1'b0;
    dispatch.wait_ns(api.now_ns() + 5000.0);
    dispatch.stop_feeds();
    dispatch.finish(streams);
    tests.check_link_errors();

    foreach (tt.late[port]) tt_late += int'(tt.late[port].frames);
    foreach (tt.empty[port]) tt_empty += int'(tt.empty[port].frames);
    tests.stream_figures('{103, ShortLowerStream}, lower_offered, lower_forwarded, lower_refused,
                         lower_copies);
    tests.check_captured(lower_copies + int'(tt.launched.sum()),
                         "lower-class copies and TT frames");
    tests.results = $sformatf(
        {
          "cycles %s, %0d starts, first entry handled %0d to %0d cycles after the start's cycle ",
          "(%s); TT frames sent %0d, away from their entry %0d, worst start error ",
          "(frames early/late ns) %s, discarded as TT_LATE %0d, empty entries %0d; lower-class ",
          "frames offered %0d, forwarded %0d; one entry in a 512 ns cycle refused as INTERVAL"
        },
        windows,
        starts,
        ahead_min,
        ahead_max,
        ahead_text,
        tt.launched.sum(),
        tt.off_time,
        tt.accuracy_text(),
        tt_late,
        tt_empty,
        lower_offered,
        lower_forwarded
    );
    if (tt_late != starts)
      tb_error($sformatf("%0d frames discarded as late after %0d starts, expected one each",
                         tt_late, starts));
  endtask
endclass
