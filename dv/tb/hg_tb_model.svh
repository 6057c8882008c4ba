class hg_expect;
  hg_frame          frame;
  int               ingress;
  int               length;
  bit        [15:0] allowed;
  int               stream              = -1;
  int               queue;
  bit        [ 8:0] mask;
  hg_bytes_t        out_bytes;
  bit        [ 8:0] delivered;
  bit        [ 8:0] aborted;
  bit               abort_allowed;
  bit               reset_drop_allowed;
  bit               underrun_allowed;
  int               final_reason        = -1;
  real              arrival_ns;
  bit               exact_arrival;
  realtime          queued_at;

  // a frame that may see either of two records has one outcome for each,
  // and only the one that was taken counts
  hg_expect         alternative;
  bit               optional;

  // copies that a queue link error may discard, and those it did
  bit               discard_allowed;
  bit        [ 8:0] discard_ports;
  bit        [ 8:0] discarded;

  // a sync frame's correction field, which the switch rewrites
  int               free_from           = -1;

  // copies discarded at egress under a counted kind (late, scrubbed, gap drop)
  bit        [ 8:0] egress_dropped;

  // buffer admission
  int               class_code          = -1;
  bit               buffer_judged;
  bit               buffer_checked;
  realtime          left_start          [AllPorts];
  realtime          left_end            [AllPorts];

  function bit droppable();
    return (allowed & ~16'(1 << ReasonForwarded)) != 0;
  endfunction

  function bit skippable();
    return droppable() || abort_allowed || reset_drop_allowed || optional || discard_allowed;
  endfunction

  function int drop_reason();
    for (int reason = 1; reason < 16; reason++) if (allowed[reason]) return reason;
    return -1;
  endfunction

  function int cells();
    return (length + 63) / 64;
  endfunction

  function void leave(int port, hg_frame copy, bit copy_aborted);
    if (copy_aborted) aborted[port] = 1'b1;
    else delivered[port] = 1'b1;
    left_start[port] = copy.start_time;
    left_end[port]   = $realtime;
  endfunction
endclass

// change of one pair's charge
typedef struct {
  realtime at;
  int      pair;
  int      cells;
} hg_charge_t;

// frame held against its pair
typedef struct {
  realtime free_at;
  bit      released;
  int      cells;
} hg_held_t;

class hg_model;
  // configuration mirror
  int unsigned           keys[bit                         [59:0]];
  hg_stream_rec_t        streams              [       2]          [ Streams];
  int                    active_bank;
  int unsigned           default_vid          [AllPorts];
  int unsigned           be_rate              [       2]          [AllPorts];
  bit                    be_enable            [       2]          [AllPorts];
  int unsigned           be_burst             [       2]          [AllPorts];

  // dynamic state, with a BE bucket per bank and port
  real                   bucket               [       2]          [AllPorts];
  real                   bucket_ns            [       2]          [AllPorts];
  bit                    rc_busy              [ Streams];
  bit             [31:0] rc_next              [ Streams];

  // time
  realtime               time_origin;
  real                   ns_origin;
  real                   ns_per_cycle                                         = 1.7391304347826086;
  realtime               core_period                                          = 1739.1304347826087;

  // test controls
  bit                    buffer_may_drop;
  bit                    abort_allowed;
  bit                    reset_drop_allowed;
  bit                    underrun_allowed;
  real                   admission_latency_ns                                 = 120.0;
  real                   policer_margin_ns                                    = 60.0;
  bit                    quiet;
  bit                    discard_allowed;
  bit             [ 8:0] discard_ports                                        = 9'h1ff;

  // admission decides within 512 ns of a frame's end, as the TT interval allows. An egress port
  // takes a frame at most 370.4 ns ahead of its start (248 byte times, the largest gap and the
  // fetch latency), so no copy frees its cells earlier than 400 ns ahead of its start. The
  // release after the terminate character has no specified latency and is given 200 ns.
  realtime               admission_bound                                      = 512000.0;
  realtime               egress_lead                                          = 400000.0;
  realtime               release_latency                                      = 200000.0;

  // SHARE of every ingress port and class
  int unsigned           share_reserved       [AllPorts]          [       9];
  int unsigned           share_threshold      [AllPorts]          [       9];

  // admission verdicts
  int unsigned           buffer_judged;
  int unsigned           buffer_must_accept;
  int unsigned           buffer_must_refuse;
  int unsigned           buffer_either;
  int unsigned           buffer_either_refused;
  bit                    buffer_trace;

  // occupancy bounds
  localparam int         HighBound                                            = 0;
  localparam int         LowBound                                             = 1;
  realtime               pool_times           [       2]          [       $];
  int                    pool_use             [       2]          [       $];
  int                    pair_changes         [       2]          [      90]          [$];
  int                    pair_use             [       2]          [      90]          [$];

  // buffer admission followed cell by cell for some pairs (16 p + class), while the test
  // keeps every frame of those pairs inside the switch
  int unsigned           follow_reserved[int];
  int unsigned           follow_threshold[int];
  int unsigned           follow_charge[int];
  int                    follow_pool                                          = -1;
  int                    follow_pool_used;

  // frames that may see either record of one stream: those starting up to either_until
  int                    either_stream                                        = -1;
  realtime               either_until;
  hg_stream_rec_t        either_old;
  hg_stream_rec_t        either_new;

  // frames that start in this interval may take the record of either bank
  realtime               either_bank_from;
  realtime               either_bank_until;

  // matched outcomes and their start times per egress port, in departure order
  bit                    record_departures;
  hg_expect              departures           [AllPorts]          [       $];
  realtime               departure_starts     [AllPorts]          [       $];

  hg_expect              expects              [       $];
  hg_expect              lists[int]                               [       $];
  int unsigned           unexpected;
  int unsigned           checked;

  hg_counter_t           ingress_count        [AllPorts]          [      16];
  bit                    ingress_bytes_unknown[AllPorts]          [      16];
  hg_counter_t           egress_count         [AllPorts]          [EgressKinds];
  hg_counter_t           stream_count[int];

  // rows loaded into the switch by the testbench backdoor, where counting starts
  hg_counter_t           ingress_preset       [AllPorts]          [      16];
  hg_counter_t           egress_preset        [AllPorts]          [EgressKinds];
  hg_counter_t           stream_preset[int];

  // continuous time, once loaded by the backdoor
  realtime               continuous_time_origin;
  real                   continuous_origin_ns;

  // synchronized time less continuous time, moved by the time sets that a test follows
  real                   set_shift_ns;

  // time-triggered frames, when a schedule model is attached
  hg_tt_model            tt;

  // time of every core cycle, when attached, gives host frames their exact arrival
  hg_cycle_clock         exact_clock;

  function new();
    foreach (default_vid[p]) default_vid[p] = 1;
    buffer_trace = $test$plusargs("BUFFER_TRACE");
    reset_shares();
    for (int bank = 0; bank < 2; bank++) begin
      foreach (be_burst[bank][p]) be_burst[bank][p] = 16384;
    end
    clear_presets();
    reset_state();
  endfunction

  function void clear_presets();
    foreach (ingress_preset[p, r]) ingress_preset[p][r] = '{default: 0};
    foreach (egress_preset[p, k]) egress_preset[p][k] = '{default: 0};
    stream_preset.delete();
  endfunction

  function void reset_state();
    foreach (bucket[b, p]) begin
      bucket[b][p] = 16384.0;
      bucket_ns[b][p] = 0.0;
    end
    foreach (rc_busy[s]) rc_busy[s] = 1'b0;
    set_shift_ns = 0.0;
  endfunction

  function void reset_config();
    keys.delete();
    for (int bank = 0; bank < 2; bank++) begin
      for (int s = 0; s < Streams; s++) streams[bank][s] = '{default: 0};
      foreach (be_burst[bank][p]) begin
        be_burst[bank][p]  = 16384;
        be_rate[bank][p]   = 0;
        be_enable[bank][p] = 1'b0;
      end
    end
    foreach (default_vid[p]) default_vid[p] = 1;
    active_bank = 0;
    reset_shares();
    reset_state();
  endfunction

  function void reset_shares();
    foreach (share_reserved[p, c]) begin
      share_reserved[p][c]  = 4;
      share_threshold[p][c] = 512;
    end
  endfunction

  function real ns_at(realtime t);
    return ns_origin + (t - time_origin) / core_period * ns_per_cycle;
  endfunction

  function real continuous_at(realtime t);
    return continuous_origin_ns + (t - continuous_time_origin) / core_period * ns_per_cycle;
  endfunction

  static function bit [59:0] make_key(bit [47:0] mac, bit [11:0] vid);
    return {mac, vid};
  endfunction

  function void header_key(const ref hg_bytes_t data, input int ingress, output bit [47:0] mac,
                           output bit [11:0] vid, output bit outer_tag);
    bit [15:0] tpid;
    mac = '0;
    for (int i = 0; i < 6; i++) mac[8*i+:8] = data[i];
    vid = 12'(default_vid[ingress]);
    outer_tag = 1'b0;
    if (data.size() >= 16) begin
      tpid = {data[12], data[13]};
      if (tpid == 16'h8100 || tpid == 16'h88a8) begin
        bit [11:0] tag_vid = {data[14][3:0], data[15]};
        outer_tag = 1'b1;
        if (tag_vid != 0) vid = tag_vid;
      end
    end
  endfunction

  // payload offset of a sync frame, or -1: EtherType 0x88B5 after up to two tags,
  // type 1 and room for the whole payload
  static function int sync_payload(const ref hg_bytes_t data);
    int offset = 12;
    bit [15:0] type_field;
    if (data.size() < 14) return -1;
    type_field = {data[12], data[13]};
    if (type_field == 16'h8100 || type_field == 16'h88a8) begin
      offset = 16;
      if (data.size() >= 18 && {data[16], data[17]} == 16'h8100) offset = 20;
    end
    if (data.size() < offset + 2 || {data[offset], data[offset+1]} != 16'h88b5) return -1;
    offset += 2;
    if (data.size() < offset + 24 || data[offset] != 8'h01) return -1;
    return offset;
  endfunction

  // first beat whose tkeep breaks the rules, or -1: tkeep must run from byte 0 without
  // holes, full on every beat but the last, and the last beat holds at least one byte
  static function int host_keep_error_beat(hg_frame frame);
    foreach (frame.host_keep[beat]) begin
      bit [7:0] keep = frame.host_keep[beat];
      bit last = beat == frame.host_keep.size() - 1;
      if ((keep & (keep + 8'd1)) != 0) return beat;
      if (!last && keep != 8'hff) return beat;
      if (last && keep == 8'h00) return beat;
    end
    return -1;
  endfunction

  function int list_key(int egress, int ingress, int queue);
    return egress * 256 + ingress * 16 + queue;
  endfunction

  // Only the bucket of the active bank refills. The bank is taken at the end
  // of the interval, so a test that changes banks with a refilling bucket
  // calls select_bank, and commits are followed only for buckets that do
  // not refill.
  function int active_at(real now_ns);
    return tt != null ? tt.bank_at(now_ns) : active_bank;
  endfunction

  function void refill(int bank, int port, real now_ns);
    if (!be_enable[bank][port]) bucket[bank][port] = real'(be_burst[bank][port]);
    if (now_ns <= bucket_ns[bank][port]) return;
    if (be_enable[bank][port] && active_at(now_ns) == bank) begin
      bucket[bank][port] += (now_ns - bucket_ns[bank][port]) / ns_per_cycle
          * real'(be_rate[bank][port]) / 65536.0;
      if (bucket[bank][port] > real'(be_burst[bank][port]))
        bucket[bank][port] = real'(be_burst[bank][port]);
    end
    bucket_ns[bank][port] = now_ns;
  endfunction

  // ACTIVE_BANK written while the schedule is stopped
  function void select_bank(int bank, real now_ns);
    foreach (bucket[b, p]) refill(b, p, now_ns);
    active_bank = bank;
  endfunction

  // a new burst cuts the level, a disabled bucket is full
  function void write_be_burst(int bank, int port, int unsigned burst, real now_ns);
    refill(bank, port, now_ns);
    be_burst[bank][port] = burst;
    if (!be_enable[bank][port] || bucket[bank][port] > real'(burst))
      bucket[bank][port] = real'(burst);
  endfunction

  // a new rate keeps the level
  function void write_be_rate(int bank, int port, bit enable, int unsigned rate, real now_ns);
    refill(bank, port, now_ns);
    be_rate[bank][port] = rate;
    be_enable[bank][port] = enable;
    if (!enable) bucket[bank][port] = real'(be_burst[bank][port]);
  endfunction

  // the host port pads, xgmii frames carry their receive status
  function hg_expect predict(hg_frame frame, int ingress);
    hg_expect outcome = new();
    hg_bytes_t data = frame.data;
    int status = ReasonForwarded;
    bit [47:0] mac;
    bit [11:0] vid;
    bit outer_tag;
    bit [59:0] key;
    real end_ns;

    outcome.frame = frame;
    outcome.ingress = ingress;
    outcome.queued_at = $realtime;
    outcome.arrival_ns = ns_at(frame.start_time);
    // The specification stamps a host frame with the time of its first beat. As on the XGMII,
    // that is taken to be the clock edge that samples the beat, which ends the cycle of the
    // transfer and starts the next one, so the time is that of the cycle after the transfer.
    if (ingress == HostPort && exact_clock != null && frame.host_cycle >= 0) begin
      outcome.arrival_ns = real'(longint'(exact_clock.time_at(frame.host_cycle + 1) >> 32));
      outcome.exact_arrival = 1'b1;
    end
    if (ingress == HostPort) begin
      while (data.size() < 60) data.push_back(8'h00);
      if (frame.host_bad) status = ReasonCode;
      end_ns = outcome.arrival_ns + data.size() / 8 * ns_per_cycle;
      // a broken beat counts as eight bytes, and beats past 9,212 bytes are ignored
      if (host_keep_error_beat(frame) >= 0) begin
        int counted = 8 * (frame.host_keep.size() - 1);
        bit [7:0] last = frame.host_keep[$];
        counted += (last == 0 || (last & (last + 8'd1)) != 0) ? 8 : $countones(last);
        if (counted < 60) counted = 60;
        while (data.size() < counted) data.push_back(8'h00);
        if (host_keep_error_beat(frame) < 9212 / 8 + 1) status = ReasonCode;
      end
      if (data.size() > 9212) begin
        if (status == ReasonForwarded) status = ReasonOversize;
        data = data[0:9211];
      end
    end else begin
      // a frame cut short keeps its last four bytes on the wire as its FCS
      bit cut_short = frame.wire_length >= 0 && frame.wire_length < data.size() + 4;
      if (cut_short && frame.wire_length > 4) data = data[0:frame.wire_length-5];
      else if (cut_short) data.delete();
      if (frame.bad_preamble || frame.bad_sfd || frame.before_ready) status = ReasonRxDropped;
      else if (frame.code_error_at >= 0) begin
        status = ReasonCode;
        // an idle or start character ends the frame, and its last four bytes
        // before the character count as its FCS, so four or fewer leave nothing
        if ((frame.code_char == 8'h07 || frame.code_char == 8'hfb) && frame.code_error_at <= 4)
          data.delete();
        else if ((frame.code_char == 8'h07 || frame.code_char == 8'hfb)
                 && frame.code_error_at - 4 < data.size())
          data = data[0:frame.code_error_at-5];
      end
      else if (data.size() + 4 > 9216) status = ReasonOversize;
      else if (data.size() < 60) status = ReasonRunt;
      else if (frame.bad_fcs || (cut_short && data.size() > 0)) status = ReasonFcs;
      if (data.size() > 9212) data = data[0:9211];
      end_ns = outcome.arrival_ns + (data.size() + 12) * 0.8;
    end
    outcome.length = status == ReasonRxDropped ? 0 : data.size();
    if (sync_payload(data) >= 0) outcome.free_from = sync_payload(data) + 16;
    outcome.out_bytes = data;
    outcome.allowed = 16'(1 << status) | frame.allow_extra;
    expects.push_back(outcome);
    if (status == ReasonRxDropped) return outcome;

    header_key(data, ingress, mac, vid, outer_tag);
    key = make_key(mac, vid);
    if (data.size() < 6 || !keys.exists(key)) begin
      if (status == ReasonForwarded) outcome.allowed = 16'(1 << ReasonMiss) | frame.allow_extra;
      return outcome;
    end
    outcome.stream = int'(keys[key]);
    if (status != ReasonForwarded) return outcome;

    if (outcome.stream == either_stream && frame.start_time <= either_until) begin
      admit_either(outcome, either_old, either_new, data, outer_tag, ingress, end_ns);
      return outcome;
    end
    if (tt != null && frame.start_time >= either_bank_from && frame.start_time < either_bank_until)
    begin
      admit_either(outcome, streams[0][outcome.stream], streams[1][outcome.stream], data, outer_tag,
                   ingress, end_ns);
      return outcome;
    end
    admit(outcome, streams[tt != null ? tt.bank_at(outcome.arrival_ns) : active_bank][outcome.stream],
          data, outer_tag, ingress, end_ns);
    return outcome;
  endfunction

  // one outcome for each of two records, of which only the one taken counts
  function void admit_either(hg_expect outcome, hg_stream_rec_t first, hg_stream_rec_t second,
                             hg_bytes_t data, bit outer_tag, int ingress, real end_ns);
    hg_expect other = new();
    other.frame = outcome.frame;
    other.ingress = ingress;
    other.queued_at = outcome.queued_at;
    other.arrival_ns = outcome.arrival_ns;
    other.length = outcome.length;
    other.stream = outcome.stream;
    other.allowed = outcome.allowed;
    other.optional = 1'b1;
    outcome.optional = 1'b1;
    outcome.alternative = other;
    admit(other, second, data, outer_tag, ingress, end_ns);
    admit(outcome, first, data, outer_tag, ingress, end_ns);
  endfunction

  // checks after the lookup, then the copies into their queues
  function void admit(hg_expect outcome, hg_stream_rec_t record, hg_bytes_t data, bit outer_tag,
                      int ingress, real end_ns);
    hg_frame frame = outcome.frame;
    outcome.queue = record.class_code % 8;
    if (!record.valid || record.port_mask == 0 || (record.class_code == ClassTt && record.port_mask[HostPort])) begin
      outcome.allowed = 16'(1 << ReasonStreamInvalid) | frame.allow_extra;
      return;
    end
    outcome.class_code = int'(record.class_code);

    if (record.class_code == ClassTt && tt != null) begin
      tt.admit(outcome, record, data, outer_tag, ingress, end_ns);
      return;
    end
    if (record.class_code == ClassTt) begin
      if (data.size() + 4 > record.max_len) begin
        outcome.allowed = 16'(1 << ReasonTtLength) | frame.allow_extra;
        return;
      end
    end else if (record.class_code >= ClassRc0) begin
      bit [31:0] arrival = 32'(longint'($floor(outcome.arrival_ns - set_shift_ns)));
      int slack = int'(arrival - (rc_next[outcome.stream] - record.rc_jitter));
      bit near = !outcome.exact_arrival && real'(slack) > -policer_margin_ns
          && real'(slack) < policer_margin_ns;
      if (rc_busy[outcome.stream] && slack < 0) begin
        outcome.allowed |= 16'(1 << ReasonRcPoliced);
        if (!near && !frame.allow_extra[ReasonForwarded]) begin
          outcome.allowed = 16'(1 << ReasonRcPoliced) | frame.allow_extra;
          return;
        end
      end else begin
        if (rc_busy[outcome.stream] && near) outcome.allowed |= 16'(1 << ReasonRcPoliced);
        if (rc_busy[outcome.stream] && int'(rc_next[outcome.stream] - arrival) > 0)
          rc_next[outcome.stream] = rc_next[outcome.stream] + record.rc_interval;
        else rc_next[outcome.stream] = arrival + record.rc_interval;
        rc_busy[outcome.stream] = 1'b1;
      end
    end else begin
      // the bucket of the frame's epoch
      int bank = tt != null ? tt.bank_at(outcome.arrival_ns) : active_bank;
      real margin = 0.0;
      refill(bank, ingress, end_ns + admission_latency_ns);
      // a bucket that never refills holds whole bytes, so its verdict is exact
      if (be_rate[bank][ingress] != 0) margin = real'(be_rate[bank][ingress]) / 65536.0 * 200.0 + 2.0;
      if (be_enable[bank][ingress] && bucket[bank][ingress] < real'(data.size()) - margin) begin
        outcome.allowed = 16'(1 << ReasonBeRate) | frame.allow_extra;
        return;
      end
      if (be_enable[bank][ingress] && bucket[bank][ingress] < real'(data.size()) + margin)
        outcome.allowed |= 16'(1 << ReasonBeRate);
      bucket[bank][ingress] -= real'(data.size());
    end

    if (follow_reserved.exists(16 * ingress + record.class_code)
        && !follow_grant(16 * ingress + record.class_code, (data.size() + 63) / 64)) begin
      outcome.allowed = 16'(1 << ReasonBuffer) | frame.allow_extra;
      return;
    end
    judge_buffer(outcome);
    outcome.abort_allowed = abort_allowed || reset_drop_allowed || underrun_allowed;
    outcome.underrun_allowed = underrun_allowed;
    outcome.reset_drop_allowed = reset_drop_allowed;
    outcome.discard_allowed = discard_allowed && (discard_ports & record.port_mask) != 0;
    outcome.discard_ports = discard_allowed ? discard_ports & record.port_mask : 9'h000;
    outcome.mask = record.port_mask;
    if (record.pcp_rewrite && outer_tag) data[14] = {record.pcp, data[14][4:0]};
    outcome.out_bytes = data;
    outcome.allowed |= 16'(1 << ReasonForwarded);
    for (int port = 0; port < AllPorts; port++) begin
      if (record.port_mask[port] && !(tt != null && tt.lower_dropped(outcome, port)))
        lists[list_key(port, ingress, outcome.queue)].push_back(outcome);
    end
  endfunction

  function void follow_share(int ingress, int class_code, int unsigned reserved,
                            int unsigned threshold);
    follow_reserved[16*ingress+class_code] = reserved;
    follow_threshold[16*ingress+class_code] = threshold;
    follow_charge[16*ingress+class_code] = 0;
  endfunction

  // every followed frame has left the switch
  function void release_shares();
    foreach (follow_charge[pair]) follow_charge[pair] = 0;
    follow_pool_used = 0;
  endfunction

  // A refused cell ends the frame, and the cells it already holds return. The
  // shared pool is followed too when the test sets its size.
  function bit follow_grant(int pair, int cells);
    int unsigned used = follow_charge[pair];
    int pool_used = follow_pool_used;
    repeat (cells) begin
      if (used >= follow_reserved[pair]) begin
        if (used - follow_reserved[pair] >= follow_threshold[pair]) return 1'b0;
        if (follow_pool >= 0 && pool_used >= follow_pool) return 1'b0;
        pool_used++;
      end
      used++;
    end
    follow_charge[pair] = used;
    follow_pool_used = pool_used;
    return 1'b1;
  endfunction

  // buffer refusals judged in finish()
  function void judge_buffer(hg_expect outcome);
    if (!buffer_may_drop) return;
    outcome.buffer_judged = 1'b1;
    outcome.allowed |= 16'(1 << ReasonBuffer);
  endfunction

  // the word that carries an error end may hold bytes that are not the frame's own,
  // so an aborted copy is compared without its last eight bytes
  function bit frame_matches(hg_expect outcome, hg_frame frame, bit aborted);
    if (!aborted && outcome.free_from >= 0) begin
      if (frame.data.size() != outcome.out_bytes.size()) return 1'b0;
      foreach (frame.data[i])
      if (frame.data[i] != outcome.out_bytes[i] && (i < outcome.free_from || i >= outcome.free_from + 8))
        return 1'b0;
      return 1'b1;
    end
    if (!aborted)
      return frame.data.size() == outcome.out_bytes.size() && frame.same_bytes_as(
          outcome.out_bytes
      );
    if (frame.data.size() > outcome.out_bytes.size() + 8) return 1'b0;
    for (int i = 0; i + 8 < frame.data.size(); i++)
    if (frame.data[i] != outcome.out_bytes[i]) return 1'b0;
    return 1'b1;
  endfunction

  // a captured frame must be the first expected frame of one of its port's queues,
  // after frames that were allowed to be dropped
  function void on_egress(hg_frame frame);
    int port = frame.egress;
    bit aborted = frame.error_char || !frame.fcs_ok;
    int best_key = -1;
    int best_index = -1;
    if (tt != null && tt.on_egress(frame)) return;
    foreach (lists[key]) begin
      if (key / 256 != port) continue;
      if (port == HostPort && (key / 16) % 16 != frame.ingress) continue;
      foreach (lists[key][i]) begin
        hg_expect candidate = lists[key][i];
        if (frame_matches(candidate, frame, aborted) && (!aborted || candidate.abort_allowed)) begin
          if (best_index < 0 || i < best_index) begin
            best_key   = key;
            best_index = i;
          end
          break;
        end
        if (!candidate.skippable()) break;
      end
    end
    if (best_index < 0) begin
      unexpected++;
      tb_error($sformatf(
               "port %0d: unexpected %sframe len %0d [%s]",
               port,
               aborted ? "aborted " : "",
               frame.data.size(),
               hex_bytes(
                   frame.data, 32
               )
               ));
      return;
    end
    for (int i = 0; i < best_index; i++) void'(lists[best_key].pop_front());
    begin
      hg_expect outcome = lists[best_key].pop_front();
      outcome.leave(port, frame, aborted);
      if (record_departures) begin
        departures[port].push_back(outcome);
        departure_starts[port].push_back(frame.start_time);
      end
      if (port == HostPort && frame.stream != outcome.stream)
        tb_error($sformatf(
                 "host output tuser stream %0d, expected %0d", frame.stream, outcome.stream));
      checked++;
    end
  endfunction

  function int outstanding();
    int count = 0;
    foreach (lists[key])
    foreach (lists[key][i])
    if (!lists[key][i].droppable() && !lists[key][i].optional && !lists[key][i].discard_allowed)
      count++;
    return count;
  endfunction

  function hg_counter_t add_count(hg_counter_t counter, longint unsigned bytes, bit drop);
    if (drop) counter.drops++;
    else begin
      counter.frames++;
      counter.bytes += bytes;
    end
    return counter;
  endfunction

  // settle every outcome and build the expected counters
  function void finish();
    foreach (ingress_count[p, r]) begin
      ingress_count[p][r] = ingress_preset[p][r];
      ingress_bytes_unknown[p][r] = 1'b0;
    end
    foreach (egress_count[p, k]) egress_count[p][k] = egress_preset[p][k];
    stream_count = stream_preset;
    foreach (expects[i]) begin
      hg_expect outcome = resolve(expects[i]);
      bit [8:0] seen = outcome.delivered | outcome.aborted | outcome.egress_dropped;
      bit [8:0] discarded = 9'h000;
      if (outcome.allowed[ReasonForwarded] && (seen == outcome.mask || outcome.reset_drop_allowed))
        outcome.final_reason = ReasonForwarded;
      else if (outcome.allowed[ReasonForwarded] && outcome.discard_allowed
               && (seen & ~outcome.mask) == 0 && (outcome.mask & ~seen & ~outcome.discard_ports) == 0)
      begin
        outcome.final_reason = ReasonForwarded;
        discarded = outcome.mask & ~seen;
      end else if (seen == 0 && outcome.droppable()) outcome.final_reason = outcome.drop_reason();
      else if (seen == 0) begin
        tb_error($sformatf(
                 "%s to ports 0x%03x never left the switch", outcome.frame.describe(), outcome.mask
                 ));
        outcome.final_reason = ReasonForwarded;
      end else begin
        tb_error($sformatf(
                 "%s left on ports 0x%03x of 0x%03x", outcome.frame.describe(), seen, outcome.mask
                 ));
        outcome.final_reason = ReasonForwarded;
      end
      // a frame cut by a reset counts the bytes that were received before the cut
      if (outcome.final_reason == ReasonTruncated)
        ingress_bytes_unknown[outcome.ingress][ReasonTruncated] = 1'b1;
      ingress_count[outcome.ingress][outcome.final_reason] =
          add_count(ingress_count[outcome.ingress][outcome.final_reason], outcome.length, 1'b0);
      if (outcome.stream >= 0 && outcome.final_reason != ReasonRxDropped) begin
        if (!stream_count.exists(outcome.stream)) stream_count[outcome.stream] = '{default: 0};
        stream_count[outcome.stream] = add_count(stream_count[outcome.stream], outcome.length,
                                                 outcome.final_reason != ReasonForwarded);
      end
      expects[i].final_reason = outcome.final_reason;
      expects[i].discarded = discarded;
      outcome.discarded = discarded;
      for (int port = 0; port < AllPorts; port++) begin
        if (discarded[port])
          egress_count[port][KindQueueDiscard] = add_count(
              egress_count[port][KindQueueDiscard], 0, 1'b0
          );
        if (outcome.delivered[port])
          egress_count[port][KindSent] = add_count(
              egress_count[port][KindSent], outcome.out_bytes.size(), 1'b0
          );
        if (outcome.reset_drop_allowed && outcome.final_reason == ReasonForwarded && outcome.mask[port]
            && !outcome.delivered[port])
          egress_count[port][KindResetDrop] = add_count(
              egress_count[port][KindResetDrop], outcome.out_bytes.size(), 1'b0
          );
        else if (outcome.aborted[port] && outcome.underrun_allowed)
          egress_count[port][KindUnderrun] = add_count(
              egress_count[port][KindUnderrun], outcome.out_bytes.size(), 1'b0
          );
        else if (outcome.aborted[port])
          egress_count[port][KindEccAbort] = add_count(
              egress_count[port][KindEccAbort], outcome.out_bytes.size(), 1'b0
          );
      end
    end
    judge_admissions();
    if (tt != null) tt.finish();
  endfunction

  function int pair_of(int port, int class_code);
    return 10 * port + class_code + 1;
  endfunction

  // a frame without a class has no reserved share
  function int pair_reserved(int pair);
    if (pair % 10 == 0) return 0;
    return int'(share_reserved[pair/10][pair%10-1]);
  endfunction

  // earliest charge of cell k
  function realtime cell_time(hg_expect outcome, int k);
    if (outcome.ingress == HostPort) return outcome.frame.start_time + real'(8 * k) * core_period;
    return outcome.frame.start_time + real'(8 + 64 * k) * 800.0 - 6400.0;
  endfunction

  // latest charge of cell k. The write of a cell has no specified latency, so it is given the
  // admission bound after the cell's last byte.
  function realtime cell_deadline(hg_expect outcome, int k);
    int last = 64 * k + 63 < outcome.length ? 64 * k + 63 : outcome.length - 1;
    realtime arrived;
    if (outcome.ingress == HostPort)
      arrived = outcome.frame.start_time + real'(last / 8 + 1) * core_period;
    else arrived = outcome.frame.start_time + real'(8 + last + 1) * 800.0;
    if (arrived > outcome.queued_at) arrived = outcome.queued_at;
    return arrived + admission_bound;
  endfunction

  // release window of a frame's cells. A copy that never showed at egress may have freed
  // them at admission or never.
  function void release_window(hg_expect outcome, output realtime early, output realtime late,
                               output bit released);
    realtime decided = outcome.queued_at + admission_bound;
    released = 1'b1;
    if (outcome.final_reason != ReasonForwarded) begin
      early = decided;
      late  = decided;
      return;
    end
    early = outcome.queued_at;
    late  = decided;
    for (int port = 0; port < AllPorts; port++) begin
      if (!outcome.mask[port]) continue;
      if (outcome.delivered[port] || outcome.aborted[port]) begin
        if (outcome.left_start[port] - egress_lead > early) early = outcome.left_start[port] - egress_lead;
        if (outcome.left_end[port] + release_latency > late) late = outcome.left_end[port] + release_latency;
      end else released = 1'b0;
    end
  endfunction

  // pool and pair use after every change
  function void sweep(int bound, hg_charge_t changes[$]);
    int charged[90];
    int total = 0;
    foreach (charged[pair]) charged[pair] = 0;
    pool_times[bound].delete();
    pool_use[bound].delete();
    for (int pair = 0; pair < 90; pair++) begin
      pair_changes[bound][pair].delete();
      pair_use[bound][pair].delete();
    end
    changes.sort(change) with (change.at);
    foreach (changes[i]) begin
      int pair = changes[i].pair;
      int reserved = pair_reserved(pair);
      int beyond = charged[pair] > reserved ? charged[pair] - reserved : 0;
      charged[pair] += changes[i].cells;
      total += (charged[pair] > reserved ? charged[pair] - reserved : 0) - beyond;
      pool_times[bound].push_back(changes[i].at);
      pool_use[bound].push_back(total);
      pair_changes[bound][pair].push_back(i);
      pair_use[bound][pair].push_back(charged[pair]);
    end
  endfunction

  // last change up to t
  function int change_at(int bound, realtime t);
    int low = 0;
    int high = pool_times[bound].size() - 1;
    int found = -1;
    while (low <= high) begin
      int middle = (low + high) / 2;
      if (pool_times[bound][middle] <= t) begin
        found = middle;
        low = middle + 1;
      end else high = middle - 1;
    end
    return found;
  endfunction

  // pool use of the other pairs
  function int others_after(int bound, int pair, int i);
    int low = 0;
    int high = pair_changes[bound][pair].size() - 1;
    int own = 0;
    int reserved = pair_reserved(pair);
    if (i < 0) return 0;
    while (low <= high) begin
      int middle = (low + high) / 2;
      if (pair_changes[bound][pair][middle] <= i) begin
        own = pair_use[bound][pair][middle];
        low = middle + 1;
      end else high = middle - 1;
    end
    return pool_use[bound][i] - (own > reserved ? own - reserved : 0);
  endfunction

  // extreme pool use of the other pairs
  function int pool_extreme(int bound, bit highest, int pair, realtime from, realtime to);
    int i = change_at(bound, from);
    int extreme = others_after(bound, pair, i);
    i++;
    while (i < pool_times[bound].size() && pool_times[bound][i] <= to) begin
      int others = others_after(bound, pair, i);
      if (highest ? others > extreme : others < extreme) extreme = others;
      i++;
    end
    return extreme;
  endfunction

  // judge every frame that buffer admission may refuse. The earlier frames of its own ingress
  // port are stored first, so they count as charged before any cell of the judged frame.
  function void judge_admissions();
    hg_expect settled[$];
    hg_charge_t high_changes[$];
    hg_charge_t low_changes[$];
    int reserved_total = 0;
    int pool_most;
    int pool_least;
    bit pending = 1'b0;

    foreach (expects[i]) begin
      hg_expect outcome = resolve(expects[i]);
      outcome.final_reason = expects[i].final_reason;
      settled.push_back(outcome);
      if (outcome.buffer_judged && !outcome.buffer_checked) pending = 1'b1;
    end
    if (!pending) return;
    foreach (share_reserved[p, c]) reserved_total += int'(share_reserved[p][c]);
    pool_most  = BufferCells - reserved_total;
    pool_least = pool_most - lost_cells();

    // both bounds over time
    foreach (settled[i]) begin
      hg_expect outcome = settled[i];
      int pair = pair_of(outcome.ingress, outcome.class_code);
      int cells = outcome.cells();
      realtime early;
      realtime late;
      bit released;
      if (outcome.final_reason == ReasonRxDropped || cells == 0) continue;
      release_window(outcome, early, late, released);
      for (int k = 0; k < cells; k++)
      high_changes.push_back(hg_charge_t'{cell_time(outcome, k), pair, 1});
      if (released) high_changes.push_back(hg_charge_t'{late, pair, -cells});
      if (outcome.final_reason == ReasonForwarded) begin
        for (int k = 0; k < cells; k++) begin
          if (cell_deadline(outcome, k) >= early) continue;
          low_changes.push_back(hg_charge_t'{cell_deadline(outcome, k), pair, 1});
          low_changes.push_back(hg_charge_t'{early, pair, -1});
        end
      end
    end
    sweep(HighBound, high_changes);
    sweep(LowBound, low_changes);

    // each ingress port in arrival order
    for (int port = 0; port < AllPorts; port++) begin
      hg_held_t held_high[10][$];
      hg_held_t held_low[10][$];
      foreach (settled[i]) begin
        hg_expect outcome = settled[i];
        int cells = outcome.cells();
        int slot = outcome.class_code + 1;
        realtime decided = outcome.queued_at + admission_bound;
        realtime early;
        realtime late;
        bit released;
        if (outcome.ingress != port || outcome.final_reason == ReasonRxDropped || cells == 0) continue;
        for (int s = 0; s < 10; s++) begin
          for (int j = held_high[s].size() - 1; j >= 0; j--)
          if (held_high[s][j].released && held_high[s][j].free_at <= outcome.frame.start_time)
            held_high[s].delete(j);
          for (int j = held_low[s].size() - 1; j >= 0; j--)
          if (held_low[s][j].free_at <= cell_deadline(outcome, 0)) held_low[s].delete(j);
        end

        if (outcome.buffer_judged && !outcome.buffer_checked && slot > 0) begin
          int pair = pair_of(port, outcome.class_code);
          int reserved = int'(share_reserved[port][outcome.class_code]);
          int threshold = int'(share_threshold[port][outcome.class_code]);
          int pool_most_all = pool_extreme(HighBound, 1'b1, pair, outcome.frame.start_time, decided);
          int pool_least_all = pool_extreme(LowBound, 1'b0, pair, cell_time(outcome, 0), decided);
          int most;
          int least;
          int most_others = 0;
          int least_others = 0;
          int accept_cell = -1;
          int refuse_cell = -1;
          bit must_accept = 1'b1;
          bit must_refuse = 1'b0;

          // every cell granted at the high bound
          for (int k = 0; k < cells && must_accept; k++) begin
            most = k;
            foreach (held_high[slot][j])
            if (!held_high[slot][j].released || held_high[slot][j].free_at > cell_time(outcome, k))
              most += held_high[slot][j].cells;
            foreach (held_high[0][j])
            if (!held_high[0][j].released || held_high[0][j].free_at > cell_time(outcome, k))
              most += held_high[0][j].cells;
            if (most < reserved) continue;
            most_others = pool_most_all;
            if (most - reserved < threshold && most_others + most - reserved >= pool_least)
              most_others = pool_extreme(HighBound, 1'b1, pair, cell_time(outcome, k), decided);
            if (most - reserved >= threshold || most_others + most - reserved >= pool_least) begin
              must_accept = 1'b0;
              accept_cell = k;
            end
          end

          // some cell refused at the low bound
          for (int k = 0; k < cells && !must_refuse; k++) begin
            least = k;
            foreach (held_low[slot][j])
            if (held_low[slot][j].free_at > cell_deadline(outcome, k)) least += held_low[slot][j].cells;
            if (least < reserved) continue;
            least_others = pool_least_all;
            if (least - reserved < threshold && least_others + least - reserved < pool_most
                && pool_most_all + least - reserved >= pool_most)
              least_others = pool_extreme(LowBound, 1'b0, pair, cell_time(outcome, k),
                                          cell_deadline(outcome, k));
            if (least - reserved >= threshold || least_others + least - reserved >= pool_most) begin
              must_refuse = 1'b1;
              refuse_cell = k;
            end
          end

          if (buffer_trace)
            $display(
                "buffer: %s port %0d class %0d cells %0d, full at cell %0d high, %0d low, other pairs %0d..%0d, %s",
                outcome.frame.describe(),
                port,
                outcome.class_code,
                cells,
                accept_cell,
                refuse_cell,
                pool_least_all,
                pool_most_all,
                hg_reason_e'(outcome.final_reason)
            );
          expects[i].buffer_checked = 1'b1;
          outcome.buffer_checked = 1'b1;
          buffer_judged++;
          if (must_accept && must_refuse)
            tb_error($sformatf("%s: buffer bounds crossed at cell %0d", outcome.frame.describe(),
                               refuse_cell));
          if (must_accept) buffer_must_accept++;
          else if (must_refuse) buffer_must_refuse++;
          else begin
            buffer_either++;
            if (outcome.final_reason == ReasonBuffer) buffer_either_refused++;
          end
          if (must_accept && outcome.final_reason == ReasonBuffer)
            tb_error($sformatf(
                     "%s refused by buffer admission, but port %0d class %0d held at most %0d cells before its last cell (reserved %0d, threshold %0d) and other pairs at most %0d of the shared pool of %0d",
                     outcome.frame.describe(),
                     port,
                     outcome.class_code,
                     most,
                     reserved,
                     threshold,
                     most_others,
                     pool_least
                     ));
          if (must_refuse && outcome.final_reason == ReasonForwarded)
            tb_error($sformatf(
                     "%s forwarded, but port %0d class %0d held at least %0d cells before cell %0d (reserved %0d, threshold %0d) and other pairs at least %0d of the shared pool of %0d",
                     outcome.frame.describe(),
                     port,
                     outcome.class_code,
                     least,
                     refuse_cell,
                     reserved,
                     threshold,
                     least_others,
                     pool_most
                     ));
        end

        release_window(outcome, early, late, released);
        held_high[slot].push_back(hg_held_t'{late, released, cells});
        if (outcome.final_reason == ReasonForwarded)
          held_low[slot].push_back(hg_held_t'{early, 1'b1, cells});
      end
    end
    $display("BUFFER judged %0d: %0d must be accepted, %0d must be refused, %0d either way (%0d of them refused)",
             buffer_judged, buffer_must_accept, buffer_must_refuse, buffer_either,
             buffer_either_refused);
  endfunction

  // the outcome of the record that the frame saw, judged by where its copies went
  function hg_expect resolve(hg_expect outcome);
    hg_expect other = outcome.alternative;
    bit [8:0] seen_first;
    bit [8:0] seen_other;
    if (other == null) return outcome;
    seen_first = outcome.delivered | outcome.aborted | outcome.egress_dropped;
    seen_other = other.delivered | other.aborted | other.egress_dropped;
    if (seen_first != 0 && seen_other != 0) begin
      tb_error($sformatf(
               "%s left under both records, on ports 0x%03x and 0x%03x",
               outcome.frame.describe(),
               seen_first,
               seen_other
               ));
      return outcome;
    end
    if (seen_other != 0) return other;
    if (seen_first != 0) return outcome;
    if (outcome.allowed[ReasonForwarded] && !other.allowed[ReasonForwarded]) return other;
    return outcome;
  endfunction

  // a core reset loses every frame inside the switch and clears the counters
  function void forget_all();
    expects.delete();
    lists.delete();
    clear_presets();
  endfunction

  // LOST_CELLS once every frame has left. A frame with a discarded copy is
  // never freed, because that copy sends no release, so its cells count
  // once. A frame discarded in two queues is counted twice by the steps, and
  // the excess comes off again as other frames are freed.
  function int lost_cells();
    int total = 0;
    foreach (expects[i]) if (expects[i].discarded != 0) total += expects[i].cells();
    return total;
  endfunction

  function int count_final(int reason);
    int count = 0;
    foreach (expects[i]) if (expects[i].final_reason == reason) count++;
    return count;
  endfunction
endclass
