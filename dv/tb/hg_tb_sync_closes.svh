// The close points of the synchronization unit, followed in switch time from the test's
// enables, disables, steps and sets. Every close that the test does not judge itself through
// the sync model is empty and short. The sync model's counters are the prediction.
class hg_sync_close_points extends hg_sync_prediction;
  hg_sync_model sync;
  hg_model      model;
  hg_api        api;
  bit           running;
  longint       next_close;
  longint       last_close;
  bit           closed;
  int unsigned  empty_closes;

  // an event nearer than this to a close point may fall on either side of it
  longint       margin_ns = 500;

  function new(hg_model reference, hg_sync_model owner = null);
    model = reference;
    sync  = owner;
    if (sync == null) sync = new();
  endfunction

  function longint now_ns();
    return longint'(model.ns_at($realtime));
  endfunction

  // Times just below 2^64 are held as negative. The tests that go there use a cycle length
  // that divides 2^64, so floor division gives the switch's cycle numbers modulo 2^32.
  static function longint floor_div(longint value, longint divisor);
    longint quotient = value / divisor;
    if (value % divisor < 0) quotient--;
    return quotient;
  endfunction

  // the first close point c x L + D after the mark, with c from 0 above time 0
  function longint point_after(longint mark);
    longint length = longint'(sync.cycle_len);
    longint delay = longint'(sync.close_delay);
    if (mark >= 0 && mark < delay) return delay;
    return (floor_div(mark - delay, length) + 1) * length + delay;
  endfunction

  // number of the next close, shown in SYNC_COLLECTION
  function bit [31:0] open_collection();
    return 32'(floor_div(next_close - longint'(sync.close_delay), longint'(sync.cycle_len)));
  endfunction

  function void check_clear(longint at_ns, string what);
    longint length = longint'(sync.cycle_len);
    longint delay = longint'(sync.close_delay);
    longint phase;

    // below D the only point near is D itself
    if (at_ns >= 0 && at_ns < delay) begin
      if (delay - at_ns < margin_ns)
        tb_error($sformatf("%s at %0d ns, %0d ns before the first close point", what, at_ns,
                           delay - at_ns));
      return;
    end
    phase = at_ns - delay - floor_div(at_ns - delay, length) * length;
    if (phase < margin_ns || phase > length - margin_ns)
      tb_error($sformatf("%s at %0d ns, %0d ns from a close point", what, at_ns,
                         phase < margin_ns ? phase : length - phase));
  endfunction

  // the empty closes before the given time
  function void count_until(longint at_ns);
    while (running && next_close < at_ns) begin
      sync.close(1'b0, 0);
      sync.short_closes++;
      empty_closes++;
      last_close = next_close;
      closed = 1'b1;
      next_close += longint'(sync.cycle_len);
    end
  endfunction

  function void advance(longint at_ns, string what);
    if (!running) return;
    check_clear(at_ns, what);
    count_until(at_ns);
  endfunction

  function void enabled();
    longint mark = now_ns();
    check_clear(mark, "SYNC_ENABLE set");
    running    = 1'b1;
    closed     = 1'b0;
    next_close = point_after(mark);
  endfunction

  function void disabled();
    advance(now_ns(), "SYNC_ENABLE cleared");
    running = 1'b0;
    sync.disable_sync();
  endfunction

  // a close at the given point that the test judged through the sync model
  function void judged(longint point_ns);
    if (!running) tb_error($sformatf("close at %0d ns judged while disabled", point_ns));
    count_until(point_ns);
    if (next_close != point_ns)
      tb_error($sformatf("close at %0d ns judged, next close point %0d ns", point_ns,
                         next_close));
    last_close = point_ns;
    closed     = 1'b1;
    next_close = point_ns + longint'(sync.cycle_len);
  endfunction

  // A step or set that took effect at old_ns in the old time. The last close then lies e ns
  // before it, and the next close is the first point after m = t + max(0, D - e). A set
  // before the first close since SYNC_ENABLE was set leaves m = t. The mark may lie below D
  // and the step may have any size.
  function void moved(longint old_ns, longint new_ns);
    longint mark = new_ns;
    longint delay = longint'(sync.close_delay);
    if (!running) return;
    if (next_close - old_ns < margin_ns && old_ns - next_close < margin_ns)
      tb_error($sformatf("step or set at %0d ns, %0d ns from a close point", old_ns,
                         next_close - old_ns));
    count_until(old_ns);
    if (closed) begin
      longint since = old_ns - last_close;
      if (since < delay) mark += delay - since;
      last_close = new_ns - since;
    end
    check_clear(mark, "mark after a step or set");
    next_close = point_after(mark);
  endfunction

  task expected_counts(output bit [31:0] counts[$]);
    // keep the reads that follow clear of a close and of the counter update after it
    if (running) begin
      if (api != null) api.calibrate_time();
      forever begin
        longint now = now_ns();
        count_until(now);
        if (next_close - now >= 4000 && (!closed || now - last_close >= 2000)) break;
        #(1000000.0);
      end
    end
    if ($test$plusargs("TRACE_SYNC"))
      tb_info($sformatf("%0d empty closes of %0d, %0d steps", empty_closes, sync.closes,
                        sync.steps));

    counts = {};
    for (int reason = 0; reason < 6; reason++) counts.push_back(sync.verdicts[reason]);
    counts.push_back(sync.closes);
    counts.push_back(sync.short_closes);
    counts.push_back(sync.spread_closes);
    counts.push_back(sync.steps);
    for (int id = 0; id < SyncMasters; id++) counts.push_back(sync.accepted[id]);
  endtask
endclass
