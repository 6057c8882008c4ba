localparam int MacPorts = 8;
localparam int unsigned TtEntries = 1024;
localparam int unsigned TtLeadNs = 256;
localparam int unsigned TtHandleSlackNs = 40;
localparam int unsigned TtAdmissionNs = 512;
localparam int unsigned TtGapNs = 12;
localparam int unsigned TtLaunchErrorNs = 8;
localparam real TtAccuracyNs = 6.4;
localparam int unsigned TtStartMarginNs = 12288;
localparam bit [29:0] TtNoGapLimit = 30'h3fff_ffff;

localparam bit [15:0] RegSchedCommand = 16'h0a00;
localparam bit [15:0] RegSchedStatus = 16'h0a04;
localparam bit [15:0] RegCommitCycle = 16'h0a08;
localparam bit [15:0] RegSchedResult = 16'h0a0c;
localparam bit [15:0] RegValidateResult = 16'h0a10;
localparam bit [15:0] RegActivatedCycle = 16'h0a14;
localparam bit [15:0] RegEntrySelect = 16'h0a20;
localparam bit [15:0] RegEntryOffset = 16'h0a24;
localparam bit [15:0] RegEntryStream = 16'h0a28;
localparam bit [15:0] RegEntryCommand = 16'h0a2c;
localparam bit [15:0] RegEntryStatus = 16'h0a30;
localparam bit [15:0] RegEntryResOffset = 16'h0a34;
localparam bit [15:0] RegEntryResStream = 16'h0a38;

localparam int SchedValidate = 1;
localparam int SchedCommit = 2;
localparam int SchedAbort = 3;
localparam int SchedResultStarted = 1;

function automatic bit [15:0] reg_table_length(int bank, int port);
  return 16'h0a80 + 16'(32 * bank + 4 * port);
endfunction

function automatic bit [15:0] reg_largest_gap(int bank, int port);
  return 16'h0ac0 + 16'(32 * bank + 4 * port);
endfunction

// wire time of a stored length, preamble to terminate, in whole ns rounded up
function automatic int unsigned tt_wire_ns(int unsigned length);
  return ((length + 12) * 4 + 4) / 5;
endfunction

typedef struct {
  int unsigned offset;
  int          stream;
  bit          next_cycle;
} hg_tt_entry_t;

class hg_tt_slot_frame;
  hg_expect outcome;
  longint   cycle;
endclass

class hg_tt_launch;
  hg_expect outcome;
  int       stream;
  longint   cycle;
  real      entry_ns;
endclass

