// results
int errors = 0;
int sent_count = 0;
int late_count = 0;
int empty_count = 0;
int scrub_count = 0;
int gap_count = 0;
int lower_count = 0;
int lower_sync_count = 0;

function automatic void error(string text);
  errors++;
  if (errors <= 20) $display("[%0t] ERROR %s", $time, text);
endfunction

function automatic longint wire_ns(int unsigned length);
  return (longint'(length + 12) * 4 + 4) / 5;
endfunction

// schedule model: two banks of tables and the bank rule of the epoch state
int unsigned table_len[2];
longint table_offset[2][ENTRIES];
int unsigned table_stream[2][ENTRIES];
bit table_next[2][ENTRIES];
longint pending_cycle_m = 0;
bit pending_m = 0;
bit active_m = 0;
longint since_m = 0;
bit guard_checks = 1;
// entries before this time were passed over by the seek after a start
longint start_limit_ns = 0;
// entries may be handled after their time, while the egress port is held
bit late_entries = 0;
int late_handled = 0;

function automatic bit bank_of(longint cycle);
  if (pending_m && cycle >= pending_cycle_m) return !active_m;
  if (cycle < since_m) return !active_m;
  return active_m;
endfunction

// slot model, frames in admission order
typedef struct {
  int unsigned handle;
  longint target;
} slot_frame_t;

slot_frame_t slot_m[STREAMS][$];

// expected outputs of the entries in at_ns order
typedef enum int {
  EXP_SENT,
  EXP_LATE,
  EXP_EMPTY
} exp_kind_e;

typedef struct {
  exp_kind_e   kind;
  int unsigned handle;
  longint      at_ns;
} exp_t;

exp_t exp_q[$];
bit model_live = 0;
bit model_reseed = 0;
longint model_cycle;
int unsigned model_index;
int unsigned scrub_expect[$];

function automatic longint entry_time(longint cycle, int unsigned index);
  return cycle * cycle_len + table_offset[bank_of(cycle)][index];
endfunction

// next entry in at_ns order from a cycle and index, skipping empty tables
function automatic void model_advance();
  model_index++;
  if (model_index >= table_len[bank_of(model_cycle)]) begin
    model_index = 0;
    model_cycle++;
  end
  for (int guard = 0; guard < 64 && table_len[bank_of(model_cycle)] == 0; guard++) begin
    model_cycle++;
  end
endfunction

// first entry whose at_ns is after a bound
function automatic void model_seek(longint after);
  model_cycle = after / cycle_len - 1;
  model_index = 0;
  if (table_len[bank_of(model_cycle)] == 0) model_advance();
  while (entry_time(model_cycle, model_index) <= after) model_advance();
endfunction

function automatic void model_generate();
  bit bank;
  longint at_ns;
  longint target;
  int unsigned stream;
  int unsigned late = 0;
  bank   = bank_of(model_cycle);
  at_ns   = entry_time(model_cycle, model_index);
  target = model_cycle - longint'(table_next[bank][model_index]);
  stream = table_stream[bank][model_index];
  while (slot_m[stream].size() != 0 && slot_m[stream][0].target < target && late < 2) begin
    exp_q.push_back('{kind: EXP_LATE, handle: slot_m[stream][0].handle, at_ns: at_ns});
    void'(slot_m[stream].pop_front());
    late++;
  end
  if (late < 2 && slot_m[stream].size() != 0 && slot_m[stream][0].target == target) begin
    exp_q.push_back('{kind: EXP_SENT, handle: slot_m[stream][0].handle, at_ns: at_ns});
    void'(slot_m[stream].pop_front());
  end else begin
    exp_q.push_back('{kind: EXP_EMPTY, handle: 0, at_ns: at_ns});
  end
  model_advance();
endfunction

function automatic void tt_output(exp_kind_e kind, int unsigned handle, longint launch);
  exp_t want;
  longint now;
  now = now_ns();
  if (!model_live) begin
    error($sformatf("TT output %s while no entry is expected", kind.name()));
    return;
  end
  if (model_reseed) begin
    // after a step the seek point is known only within its bound
    model_seek(now + 256 - 200);
    model_reseed = 0;
  end
  if (exp_q.size() == 0) model_generate();
  want = exp_q.pop_front();
  if (want.kind != kind || (kind != EXP_EMPTY && want.handle != handle)) begin
    error($sformatf("entry at %0d: %s handle %0d, expected %s handle %0d", want.at_ns, kind.name(),
                    handle, want.kind.name(), want.handle));
  end
  // A held entry more than a cycle behind gets its launch time a whole
  // number of cycles later, still in the past.
  if (late_entries && now > want.at_ns - 256 + 120) begin
    late_handled++;
    if (kind == EXP_SENT && (launch < want.at_ns || launch >= now
                             || (launch - want.at_ns) % cycle_len != 0)) begin
      error($sformatf("late entry at %0d: launch %0d at %0d", want.at_ns, launch, now));
    end
  end else begin
    if (kind == EXP_SENT && launch != want.at_ns) begin
      error($sformatf("entry at %0d: launch %0d", want.at_ns, launch));
    end
    if (now < want.at_ns - 256 || now > want.at_ns - 256 + 120) begin
      error($sformatf("entry at %0d handled at %0d", want.at_ns, now));
    end
  end
  unique case (kind)
    EXP_SENT:  sent_count++;
    EXP_LATE:  late_count++;
    default:   empty_count++;
  endcase
endfunction

// every entry due by now has been handled
function automatic void check_no_missed();
  if (!model_live || model_reseed) return;
  if (exp_q.size() != 0) begin
    error($sformatf("%0d expected outputs left, first at %0d", exp_q.size(), exp_q[0].at_ns));
  end
  if (entry_time(model_cycle, model_index) - 256 + 150 < now_ns()) begin
    error($sformatf("entry at %0d not handled by %0d", entry_time(model_cycle, model_index),
                    now_ns()));
  end
endfunction

// lower-class queues, each head hidden for two cycles after a pop
typedef struct {
  int unsigned handle;
  int unsigned length;
  bit          sync;
  longint      queued_at;
} lower_t;

lower_t lower_q[HG_QUEUES][$];
int refill[HG_QUEUES];
int unsigned next_handle = 1;
int unsigned lower_min_len = 60;
int unsigned lower_max_len = 1514;
int unsigned jumbo_percent = 0;
int unsigned sync_percent = 0;
bit [HG_QUEUES-1:0] lower_enable = '0;
int unsigned gap_limit_m = 32'hFFFF_FFFF;

always @(negedge clk) begin
  for (int q = 0; q < HG_QUEUES; q++) begin
    qhead[q].valid <= lower_q[q].size() != 0 && refill[q] == 0;
    qhead[q].handle <= lower_q[q].size() != 0 ? hg_cell_t'(lower_q[q][0].handle) : '0;
    qhead[q].length <= lower_q[q].size() != 0 ? hg_len_t'(lower_q[q][0].length) : '0;
    qhead[q].is_sync <= lower_q[q].size() != 0 ? lower_q[q][0].sync : 1'b0;
  end
end

// wire model of the egress port: frames start at the later of the fetch
// latency and the end of the frame before plus a 15-byte gap, launch-tagged
// frames at their launch at_ns
typedef struct {
  longint start;
  longint stop;
  int     bytes;
} wire_t;

wire_t wire_q[$];
longint wire_free = 0;
bit accepted_q = 0;
bit fetch_enable = 1;

always @(negedge clk) begin
  longint now;
  longint backlog;
  now = now_ns();
  backlog = 0;
  while (wire_q.size() != 0 && wire_q[0].stop <= now) void'(wire_q.pop_front());
  foreach (wire_q[i]) begin
    longint left;
    left = (wire_q[i].stop - now) * 5 / 4;
    backlog += (left < wire_q[i].bytes) ? left : wire_q[i].bytes;
  end
  fetch_room <= fetch_enable && !accepted_q && backlog <= EGRESS_COMMIT_BYTES;
end

// lower-class frame against every entry at_ns
function automatic void check_guard(longint start, longint stop);
  longint first_cycle;
  longint last_cycle;
  if (!guard_checks || !epoch.running) return;
  first_cycle = start / cycle_len;
  last_cycle  = (stop + GUARD_NS) / cycle_len;
  for (longint cycle = first_cycle; cycle <= last_cycle; cycle++) begin
    bit bank;
    bank = bank_of(cycle);
    for (int unsigned i = 0; i < table_len[bank]; i++) begin
      longint at_ns;
      at_ns = cycle * cycle_len + table_offset[bank][i];
      if (at_ns >= start_limit_ns && start < at_ns && stop + GUARD_NS > at_ns) begin
        error($sformatf("lower frame %0d to %0d meets the entry at %0d", start, stop, at_ns));
      end
    end
  end
endfunction

// RC0, RC1, BE5 to BE2, then BE1 and BE0 at one level
function automatic int unsigned priority_level(int unsigned queue);
  if (queue == int'(HG_TC_RC0)) return 0;
  if (queue == int'(HG_TC_RC1)) return 1;
  if (queue >= int'(HG_TC_BE2)) return int'(HG_TC_BE5) + 2 - queue;
  return 6;
endfunction

// A frame queued three cycles ago has reached the selector's head register,
// so no lower class may be taken past it.
function automatic void check_strict(int unsigned queue);
  for (int unsigned q = 0; q < HG_QUEUES; q++) begin
    if (priority_level(q) >= priority_level(queue) || lower_q[q].size() == 0) continue;
    if ($time - lower_q[q][0].queued_at >= 6) begin
      error($sformatf("class %0d taken while queue %0d holds %0d frames", queue, q,
                      lower_q[q].size()));
    end
  end
endfunction

// the position as the dispatcher saw it in the cycle before
bit position_lost_q = 1'b0;

// synchronized less continuous time in the cycle before and in this one
longint back_before_q = 0;
longint back_now_q = 0;

always @(negedge clk) begin
  back_before_q <= back_now_q;
  back_now_q    <= cont_back_q;
end

always @(posedge clk) position_lost_q <= epoch.running && (!timebus.cycle_valid || timebus.stepped);

always @(posedge clk) begin
  accepted_q <= 1'b0;
  for (int q = 0; q < HG_QUEUES; q++) if (refill[q] != 0) refill[q]--;

  if (rst_n && deq_valid) begin
    if (lower_q[deq_queue].size() == 0) begin
      error($sformatf("pop of empty queue %0d", deq_queue));
    end else begin
      void'(lower_q[deq_queue].pop_front());
      refill[deq_queue] = 2;
    end
  end

  if (rst_n && event_valid && event_ready) begin
    if (event_data.kind != HG_EG_TT_EMPTY || event_data.port != PORT || event_data.length != '0) begin
      error($sformatf("event %p", event_data));
    end
    tt_output(EXP_EMPTY, 0, 0);
  end

  if (rst_n && fetch_valid && fetch_ready) begin
    longint now;
    longint start;
    longint stop;
    now = now_ns();
    accepted_q <= 1'b1;
    if (fetch.tclass == HG_TC_TT && fetch.discard) begin
      if (fetch.discard_kind == HG_EG_TT_LATE) begin
        tt_output(EXP_LATE, fetch.handle, 0);
      end else if (fetch.discard_kind == HG_EG_SCRUBBED) begin
        scrub_count++;
        if (scrub_expect.size() == 0 || scrub_expect[0] != fetch.handle) begin
          error($sformatf("scrubbed handle %0d", fetch.handle));
        end else begin
          void'(scrub_expect.pop_front());
        end
      end else begin
        error($sformatf("TT discard kind %s", fetch.discard_kind.name()));
      end
    end else if (fetch.discard) begin
      gap_count++;
      if (fetch.discard_kind != HG_EG_GAP_DROP || fetch.length <= gap_limit_m) begin
        error($sformatf("discard %s of length %0d", fetch.discard_kind.name(), fetch.length));
      end
    end else begin
      if (fetch.tclass != HG_TC_TT && epoch.running && fetch.length > gap_limit_m) begin
        error($sformatf("frame of length %0d sent past the gap limit", fetch.length));
      end
      if (fetch.launch_valid) begin
        if (fetch.tclass == HG_TC_TT) begin
          start = longint'(fetch.launch_ns);
          if (longint'(fetch.launch_cont_ns) != start - cont_back_q) begin
            error($sformatf("launch %0d in continuous at_ns %0d", start, fetch.launch_cont_ns));
          end
        end else begin
          // a lower-class launch comes in the timeline of the cycle before its fetch
          start = longint'(fetch.launch_cont_ns) + cont_back_q;
          if (fetch.launch_ns[31:0] != 32'(longint'(fetch.launch_cont_ns) + back_before_q)) begin
            error($sformatf("lower launch %0d for continuous %0d with time %0d ahead",
                            fetch.launch_ns[31:0], fetch.launch_cont_ns, back_before_q));
          end
        end
        if (start < now + FETCH_MODEL_NS - 24 && fetch.tclass != HG_TC_TT) begin
          error($sformatf("sync frame launch %0d within the fetch latency of %0d", start, now));
        end
        if (start < wire_free + MIN_GAP_NS && guard_checks) begin
          error($sformatf("launch %0d while the wire is busy until %0d", start, wire_free));
        end
      end else begin
        start = (now + FETCH_MODEL_NS > wire_free + 12) ? now + FETCH_MODEL_NS : wire_free + 12;
      end
      stop = start + wire_ns(fetch.length);
      if (stop > wire_free) wire_free = stop;
      wire_q.push_back('{start: start, stop: stop, bytes: int'(fetch.length) + 24});
      if (fetch.tclass == HG_TC_TT) begin
        tt_output(EXP_SENT, fetch.handle, start);
      end else begin
        lower_count++;
        if (fetch.launch_valid) lower_sync_count++;
        check_strict(int'(fetch.tclass));
        if (position_lost_q) error($sformatf("lower-class frame committed at %0d with the position invalid", now));
        check_guard(start, stop);
      end
    end
  end
end

// lower-class traffic
always @(posedge clk) begin
  if (rst_n) begin
    for (int q = 0; q < HG_QUEUES; q++) begin
      // RC queues are filled more slowly, so BE frames get the wire too
      if (lower_enable[q] && lower_q[q].size() < 3
          && $urandom_range(q >= int'(HG_TC_RC0) ? 63 : 3) == 0) begin
        lower_t frame;
        frame.handle = next_handle;
        frame.length = $urandom_range(lower_max_len, lower_min_len);
        if ($urandom_range(99) < jumbo_percent) frame.length = $urandom_range(9212, 4000);
        frame.sync = (q >= int'(HG_TC_RC0) && $urandom_range(3) == 0)
            || $urandom_range(99) < sync_percent;
        frame.queued_at = $time;
        next_handle = (next_handle + 1) % 8192;
        lower_q[q].push_back(frame);
      end
    end
  end
end

// Launch conversion: a frame with a launch lies at least as many whole lanes
// (3.2 ns) after the one before as their continuous launch times are apart,
// when that is below 4,096 ns, so the transmitter can start it there. Its
// lane is compared with the true lane of its continuous launch time.
bit launch_checks = 0;
longint launch_cont_fifo[$];
bit last_launch_valid = 0;
longint last_launch_cont;
int last_launch_lane;
int launch_pairs = 0;
real launch_error_min = 1.0e9;
real launch_error_max = -1.0e9;

always @(posedge clk) begin
  if (!rst_n) begin
    launch_cont_fifo.delete();
    last_launch_valid = 0;
  end else begin
    if (fetch_valid && fetch_ready && fetch.launch_valid && !fetch.discard) begin
      launch_cont_fifo.push_back(longint'(fetch.launch_cont_ns[31:0]));
    end
    if (stamp_valid) begin
      longint cont;
      int lane;
      real lanes_true;
      real lane_error;
      cont = launch_cont_fifo.pop_front();
      lane = int'({stamp.count, stamp.lane});
      if (launch_checks && last_launch_valid && cont > last_launch_cont
          && cont - last_launch_cont < 4096) begin
        int span_lanes;
        int spacing;
        span_lanes = int'((cont - last_launch_cont) * 5 / 16);
        spacing = (lane - last_launch_lane + 65536 * 2) % (65536 * 2);
        launch_pairs++;
        if (spacing < span_lanes) begin
          error($sformatf("launch %0d at lane %0d, %0d lanes after the one %0d ns before",
                          cont, lane, spacing, cont - last_launch_cont));
        end
      end
      if (launch_checks) begin
        lanes_true = 2.0 * (real'(cont) - TX_PHASE_NS) / TX_PERIOD_NS;
        lane_error = real'(lane) - (lanes_true - 131072.0 * $floor(lanes_true / 131072.0));
        if (lane_error > 65536.0) lane_error -= 131072.0;
        if (lane_error < -65536.0) lane_error += 131072.0;
        if (lane_error * 3.2 < launch_error_min) launch_error_min = lane_error * 3.2;
        if (lane_error * 3.2 > launch_error_max) launch_error_max = lane_error * 3.2;
      end
      last_launch_valid = 1;
      last_launch_cont = cont;
      last_launch_lane = lane;
    end
  end
end