class hg_tt_model;
  hg_model         model;

  // schedule mirror
  longint unsigned cycle_len                                  = 1000000;
  hg_tt_entry_t    tables          [       2] [MacPorts] [$];
  longint unsigned largest_gap     [       2] [MacPorts];
  int              active_bank;
  bit              synced                                     = 1'b1;

  // boundary cycles of the commits that activate, each flipping the bank, and those whose
  // since has left the boundary 16,384 ns after the activation, which flip every cycle
  longint          activations     [       $];
  bit              released[int];

  // dispatcher position, the next entry to handle on each port
  bit              running;
  real             stop_ns;
  bit              cursor_valid    [MacPorts];
  longint          cursor_cycle    [MacPorts];
  int              cursor_index    [MacPorts];

  // slot queues by port and stream, key 4096 p + stream
  hg_tt_slot_frame slots[int]                 [       $];
  hg_tt_launch     launches        [MacPorts] [       $];
  real             handled_ns      [MacPorts] [       $];
  real             lower_start     [MacPorts] [       $];
  real             lower_end       [MacPorts] [       $];

  hg_counter_t     late            [MacPorts];
  hg_counter_t     empty           [MacPorts];
  hg_counter_t     gap_drops       [MacPorts];
  hg_counter_t     scrubbed        [MacPorts];

  // launches that found the transmitter still busy, and the end of the last frame on each wire;
  // only a test that puts an unguarded frame ahead of an entry sets late_expected
  bit              late_expected;
  hg_counter_t     late_launch     [MacPorts];
  hg_counter_t     sync_late       [MacPorts];
  real             late_by         [MacPorts] [       $];
  bit              late_was_sync   [MacPorts] [       $];
  real             wire_end        [MacPorts];
  real             start_times     [       $];

  // measured results
  int unsigned     launched        [MacPorts];
  real             worst_early     [MacPorts];
  real             worst_late      [MacPorts];
  int unsigned     guard_checked;
  int unsigned     off_time;
  real             closest_end                                = 1.0e9;
  int unsigned     admitted;
  real             calibration_ns                             = 2.0;

  bit              trace;

  // forwarded sync frames, checked against the wire times
  bit              check_sync;
  int unsigned     sync_checked;
  real             worst_residence;

  function new(hg_model base_model);
    model = base_model;
    model.tt = this;
    trace = $test$plusargs("TT_TRACE");
    for (int bank = 0; bank < 2; bank++)
      for (int port = 0; port < MacPorts; port++) largest_gap[bank][port] = TtNoGapLimit;
    foreach (worst_early[p]) begin
      worst_early[p] = 0.0;
      worst_late[p]  = 0.0;
    end
  endfunction

  function real entry_time(int port, longint cycle, int index);
    return cycle_start(cycle) + real'(tables[bank_of(cycle)][port][index].offset);
  endfunction

  // Times below 0 stand for synchronized times just below 2^64, and cycles below 0 for the
  // cycles before the wrap. The last of them is cut short at the wrap unless the cycle
  // length divides 2^64.
  function longint unsigned wrap_length();
    return 64'hffff_ffff_ffff_ffff % cycle_len + 1;
  endfunction

  function real cycle_start(longint cycle);
    if (cycle >= 0) return real'(cycle) * real'(cycle_len);
    return real'(cycle + 1) * real'(cycle_len) - real'(wrap_length());
  endfunction

  function longint cycle_of(real ns);
    if (ns >= 0.0) return longint'($floor(ns / real'(cycle_len)));
    return longint'($floor((ns + real'(wrap_length())) / real'(cycle_len))) - 1;
  endfunction

  // cluster cycle number modulo 2^32
  function bit [31:0] cycle_number(longint cycle);
    if (cycle >= 0) return 32'(cycle);
    return 32'(64'hffff_ffff_ffff_ffff / cycle_len + 64'(cycle + 1));
  endfunction

  function int bank_of(longint cycle);
    int bank = active_bank;
    foreach (activations[i]) if (cycle >= activations[i] || released.exists(i)) bank = 1 - bank;
    return bank;
  endfunction

  // the retire interval of an activation is over, so cycles before its boundary take the
  // active bank too
  function void release_since(int index, real now_ns);
    advance_all(now_ns);
    released[index] = 1'b1;
  endfunction

  // the bank of a frame that arrives at ns, the active one while stopped
  function int bank_at(real ns);
    return running ? bank_of(cycle_of(ns)) : active_bank;
  endfunction

  function int entry_of(int bank, int port, int stream);
    for (int i = 0; i < tables[bank][port].size(); i++)
    if (tables[bank][port][i].stream == stream) return i;
    return -1;
  endfunction

  static function int slot_key(int port, int stream);
    return 4096 * port + stream;
  endfunction

  // next_cycle and the largest usable gap, as the validator records them
  function void validate(int bank);
    for (int port = 0; port < MacPorts; port++) begin
      int count = tables[bank][port].size();
      longint unsigned widest = 0;
      for (int i = 0; i < count; i++) begin
        hg_stream_rec_t record = model.streams[bank][tables[bank][port][i].stream];
        longint unsigned after = i + 1 < count ? tables[bank][port][i+1].offset
            : tables[bank][port][0].offset + cycle_len;
        longint unsigned busy = tables[bank][port][i].offset + TtGapNs;
        busy += tt_wire_ns(record.max_len - 4);
        tables[bank][port][i].next_cycle = tables[bank][port][i].offset < record.window_open;
        if (after > busy && after - busy > widest) widest = after - busy;
      end
      largest_gap[bank][port] = count == 0 ? TtNoGapLimit : widest;
    end
  endfunction

  // the seek after a step or a time set passes every entry whose handling time has been
  // reached when it is read, one entry per core cycle from entry 0 of the current cycle
  function void seek(real at_ns, real margin_ns = 100.0);
    running = 1'b1;
    stop_ns = 1.0e30;
    start_times.push_back(at_ns);
    for (int port = 0; port < MacPorts; port++) begin
      longint cycle = cycle_of(at_ns);
      int count = tables[bank_of(cycle)][port].size();
      cursor_valid[port] = 1'b1;
      cursor_cycle[port] = cycle;
      cursor_index[port] = 0;
      for (int index = 0; index < count; index++) begin
        real handle_ns = entry_time(port, cycle, index) - TtLeadNs;
        real read_ns = at_ns + real'(index) * model.ns_per_cycle;
        if (handle_ns > read_ns - margin_ns && handle_ns < read_ns + margin_ns)
          tb_error($sformatf(
                   "tt model: seek at %.0f ns too close to port %0d entry %0d", at_ns, port, index
                   ));
        if (handle_ns > read_ns) break;
        cursor_index[port] = index + 1;
      end
      if (cursor_index[port] == count) begin
        cursor_index[port] = 0;
        cursor_cycle[port] = cycle + 1;
      end
    end
  endfunction

  // the seek after a start passes every entry due less than the activation margin after it,
  // across cycle ends
  function void start(real at_ns, real margin_ns = 100.0);
    real limit_ns = at_ns + real'(TtStartMarginNs);
    running = 1'b1;
    stop_ns = 1.0e30;
    for (int port = 0; port < MacPorts; port++) begin
      longint cycle = cycle_of(at_ns);
      int index = 0;
      cursor_valid[port] = 1'b1;
      forever begin
        int count = tables[bank_of(cycle)][port].size();
        real entry_ns;
        if (count == 0) begin
          if (cycle_start(cycle + 1) > limit_ns) break;
          cycle++;
          continue;
        end
        entry_ns = entry_time(port, cycle, index);
        if (entry_ns > limit_ns - margin_ns && entry_ns < limit_ns + margin_ns)
          tb_error($sformatf(
                   "tt model: start at %.0f ns puts port %0d entry %0d at the margin's end",
                   at_ns,
                   port,
                   index
                   ));
        if (entry_ns >= limit_ns) break;
        index++;
        if (index == count) begin
          index = 0;
          cycle++;
        end
      end
      cursor_cycle[port] = cycle;
      cursor_index[port] = index;
    end
  endfunction

  function void stop(real at_ns, real margin_ns = 100.0);
    for (int port = 0; port < MacPorts; port++) begin
      advance(port, at_ns - margin_ns);
      if (cursor_valid[port] && tables[bank_of(cursor_cycle[port])][port].size() > 0) begin
        real handle_ns = entry_time(port, cursor_cycle[port], cursor_index[port]) - TtLeadNs;
        if (handle_ns < at_ns + margin_ns)
          tb_error($sformatf("tt model: stop at %.0f ns too close to a port %0d entry", at_ns, port
                   ));
      end
      cursor_valid[port] = 1'b0;
    end
    active_bank = bank_of(cycle_of(at_ns));
    model.active_bank = active_bank;
    activations.delete();
    released.delete();
    running = 1'b0;
    stop_ns = at_ns;
  endfunction

  // a time set moves the end of every frame already on a wire into the new time
  function void moved(real delta_ns);
    foreach (wire_end[port]) wire_end[port] += delta_ns;
  endfunction

  // handle every entry of a port whose handling time has passed
  function void advance(int port, real now_ns);
    while (cursor_valid[port]) begin
      int  bank = bank_of(cursor_cycle[port]);
      real entry_ns;
      // an empty table passes its cycle
      if (tables[bank][port].size() == 0) begin
        if (cycle_start(cursor_cycle[port] + 1) - TtLeadNs > now_ns) break;
        cursor_cycle[port]++;
        continue;
      end
      entry_ns = entry_time(port, cursor_cycle[port], cursor_index[port]);
      if (entry_ns - TtLeadNs > now_ns) break;

      // an entry past the end of a cycle cut short by the wrap waits for the seek
      if (cursor_cycle[port] < 0 && entry_ns >= cycle_start(cursor_cycle[port] + 1)) break;
      handle(port, cursor_cycle[port], tables[bank][port][cursor_index[port]], entry_ns);
      cursor_index[port]++;
      if (cursor_index[port] == tables[bank][port].size()) begin
        cursor_index[port] = 0;
        cursor_cycle[port]++;
      end
    end
  endfunction

  function void advance_all(real now_ns);
    for (int port = 0; port < MacPorts; port++) advance(port, now_ns);
  endfunction

  // slot service of one entry
  function void handle(int port, longint cycle, hg_tt_entry_t entry, real entry_ns);
    longint target = cycle - longint'(entry.next_cycle);
    int key = slot_key(port, entry.stream);
    bit sent = 1'b0;
    handled_ns[port].push_back(entry_ns);
    if (trace)
      $display("tt: port %0d entry of stream %0d at %.1f ns handled", port, entry.stream, entry_ns);
    if (slots.exists(key)) begin
      while (slots[key].size() > 0
             && int'(cycle_number(slots[key][0].cycle) - cycle_number(target)) < 0) begin
        hg_tt_slot_frame frame = slots[key].pop_front();
        late[port].frames++;
        late[port].bytes += frame.outcome.out_bytes.size();
        frame.outcome.egress_dropped[port] = 1'b1;
      end
      if (slots[key].size() > 0 && cycle_number(slots[key][0].cycle) == cycle_number(target)) begin
        hg_tt_slot_frame frame = slots[key].pop_front();
        hg_tt_launch launch = new();
        launch.outcome = frame.outcome;
        launch.stream = entry.stream;
        launch.cycle = cycle;
        launch.entry_ns = entry_ns;
        launches[port].push_back(launch);
        sent = 1'b1;
      end
    end
    if (!sent) empty[port].frames++;
  endfunction

  // an entry of the stream handled while the frame is between its end and its slot
  function bit races_entry(int port, int stream, real end_ns);
    int  bank = bank_of(cycle_of(end_ns - 50.0));
    int  index = entry_of(bank, port, stream);
    real handle_ns;
    if (!running || index < 0) return 1'b0;
    handle_ns = cycle_start(cycle_of(end_ns - 50.0)) + real'(tables[bank][port][index].offset)
        - TtLeadNs;
    if (handle_ns < end_ns - 50.0) handle_ns += real'(cycle_len);
    return handle_ns < end_ns + real'(TtAdmissionNs) + 50.0;
  endfunction

  function bit near_edge(real value_ns, real edge_ns);
    return value_ns > edge_ns - 8.0 && value_ns < edge_ns + 8.0;
  endfunction

  // admission of a TT frame after the stream checks of the base model
  function void admit(hg_expect outcome, hg_stream_rec_t record, hg_bytes_t data, bit outer_tag,
                      int ingress, real end_ns);
    hg_frame frame = outcome.frame;
    real arrival = outcome.arrival_ns;
    longint cycle = cycle_of(arrival);
    real cycle_ns = arrival - cycle_start(cycle);
    real length_ns = cycle_start(cycle + 1) - cycle_start(cycle);
    bit [8:0] room = '0;
    outcome.queue = ClassTt;
    if (!synced) begin
      outcome.allowed = 16'(1 << ReasonTtUnsync) | frame.allow_extra;
      return;
    end
    if (data.size() + 4 > record.max_len) begin
      outcome.allowed = 16'(1 << ReasonTtLength) | frame.allow_extra;
      return;
    end
    // a host frame's arrival is exact, so it may sit on an edge
    if (!outcome.exact_arrival && (near_edge(
            cycle_ns, real'(record.window_open)
        ) || near_edge(
            cycle_ns, real'(record.window_close)
        ) || near_edge(
            cycle_ns, 0.0
        ) || near_edge(
            cycle_ns, length_ns
        )))
      tb_error($sformatf(
               "tt model: %s arrives at %.1f ns, too close to a window or cycle edge",
               frame.describe(),
               cycle_ns
               ));
    if (cycle_ns < real'(record.window_open) || cycle_ns > real'(record.window_close)) begin
      outcome.allowed = 16'(1 << ReasonTtWindow) | frame.allow_extra;
      return;
    end

    for (int port = 0; port < MacPorts; port++) begin
      if (!record.port_mask[port]) continue;
      advance(port, end_ns);
      if (races_entry(port, outcome.stream, end_ns))
        tb_error($sformatf(
                 "tt model: %s ends at %.0f ns, too close to its entry on port %0d",
                 frame.describe(),
                 end_ns,
                 port
                 ));
      if (!slots.exists(
              slot_key(port, outcome.stream)
          ) || slots[slot_key(
              port, outcome.stream
          )].size() < 2)
        room[port] = 1'b1;
    end
    if (room == 0) begin
      outcome.allowed = 16'(1 << ReasonTtSlotFull) | frame.allow_extra;
      return;
    end

    model.judge_buffer(outcome);
    outcome.abort_allowed = model.abort_allowed;
    outcome.mask = room;
    if (record.pcp_rewrite && outer_tag) data[14] = {record.pcp, data[14][4:0]};
    outcome.out_bytes = data;
    outcome.allowed |= 16'(1 << ReasonForwarded);
    admitted++;
    for (int port = 0; port < MacPorts; port++) begin
      if (room[port]) begin
        hg_tt_slot_frame entry = new();
        entry.outcome = outcome;
        entry.cycle   = cycle;
        slots[slot_key(port, outcome.stream)].push_back(entry);
      end
    end
  endfunction

  // an empty table leaves the cycle less 128 ns, although LARGEST_GAP reads all ones
  function longint unsigned usable_gap(int bank, int port);
    if (tables[bank][port].size() == 0) return cycle_len - 128;
    return largest_gap[bank][port];
  endfunction

  // a lower-class copy that can never pass the guard is dropped at the head of its queue
  function bit lower_dropped(hg_expect outcome, int port);
    int unsigned length = outcome.out_bytes.size();
    if (!running || port >= MacPorts) return 1'b0;
    if (tt_wire_ns(length) + TtGapNs + TtLaunchErrorNs
        <= usable_gap(bank_at(outcome.arrival_ns), port))
      return 1'b0;
    gap_drops[port].frames++;
    gap_drops[port].bytes += length;
    outcome.egress_dropped[port] = 1'b1;
    return 1'b1;
  endfunction

  // the stream's frames leave every port that the record no longer routes
  function void scrub(int stream, hg_stream_rec_t record);
    for (int port = 0; port < MacPorts; port++) begin
      int key = slot_key(port, stream);
      if (record.valid && record.class_code == ClassTt && record.port_mask[port]) continue;
      if (!slots.exists(key)) continue;
      for (int i = 0; i < slots[key].size(); i++) begin
        scrubbed[port].frames++;
        scrubbed[port].bytes += slots[key][i].outcome.out_bytes.size();
        slots[key][i].outcome.egress_dropped[port] = 1'b1;
      end
      slots.delete(key);
    end
  endfunction

  // the residence time that the switch added to a forwarded sync frame, against the wire times
  function void check_residence(hg_frame frame);
    hg_expect found = null;
    int field;
    longint added = 0;
    longint sent = 0;
    real residence;
    real start_ns;
    if (frame.egress >= MacPorts || frame.error_char || !frame.fcs_ok) return;
    field = hg_model::sync_payload(frame.data);
    if (field < 0) return;
    field += 16;
    foreach (model.expects[i]) begin
      hg_expect outcome = model.expects[i];
      bit same = outcome.out_bytes.size() == frame.data.size();
      for (int b = 0; b < frame.data.size() && same; b++)
      if ((b < field || b >= field + 8) && outcome.out_bytes[b] != frame.data[b]) same = 1'b0;
      if (same) found = outcome;
    end
    if (found == null) return;
    for (int b = 0; b < 8; b++) begin
      added = (added << 8) | longint'(frame.data[field+b]);
      sent  = (sent << 8) | longint'(found.out_bytes[field+b]);
    end
    start_ns  = model.ns_at(frame.start_time);
    residence = real'(added - sent) / 65536.0 - (start_ns - found.arrival_ns);
    if (residence < 0) residence = -residence;
    if (residence > worst_residence) worst_residence = residence;
    sync_checked++;
    if (residence > TtAccuracyNs + 5.2 + calibration_ns)
      tb_error($sformatf(
               "port %0d: sync frame residence time off by %.1f ns", frame.egress, residence));
  endfunction

  // claims a captured TT frame and checks its start against the entry time
  function bit on_egress(hg_frame frame);
    int  port = frame.egress;
    bit  aborted = frame.error_char || !frame.fcs_ok;
    bit  stub;
    real start_ns;
    real busy_until;
    if (port >= MacPorts) return 1'b0;
    if (check_sync) check_residence(frame);
    start_ns = model.ns_at(frame.start_time);
    advance(port, start_ns);

    // a late sync frame leaves as start, preamble, SFD and an error character
    stub = aborted && frame.data.size() == 0;
    busy_until = wire_end[port];
    wire_end[port] = start_ns + 0.8 * (stub ? 9.0 : real'(frame.data.size() + 12));
    if (stub && (frame.framing_error || frame.end_char != 8'hfe))
      tb_error($sformatf("port %0d: frame at %.1f ns ended by 0x%02x %s its SFD", port, start_ns,
                         frame.end_char, frame.framing_error ? "before" : "after"));
    if (stub) return claim_sync_stub(port, start_ns, busy_until);
    if (trace)
      $display(
          "tt: port %0d frame len %0d [%s] from %.1f to %.1f ns",
          port,
          frame.data.size(),
          hex_bytes(
              frame.data, 6
          ),
          start_ns,
          start_ns + 0.8 * real'(frame.data.size() + 12)
      );
    for (int i = 0; i < launches[port].size(); i++) begin
      hg_tt_launch launch = launches[port][i];
      real error_ns;
      if (!model.frame_matches(launch.outcome, frame, aborted)) continue;
      error_ns = start_ns - launch.entry_ns;
      if (busy_until > launch.entry_ns + TtAccuracyNs) begin
        check_late_start(port, launch, start_ns, busy_until, 1'b0);
        if (hg_model::sync_payload(launch.outcome.out_bytes) >= 0)
          tb_error($sformatf(
                   "port %0d: sync frame of stream %0d sent whole %.1f ns after its entry",
                   port,
                   launch.stream,
                   error_ns
                   ));
        launch.outcome.leave(port, frame, aborted);
        model.checked++;
        launches[port].delete(i);
        return 1'b1;
      end
      if (error_ns < worst_early[port]) worst_early[port] = error_ns;
      if (error_ns > worst_late[port]) worst_late[port] = error_ns;
      if (error_ns > TtAccuracyNs || error_ns < -TtAccuracyNs) off_time++;
      if (error_ns > TtAccuracyNs || error_ns < -TtAccuracyNs)
        tb_error($sformatf(
                 "port %0d: TT frame of stream %0d for the entry at %.1f ns started at %.1f ns",
                 port,
                 launch.stream,
                 launch.entry_ns,
                 start_ns
                 ));
      launch.outcome.leave(port, frame, aborted);
      launched[port]++;
      model.checked++;
      launches[port].delete(i);
      return 1'b1;
    end
    foreach (slots[key]) begin
      if (key / 4096 != port) continue;
      for (int i = 0; i < slots[key].size(); i++) begin
        if (!model.frame_matches(slots[key][i].outcome, frame, aborted)) continue;
        off_time++;
        tb_error($sformatf(
                 "port %0d: TT frame of stream %0d left at %.1f ns without its entry",
                 port,
                 key % 4096,
                 start_ns
                 ));
        slots[key][i].outcome.leave(port, frame, 1'b0);
        slots[key].delete(i);
        return 1'b1;
      end
    end
    lower_start[port].push_back(start_ns);
    lower_end[port].push_back(start_ns + 0.8 * real'(frame.data.size() + 12));
    return 1'b0;
  endfunction

  // a launch found late starts once the frame ahead of it has left the wire, within the
  // fetch latency
  function void check_late_start(int port, hg_tt_launch launch, real start_ns, real busy_until,
                                 bit sync_stub);
    late_launch[port].frames++;
    late_by[port].push_back(start_ns - launch.entry_ns);
    late_was_sync[port].push_back(sync_stub);
    if (!late_expected)
      tb_error($sformatf(
               "port %0d: %s of stream %0d for the entry at %.1f ns started late at %.1f ns, wire busy until %.1f ns",
               port,
               sync_stub ? "sync frame" : "TT frame",
               launch.stream,
               launch.entry_ns,
               start_ns,
               busy_until
               ));
    if (start_ns < busy_until - calibration_ns || start_ns > busy_until + 192.0)
      tb_error($sformatf(
               "port %0d: late TT frame of stream %0d started at %.1f ns, the wire was free at %.1f ns",
               port,
               launch.stream,
               start_ns,
               busy_until
               ));
  endfunction

  // the first sync launch of the port, which must have found its transmitter busy
  function bit claim_sync_stub(int port, real start_ns, real busy_until);
    for (int i = 0; i < launches[port].size(); i++) begin
      hg_tt_launch launch = launches[port][i];
      if (hg_model::sync_payload(launch.outcome.out_bytes) < 0) continue;
      if (busy_until <= launch.entry_ns + TtAccuracyNs)
        tb_error($sformatf(
                 "port %0d: sync frame of stream %0d for the entry at %.1f ns ended at its start, wire free at %.1f ns",
                 port,
                 launch.stream,
                 launch.entry_ns,
                 busy_until
                 ));
      check_late_start(port, launch, start_ns, busy_until, 1'b1);
      sync_late[port].frames++;
      sync_late[port].bytes += launch.outcome.out_bytes.size();
      launch.outcome.egress_dropped[port] = 1'b1;
      model.checked++;
      launches[port].delete(i);
      return 1'b1;
    end
    tb_error($sformatf("port %0d: frame ended after its SFD at %.1f ns, no sync frame due", port,
                       start_ns));
    return 1'b1;
  endfunction

  // a lower-class frame committed before a start is not guarded
  function bit before_start(real lower_ns, real entry_ns);
    foreach (start_times[i])
    if (lower_ns <= start_times[i] + 200.0 && start_times[i] <= entry_ns) return 1'b1;
    return 1'b0;
  endfunction

  // no lower-class frame may be on the wire from T - G - E up to an entry time T
  function void check_guard();
    for (int port = 0; port < MacPorts; port++) begin
      int next = 0;
      int errors = 0;
      for (int j = 0; j < handled_ns[port].size(); j++) begin
        real entry_ns = handled_ns[port][j];
        while (next < lower_start[port].size() && lower_end[port][next] < entry_ns - 100000.0)
        next++;
        for (
            int i = next;
            i < lower_start[port].size() && lower_start[port][i] < entry_ns - calibration_ns;
            i++
        ) begin
          if (before_start(lower_start[port][i], entry_ns)) continue;
          if (entry_ns - lower_end[port][i] < closest_end)
            closest_end = entry_ns - lower_end[port][i];
          if (lower_end[port][i] > entry_ns - real'(TtGapNs + TtLaunchErrorNs) + calibration_ns) begin
            errors++;
            if (errors <= 5)
              tb_error($sformatf(
                       "port %0d: lower-class frame from %.1f to %.1f ns crosses the guard of the entry at %.1f ns",
                       port,
                       lower_start[port][i],
                       lower_end[port][i],
                       entry_ns
                       ));
          end
        end
        guard_checked++;
      end
    end
  endfunction

  // the TT counter kinds, after the base model has settled its frames
  function void finish();
    for (int port = 0; port < MacPorts; port++) begin
      for (int i = 0; i < launches[port].size(); i++)
      tb_error($sformatf(
               "port %0d: TT frame of stream %0d for the entry at %.1f ns never left",
               port,
               launches[port][i].stream,
               launches[port][i].entry_ns
               ));
      model.egress_count[port][KindTtLate]   = late[port];
      model.egress_count[port][KindTtEmpty]  = empty[port];
      model.egress_count[port][KindGapDrop]  = gap_drops[port];
      model.egress_count[port][KindScrubbed] = scrubbed[port];
      model.egress_count[port][KindLateLaunch] = late_launch[port];
      if (!late_expected) model.egress_count[port][KindLateLaunch] = '{default: 0};
      model.egress_count[port][KindSyncLate] = sync_late[port];
    end
  endfunction

  function int slot_frames();
    int count = 0;
    foreach (slots[key]) count += slots[key].size();
    return count;
  endfunction

  function string accuracy_text();
    string text = "";
    for (int port = 0; port < MacPorts; port++) begin
      if (launched[port] == 0) continue;
      text = {
        text,
        $sformatf(
            "%s%0d:%0d %.2f/%.2f",
            text == "" ? "" : " ",
            port,
            launched[port],
            worst_early[port],
            worst_late[port]
        )
      };
    end
    return text;
  endfunction
endclass

// schedule programming through the registers, mirrored in the schedule model
class hg_tt_api;
  hg_axil_bfm bus;
  hg_api      api;
  hg_model    model;
  hg_tt_model tt;

  function new(hg_api base, hg_tt_model schedule);
    api   = base;
    bus   = base.bus;
    model = base.model;
    tt    = schedule;
  endfunction

  task set_cycle_len(longint unsigned ns);
    bus.write(RegCycleLen, 32'(ns));
    tt.cycle_len = ns;
  endtask

  task wait_entry_idle();
    bit [31:0] status;
    int unsigned polls = 0;
    do begin
      bus.read(RegEntryStatus, status);
      polls++;
    end while (status[0] && polls < 1000);
    if (status[0]) tb_error("entry command still busy");
  endtask

  task write_entry(int bank, int port, int index, int unsigned offset, int stream);
    bus.write(RegEntrySelect, {7'h0, 1'(bank), 5'h0, 3'(port), 6'h0, 10'(index)});
    bus.write(RegEntryOffset, {2'b00, 30'(offset)});
    bus.write(RegEntryStream, {20'h0, 12'(stream)});
    bus.write(RegEntryCommand, 32'd2);
    wait_entry_idle();
  endtask

  task read_entry(int bank, int port, int index, output hg_tt_entry_t entry);
    bit [31:0] value;
    bus.write(RegEntrySelect, {7'h0, 1'(bank), 5'h0, 3'(port), 6'h0, 10'(index)});
    bus.write(RegEntryCommand, 32'd1);
    wait_entry_idle();
    bus.read(RegEntryResOffset, value);
    entry.offset = value[29:0];
    bus.read(RegEntryResStream, value);
    entry.stream = int'(value[11:0]);
    entry.next_cycle = value[16];
  endtask

  // a TT stream record and, when given, its key
  task add_tt_stream(int bank, int stream, bit [8:0] mask, int unsigned max_len,
                     int unsigned window_open, int unsigned window_close, bit [47:0] mac = '0,
                     bit [11:0] vid = 12'd1);
    hg_stream_rec_t record = '{default: 0};
    int code;
    record.valid = 1'b1;
    record.class_code = ClassTt;
    record.port_mask = mask;
    record.max_len = max_len;
    record.window_open = window_open;
    record.window_close = window_close;
    api.write_stream(bank, stream, record, code);
    if (code != TblOk) tb_error($sformatf("STREAM_WRITE %0d: status %0d", stream, code));
    if (mac != 0 && !model.keys.exists(hg_model::make_key(mac, vid))) begin
      api.insert_key(mac, vid, stream, code);
      if (code != TblOk) tb_error($sformatf("INSERT %012x/%0d: status %0d", mac, vid, code));
    end
  endtask

  // writes the model's table of every port in a bank and its length
  task load_tables(int bank);
    for (int port = 0; port < MacPorts; port++) begin
      for (int i = 0; i < tt.tables[bank][port].size(); i++)
      write_entry(bank, port, i, tt.tables[bank][port][i].offset, tt.tables[bank][port][i].stream);
      bus.write(reg_table_length(bank, port), 32'(tt.tables[bank][port].size()));
    end
  endtask

  task validate(int bank, output bit [31:0] result);
    bit [31:0] status;
    int unsigned polls = 0;
    bus.write(RegSchedCommand, 32'(SchedValidate) | 32'(bank << 8));
    do begin
      bus.read(RegSchedStatus, status);
      polls++;
    end while (status[0] && polls < 20000);
    if (status[0]) tb_error("validation still running");
    bus.read(RegValidateResult, result);
  endtask

  // validation must pass and record what the model computes
  task validate_and_compare(int bank);
    bit [31:0] result;
    bit [31:0] value;
    int mismatches = 0;
    validate(bank, result);
    if (result[3:0] != 0 || !result[31] || result[8] != bank[0])
      tb_error($sformatf("validation of bank %0d: VALIDATE_RESULT 0x%08x", bank, result));
    tt.validate(bank);
    for (int port = 0; port < MacPorts; port++) begin
      bus.read(reg_largest_gap(bank, port), value);
      if (value[29:0] != 30'(tt.largest_gap[bank][port])) begin
        mismatches++;
        tb_error($sformatf(
                 "port %0d bank %0d LARGEST_GAP %0d, expected %0d",
                 port,
                 bank,
                 value[29:0],
                 tt.largest_gap[bank][port]
                 ));
      end
      for (int i = 0; i < tt.tables[bank][port].size(); i++) begin
        hg_tt_entry_t entry;
        if (i > 3 && i < tt.tables[bank][port].size() - 2) continue;
        read_entry(bank, port, i, entry);
        if (entry.offset != tt.tables[bank][port][i].offset
            || entry.stream != tt.tables[bank][port][i].stream
            || entry.next_cycle != tt.tables[bank][port][i].next_cycle) begin
          mismatches++;
          if (mismatches < 10)
            tb_error($sformatf(
                     "port %0d bank %0d entry %0d reads %0d/%0d/%0d, expected %0d/%0d/%0d",
                     port,
                     bank,
                     i,
                     entry.offset,
                     entry.stream,
                     entry.next_cycle,
                     tt.tables[bank][port][i].offset,
                     tt.tables[bank][port][i].stream,
                     tt.tables[bank][port][i].next_cycle
                     ));
        end
      end
    end
  endtask

  task write_control(bit sync_enable, int bank, bit started);
    bus.write(RegControl, {29'h0, started, 1'(bank), sync_enable});
  endtask

  // start on the given bank once switch time reaches at_ns
  task start(int bank, real at_ns);
    bit [31:0] value;
    wait_until(at_ns);
    write_control(1'b0, bank, 1'b1);
    model.active_bank = bank;
    tt.active_bank = bank;
    tt.start(at_ns);
    bus.read(RegSchedResult, value);
    if (value[3:0] != SchedResultStarted)
      tb_error($sformatf("schedule start: SCHED_RESULT %0d", value[3:0]));
  endtask

  task stop(real at_ns);
    wait_until(at_ns);
    write_control(1'b0, tt.running ? tt.bank_at(at_ns) : tt.active_bank, 1'b0);
    tt.stop(at_ns);
  endtask

  // the write lands a few cycles after the call, so aim a little early
  task wait_until(real at_ns);
    realtime target = model.time_origin
        + (at_ns - model.ns_origin) / model.ns_per_cycle * model.core_period - 8.0 * model.core_period;
    if (target > $realtime) #(target - $realtime);
  endtask

  function real now_ns();
    return model.ns_at($realtime);
  endfunction
endclass
