localparam bit [15:0] RegSyncStatus = 16'h0b00;
localparam bit [15:0] RegSyncCollection = 16'h0b04;
localparam bit [15:0] RegSyncOffset = 16'h0b08;
localparam bit [15:0] RegSyncRate = 16'h0b0c;
localparam bit [15:0] RegSyncCycleLen = 16'h0b10;
localparam bit [15:0] RegSyncCloseDelay = 16'h0b14;
localparam bit [15:0] RegSyncWindow = 16'h0b18;
localparam bit [15:0] RegSyncPrecision = 16'h0b1c;
localparam bit [15:0] RegSyncLimits = 16'h0b20;
localparam bit [15:0] RegSyncGain = 16'h0b24;
localparam bit [15:0] RegSyncRateLimit = 16'h0b28;
localparam bit [15:0] RegSyncDropStep = 16'h0b40;
localparam bit [15:0] RegSyncCloses = 16'h0b60;
localparam bit [15:0] RegSyncSteps = 16'h0b6c;

function automatic bit [15:0] reg_sync_master(int master, int word);
  return 16'h0b80 + 16'(16 * master + 4 * word);
endfunction

typedef enum int {
  SyncColdstart = 0,
  SyncIntegrating = 1,
  SyncSynchronized = 2,
  SyncLost = 3
} hg_sync_state_e;

typedef enum int {
  DropStep = 0,
  DropMalformed = 1,
  DropSource = 2,
  DropCycle = 3,
  DropWindow = 4,
  DropDuplicate = 5,
  Accepted = 6
} hg_sync_verdict_e;

typedef enum int {
  MasterCorrect,
  MasterArbitrary,
  MasterDouble,
  MasterBorrowed
} hg_master_mode_e;

localparam int SyncIrqBit = 16;
localparam int SyncMasters = 8;

// small integer hash for per-cycle master errors, so a run does not depend on call order
function automatic int unsigned sync_hash(int unsigned a, int unsigned b);
  int unsigned x = a * 32'h9e37_79b9 ^ (b + 32'h7f4a_7c15);
  x ^= x >> 15;
  x *= 32'h2c1b_3c6d;
  x ^= x >> 12;
  x *= 32'h297a_2d39;
  x ^= x >> 15;
  return x;
endfunction

typedef class hg_sync_model;
typedef class hg_sync_close_points;

class hg_sync_master;
  hg_sync_model    model;
  int              id;
  int              port;
  int              stream;
  int              vid              = -1;
  int              inner_vid        = -1;
  real             ppm;
  real             link_ns;
  real             upstream_ns;
  int unsigned     delay_config;
  int              send_offset_ns;
  hg_master_mode_e mode             = MasterCorrect;
  bit              active           = 1'b1;
  int              frames_per_cycle = 1;
  real             bias_ns;
  int              malformed_every;

  function new(hg_sync_model owner, int identifier, int ingress, int stream_number, real drift_ppm,
               real delay_ns, int offset_ns);
    model = owner;
    id = identifier;
    port = ingress;
    stream = stream_number;
    ppm = drift_ppm;
    link_ns = delay_ns;
    delay_config = int'(delay_ns);
    send_offset_ns = offset_ns;
  endfunction

  // re-aligned to within 5 ns of the reference at every cycle start, then drifting
  function real alignment(longint cycle);
    return real'(sync_hash(id + 1, int'(cycle)) % 1001) / 100.0 - 5.0;
  endfunction

  // arbitrary offsets up to 3 us, none within 50 ns of the acceptance bound
  function real arbitrary(longint cycle);
    real value = real'(sync_hash(id + 101, int'(cycle)) % 6001) - 3000.0;
    if (value > 950.0 && value < 1050.0) value += 200.0;
    if (value < -950.0 && value > -1050.0) value -= 200.0;
    return value;
  endfunction

  function real clock_ns(real true_ns);
    real length = real'(model.cycle_len);
    longint cycle = longint'($floor(true_ns / length));
    real start = real'(cycle) * length;
    if (mode == MasterArbitrary) return true_ns + arbitrary(cycle);
    return start + alignment(cycle) + (true_ns - start) * (1.0 + ppm * 1.0e-6) + bias_ns;
  endfunction
endclass

class hg_sync_frame extends hg_frame;
  hg_sync_master        master;
  int                   payload;
  int unsigned          int_cycle;
  longint               master_ns;
  bit            [63:0] correction;
  bit                   malformed;
  bit                   sent;

  function new(const ref hg_bytes_t bytes);
    super.new(bytes);
  endfunction

  function void put64(int at, bit [63:0] value);
    for (int i = 0; i < 8; i++) data[at+i] = value[63-8*i-:8];
  endfunction

  static function bit [63:0] get64(const ref hg_bytes_t bytes, input int at);
    bit [63:0] value;
    for (int i = 0; i < 8; i++) value[63-8*i-:8] = bytes[at+i];
    return value;
  endfunction

  // the master's time when the start character left it, a link delay before it arrives
  virtual function void prepare_wire(realtime start);
    realtime departure;
    if (master == null) return;
    departure = start - master.link_ns * 1000.0;
    master_ns = longint'($floor(master.clock_ns(master.model.global_ns(departure))));
    put64(payload + 8, master_ns);
    sent = 1'b1;
  endfunction
endclass

class hg_sync_model;
  real            epoch_ns                     = 7.0e9;
  int unsigned    cycle_len                    = 50000;
  int unsigned    close_delay                  = 10000;
  int unsigned    window                       = 1000;
  int unsigned    precision                    = 16;
  int unsigned    min_masters                  = 3;
  int unsigned    sync_cycles                  = 4;
  int unsigned    loss_cycles                  = 3;
  int unsigned    kp_shift                     = 9;
  int unsigned    ki_shift                     = 10;
  longint         rate_limit                   = 64'h40_0000;
  bit             enabled;

  hg_sync_master  masters       [          $];
  bit             enable_id     [SyncMasters];
  int             config_port   [SyncMasters];
  int             config_stream [SyncMasters];
  int unsigned    config_delay  [SyncMasters];

  hg_sync_state_e state                        = SyncColdstart;
  int             good;
  int             bad;
  longint         integral;
  longint         rate;
  int             state_changes;

  int unsigned    verdicts      [          7];
  int unsigned    accepted      [SyncMasters];
  longint         last_offset   [SyncMasters];
  int unsigned    closes;
  int unsigned    short_closes;
  int unsigned    spread_closes;
  int unsigned    steps;
  longint         last_step;
  int             last_kept;

  function real global_ns(realtime t);
    return epoch_ns + t / 1000.0;
  endfunction

  function realtime time_at(real true_ns);
    return (true_ns - epoch_ns) * 1000.0;
  endfunction

  // the correct masters that are running, highest and lowest time
  function real midpoint(realtime t, output real spread);
    real lowest = 1.0e30;
    real highest = -1.0e30;
    foreach (masters[i]) begin
      real value;
      if (masters[i].mode != MasterCorrect || !masters[i].active) continue;
      value = masters[i].clock_ns(global_ns(t));
      if (value < lowest) lowest = value;
      if (value > highest) highest = value;
    end
    spread = highest - lowest;
    return (highest + lowest) / 2.0;
  endfunction

  static function longint saturate32(longint value);
    if (value > 64'sh7fff_ffff) return 64'sh7fff_ffff;
    if (value < -64'sh8000_0000) return -64'sh8000_0000;
    return value;
  endfunction

  function longint clamp(longint value);
    if (value > rate_limit) return rate_limit;
    if (value < -rate_limit) return -rate_limit;
    return value;
  endfunction

  static function longint term(longint o8, int unsigned shift);
    return saturate32((o8 * 65536) >>> shift);
  endfunction

  // fault-tolerant average of one collection; o8 in 1/256 ns
  function void average(longint readings[$], int ids[$], output bit usable, output bit spread_ok,
                        output longint o8, output longint step);
    int n = readings.size();
    int low = -1;
    int high = -1;
    int kept_reference = -1;
    longint sum = 0;
    int kept = 0;
    longint reciprocal[7] = '{0, 65536, 32768, 21845, 16384, 13107, 10923};
    usable = 1'b0;
    spread_ok = 1'b1;
    o8 = 0;
    step = 0;
    last_kept = 0;
    if (n < int'(min_masters == 0 ? 1 : min_masters) || n == 0) return;
    if (n >= 4) begin
      foreach (readings[i]) begin
        if (low < 0 || readings[i] < readings[low] || (readings[i] == readings[low] && ids[i] < ids[low]))
          low = i;
        if (high < 0 || readings[i] > readings[high]
            || (readings[i] == readings[high] && ids[i] > ids[high]))
          high = i;
      end
    end
    foreach (readings[i]) begin
      if (i == low || i == high) continue;
      if (kept_reference < 0 || ids[i] < ids[kept_reference]) kept_reference = i;
    end
    foreach (readings[i]) begin
      longint difference;
      if (i == low || i == high) continue;
      difference = readings[i] - readings[kept_reference];
      if (difference < -(64'sd1 << 21) || difference >= (64'sd1 << 21)) spread_ok = 1'b0;
      sum += difference;
      kept++;
    end
    if (!spread_ok) return;
    usable = 1'b1;
    last_kept = kept;
    begin
      longint scaled = sum * reciprocal[kept];
      longint mean = scaled >>> 8;
      o8   = saturate32(readings[kept_reference] * 256 + mean);
      step = readings[kept_reference] + ((mean + 128) >>> 8);
    end
  endfunction

  function void set_state(hg_sync_state_e next);
    if (next != state) state_changes++;
    state = next;
    good  = 0;
    bad   = 0;
  endfunction

  // one close, with the o8 that the switch reported for a usable collection
  function void close(bit usable, longint o8);
    bit good_close;
    closes++;
    good_close = usable && o8 <= longint'(precision) * 256 && o8 >= -longint'(precision) * 256;

    // the step is floor(o + 1/2) and a zero step is not counted
    last_step = 0;
    if (usable && state != SyncSynchronized) last_step = (o8 + 128) >>> 8;
    if (last_step != 0) steps++;
    case (state)
      SyncColdstart: begin
        if (usable) set_state(SyncIntegrating);
      end
      SyncIntegrating: begin
        if (usable) begin
          integral = clamp(integral + term(o8, ki_shift));
          rate = integral;
          bad = 0;
          if (good_close) good++;
          else good = 0;
          if (good >= int'(sync_cycles == 0 ? 1 : sync_cycles)) set_state(SyncSynchronized);
        end else begin
          good = 0;
          bad++;
          if (bad >= int'(loss_cycles == 0 ? 1 : loss_cycles)) begin
            set_state(SyncColdstart);
            integral = 0;
            rate = 0;
          end
        end
      end
      SyncSynchronized: begin
        if (usable) begin
          integral = clamp(integral + term(o8, ki_shift));
          rate = clamp(integral + term(o8, kp_shift));
        end
        if (good_close) bad = 0;
        else bad++;
        if (bad >= int'(loss_cycles == 0 ? 1 : loss_cycles)) set_state(SyncLost);
      end
      default: begin
        if (usable) set_state(SyncIntegrating);
      end
    endcase
    if (good > 15) good = 15;
    if (bad > 15) bad = 15;
  endfunction

  function void disable_sync();
    set_state(SyncColdstart);
    integral = 0;
    rate = 0;
    enabled = 1'b0;
  endfunction
endclass

class hg_sync_tests;
  hg_tests             tests;
  hg_env               env;
  hg_sync_model        sync;
  hg_sync_close_points points;

  // point and number of the last judged close, the point in the time before its step
  longint              judged_point;
  bit           [31:0] judged_collection;

  // A step that the reconfiguration controller holds takes effect this much later than 38
  // core cycles after its close. It applies to the next judged close only.
  longint              step_delay_ns;

  // per cycle of the run: the frames sent, in arrival order
  hg_sync_frame cycle_frames[longint][$];

  // measured switch time against the correct masters' midpoint
  real          worst_offset;
  real          worst_spread;
  int           target_samples;
  int           target_misses;
  int           mismatches;

  // bounds of the core cycle in which the last TIME_SET took effect
  bit           step_written;
  realtime      step_first;
  realtime      step_last;

  function new(hg_tests base);
    tests = base;
    env   = base.env;
    sync  = new();
    points = new(env.model, sync);
    points.api = env.api;
  endfunction

  function void mismatch(string message);
    mismatches++;
    tb_error(message);
  endfunction

  // a sync frame as a master builds it; the id follows the payload
  function hg_sync_frame make_sync(bit [47:0] destination, int source_port, int master_field,
                                   int unsigned cycle, bit [63:0] correction, int vid = -1,
                                   int inner_vid = -1, int length = 80);
    hg_bytes_t bytes;
    hg_sync_frame frame;
    int unsigned id = env.next_id++;
    for (int i = 0; i < 6; i++) bytes.push_back(destination[8*i+:8]);
    bytes.push_back(8'h02);
    bytes.push_back(8'h00);
    bytes.push_back(8'h00);
    bytes.push_back(8'h00);
    bytes.push_back(8'h5c);
    bytes.push_back(8'(source_port));
    if (vid >= 0) begin
      bytes.push_back(8'h81);
      bytes.push_back(8'h00);
      bytes.push_back({4'h0, 4'(vid >> 8)});
      bytes.push_back(8'(vid));
      if (inner_vid >= 0) begin
        bytes.push_back(8'h81);
        bytes.push_back(8'h00);
        bytes.push_back({4'h0, 4'(inner_vid >> 8)});
        bytes.push_back(8'(inner_vid));
      end
    end
    bytes.push_back(8'h88);
    bytes.push_back(8'hb5);
    frame = new(bytes);
    frame.payload = bytes.size();
    frame.data.push_back(8'h01);
    frame.data.push_back(8'(master_field));
    frame.data.push_back(8'h00);
    frame.data.push_back(8'h00);
    for (int i = 0; i < 4; i++) frame.data.push_back(cycle[31-8*i-:8]);
    for (int i = 0; i < 16; i++) frame.data.push_back(8'h00);
    for (int i = 0; i < 4; i++) frame.data.push_back(8'(id >> (8 * i)));
    while (frame.data.size() < length) frame.data.push_back(8'($urandom));
    frame.put64(frame.payload + 16, correction);
    frame.int_cycle = cycle;
    frame.correction = correction;
    frame.id = id;
    return frame;
  endfunction

  // master configuration, its stream (routed nowhere, so the frames end at admission) and link
  task add_master(hg_sync_master master, bit enable = 1'b1);
    hg_stream_rec_t record = '{default: 0};
    int code;
    int key_vid = master.vid >= 0 ? master.vid : 1;
    sync.masters.push_back(master);
    record.valid = 1'b1;
    record.class_code = 1;
    record.max_len = 9216;
    env.api.write_stream(0, master.stream, record, code);
    if (!env.model.keys.exists(hg_model::make_key(stream_mac(master.stream), 12'(key_vid)))) begin
      env.api.insert_key(stream_mac(master.stream), 12'(key_vid), master.stream, code);
      if (code != TblOk)
        tb_error($sformatf("INSERT for stream %0d: status %0d", master.stream, code));
    end
    rx_vif[master.port].period = 6400.0 / (1.0 + master.ppm * 1.0e-6);
    env.drivers[master.port].link_delay = master.link_ns * 1000.0;
    if (master.mode != MasterBorrowed)
      configure_master(master.id, enable, master.port, master.stream, master.delay_config);
  endtask

  task configure_master(int id, bit enable, int port, int stream, int unsigned delay);
    env.bus.write(reg_sync_master(id, 0), {4'h0, 12'(stream), 8'h00, 4'(port), 3'b000, enable});
    env.bus.write(reg_sync_master(id, 1), delay);
    sync.enable_id[id] = enable;
    sync.config_port[id] = port;
    sync.config_stream[id] = stream;
    sync.config_delay[id] = delay;
  endtask

  // queues the frames of one master cycle on the links, each at its master's send time
  function void plan_cycle(longint cycle);
    foreach (sync.masters[i]) begin
      hg_sync_master master = sync.masters[i];
      if (!master.active) continue;
      for (int copy = 0; copy < master.frames_per_cycle; copy++) begin
        int unsigned int_cycle = 32'(cycle);
        bit [63:0] correction = 64'(longint'(master.upstream_ns * 65536.0));
        hg_sync_frame frame;
        if (master.mode == MasterArbitrary && cycle % 5 == 3) int_cycle += 1;
        frame = make_sync(
            stream_mac(
                master.stream
            ),
            master.port,
            master.id,
            int_cycle,
            correction,
            master.vid,
            master.inner_vid,
            64 + 8 * i
        );
        frame.master = master;
        frame.not_before = sync.time_at(
            real'(cycle) * real'(sync.cycle_len) + real'(master.send_offset_ns + 600 * copy));
        cycle_frames[cycle].push_back(frame);
        env.drivers[master.port].send(frame);
      end

      // a frame with a reserved byte set gives no reading
      if (master.malformed_every > 0 && cycle % master.malformed_every == 0) begin
        hg_sync_frame frame = make_sync(
            stream_mac(
                master.stream
            ),
            master.port,
            master.id,
            32'(cycle),
            64'h0,
            master.vid,
            master.inner_vid,
            72
        );
        frame.master = master;
        frame.data[frame.payload+2] = 8'h40;
        frame.malformed = 1'b1;
        frame.not_before = sync.time_at(
            real'(cycle) * real'(sync.cycle_len) + real'(master.send_offset_ns + 1500));
        cycle_frames[cycle].push_back(frame);
        env.drivers[master.port].send(frame);
      end
    end
  endfunction

  // runs ahead of the checks and plans each cycle 30 us before it starts
  task planner(longint first, longint last);
    for (longint cycle = first; cycle <= last; cycle++) begin
      realtime when = sync.time_at(real'(cycle) * real'(sync.cycle_len) - 30000.0);
      if (when > $realtime) #(when - $realtime);
      plan_cycle(cycle);
    end
  endtask

  task wait_phase(longint cycle, real phase);
    realtime when = sync.time_at(real'(cycle) * real'(sync.cycle_len) + phase);
    if (when > $realtime) #(when - $realtime);
  endtask

  // switch time against the midpoint; the read is performed a core cycle after its address
  task sample_target(bit judge, output longint unsigned ns, output realtime sampled);
    real spread;
    real midpoint;
    real offset;
    env.api.read_time(ns, sampled);
    midpoint = sync.midpoint(sampled, spread);
    offset   = real'(longint'(ns)) - midpoint + 0.5;
    if (!judge) return;
    target_samples++;
    if (spread > worst_spread) worst_spread = spread;
    if ((offset < 0 ? -offset : offset) > (worst_offset < 0 ? -worst_offset : worst_offset))
      worst_offset = offset;
    if (offset > 20.0 || offset < -20.0) begin
      target_misses++;
      if (target_misses <= 5)
        tb_error(
            $sformatf(
            "switch time %0d ns is %.1f ns from the masters' midpoint %.1f", ns, offset, midpoint));
    end
  endtask

  // the reading of a record as the unit should compute it, with the arrival in switch time
  // taken from a time read close to it
  function longint reading(hg_sync_frame frame, longint unsigned measured, realtime measured_at);
    real arrival = real'(longint'(measured))
        + (frame.start_time - measured_at) / env.model.core_period * env.model.ns_per_cycle;
    longint corrected = longint'(frame.correction) >>> 16;
    return frame.master_ns + corrected + longint'(sync.config_delay[frame.master.id])
        - longint'($floor(
        arrival
    ));
  endfunction

  // a record reaches the unit after the frame's last byte and within the admission bound plus
  // the record queues, and a frame that may reach it on either side of the window's end is an
  // error of the test
  function bit inside_step_window(hg_sync_frame frame);
    realtime reach_first;
    realtime reach_last;
    if (!step_written) return 1'b0;
    reach_first = frame.start_time + real'(frame.data.size() + 8) * 800.0;
    reach_last  = reach_first + 512000.0 + 40.0 * env.model.core_period;
    if (reach_last - step_first < 8192000.0) return 1'b1;
    if (reach_first - step_last >= 8192000.0) return 1'b0;
    tb_error($sformatf("sync frame %0d reaches the unit at the end of the step window", frame.id));
    return 1'b0;
  endfunction

  // the record checks in their specified order
  function hg_sync_verdict_e check_record(hg_sync_frame frame, longint offset, longint cycle,
                                          bit past_coldstart, bit holds[SyncMasters]);
    int id = frame.data[frame.payload+1] % 8;
    if (inside_step_window(frame)) return DropStep;
    if (frame.malformed) return DropMalformed;
    if (!sync.enable_id[id] || sync.config_port[id] != frame.master.port
        || sync.config_stream[id] != frame.master.stream)
      return DropSource;
    if (past_coldstart && frame.int_cycle != 32'(cycle)) return DropCycle;
    if (past_coldstart && (offset > longint'(sync.window) || offset < -longint'(sync.window)))
      return DropWindow;
    if (holds[id]) return DropDuplicate;
    return Accepted;
  endfunction

  // a saturated offset must read exactly
  task check_master_offset(int id, longint offset, string when);
    bit [31:0] value;
    longint expected = hg_sync_model::saturate32(offset);
    longint seen;
    env.bus.read(reg_sync_master(id, 3), value);
    seen = longint'(signed'(value));
    if (expected != offset ? seen != expected : seen - expected > 8 || expected - seen > 8)
      mismatch($sformatf(
               "%s: SYNC_MASTER_OFFSET %0d is 0x%08x (%0d), model %0d, saturated 0x%08x",
               when,
               id,
               value,
               seen,
               offset,
               32'(expected)
               ));
  endtask

  // Checks every record of one master cycle in arrival order, then the close. The close judged
  // is the next one that the close points give, and the records are checked against its number.
  task judge_cycle(longint cycle, longint unsigned measured, realtime measured_at, bit check_rate);
    longint point = points.next_close;
    bit [31:0] collection = points.open_collection();
    longint readings[$];
    int ids[$];
    bit holds[SyncMasters];
    bit usable;
    bit spread_ok;
    longint o8;
    longint step;
    bit [31:0] value;
    hg_sync_frame frames[$];
    bit past_coldstart = sync.state == SyncIntegrating || sync.state == SyncSynchronized;

    if (cycle_frames.exists(cycle)) frames = cycle_frames[cycle];
    frames.sort(f) with (f.start_time);
    foreach (frames[i]) begin
      hg_sync_frame frame = frames[i];
      int id;
      int field = frame.data[frame.payload+1];
      longint offset;
      hg_sync_verdict_e verdict;
      if (!frame.sent) continue;
      offset = reading(frame, measured, measured_at);
      id = field % 8;
      verdict = check_record(frame, offset, longint'(collection), past_coldstart, holds);
      sync.verdicts[verdict]++;
      if (verdict != Accepted) continue;
      holds[id] = 1'b1;
      sync.accepted[id]++;
      sync.last_offset[id] = offset;
      readings.push_back(offset);
      ids.push_back(id);
    end

    sync.average(readings, ids, usable, spread_ok, o8, step);
    if (readings.size() < int'(sync.min_masters == 0 ? 1 : sync.min_masters)) sync.short_closes++;
    else if (!spread_ok) sync.spread_closes++;

    // the reported average must agree with the model's within the stamp error
    env.bus.read(RegSyncStatus, value);
    if (value[7:4] != 4'(readings.size()))
      mismatch(
          $sformatf(
          "cycle %0d: SYNC_STATUS.COUNT %0d, model %0d readings", cycle, value[7:4], readings.size()
          ));
    if (usable) begin
      longint reported;
      env.bus.read(RegSyncOffset, value);
      reported = longint'(signed'(value));
      if (reported - o8 > 8 * 256 || o8 - reported > 8 * 256)
        mismatch($sformatf(
                 "cycle %0d: SYNC_OFFSET %.2f ns, model %.2f ns",
                 cycle,
                 real'(reported) / 256.0,
                 real'(o8) / 256.0
                 ));
      o8 = reported;
      check_average(cycle, ids, reported);
    end
    foreach (holds[id]) begin
      if (!holds[id]) continue;
      check_master_offset(id, sync.last_offset[id], $sformatf("cycle %0d", cycle));
    end
    sync.close(usable, o8);

    // a step takes effect 38 core cycles after its close unless it is held
    points.judged(point);
    judged_point = point;
    judged_collection = collection;
    if (sync.last_step != 0) begin
      longint effect_ns = point + longint'(39.0 * env.model.ns_per_cycle) + step_delay_ns;
      points.moved(effect_ns, effect_ns + sync.last_step);
    end
    step_delay_ns = 0;
    if ($test$plusargs("TRACE_SYNC"))
      tb_info($sformatf(
              "cycle %0d: close of %0d at %0d ns, %0d readings, usable %0d, o8 %0d, model state %s good %0d bad %0d rate %0d, next close %0d ns",
              cycle,
              collection,
              point,
              readings.size(),
              usable,
              o8,
              sync.state.name(),
              sync.good,
              sync.bad,
              sync.rate,
              points.next_close
              ));
    check_state($sformatf("after cycle %0d", cycle));
    env.bus.read(RegSyncSteps, value);
    if (value != sync.steps)
      mismatch($sformatf(
               "cycle %0d: SYNC_STEPS %0d, model %0d (step of this close %0d ns)",
               cycle,
               value,
               sync.steps,
               sync.last_step
               ));

    // the open collection follows from the mark, and the read must come before the next close
    begin
      longint unsigned now_ns;
      realtime now_at;
      env.api.read_time(now_ns, now_at);
      env.bus.read(RegSyncCollection, value);
      if (longint'(now_ns) > points.next_close - points.margin_ns)
        tb_error($sformatf("cycle %0d: SYNC_COLLECTION read at %0d ns, next close point %0d ns",
                           cycle, now_ns, points.next_close));
      if (value != points.open_collection())
        mismatch($sformatf(
                 "cycle %0d: SYNC_COLLECTION %0d after the close of %0d at %0d ns with a step of %0d ns, expected %0d (next close at %0d ns)",
                 cycle,
                 value,
                 collection,
                 point,
                 sync.last_step,
                 points.open_collection(),
                 points.next_close
                 ));
    end
    if (check_rate) begin
      env.bus.read(RegSyncRate, value);
      if (longint'(signed'(value)) != sync.rate)
        mismatch($sformatf(
                 "cycle %0d: SYNC_RATE %0d, model %0d (integral %0d)",
                 cycle,
                 signed'(value),
                 sync.rate,
                 sync.integral
                 ));
    end
  endtask

  // The readings shown in SYNC_MASTER_OFFSET give the reported average exactly, with
  // no stamp error. A saturated reading is not its offset, so it skips the check.
  task check_average(longint cycle, int ids[$], longint reported);
    longint shown[$];
    bit usable;
    bit spread_ok;
    longint o8;
    longint step;
    int kept = sync.last_kept;
    string listed = "";
    foreach (ids[i]) begin
      bit [31:0] value;
      env.bus.read(reg_sync_master(ids[i], 3), value);
      if (value == 32'h7fff_ffff || value == 32'h8000_0000) return;
      shown.push_back(longint'(signed'(value)));
      listed = {listed, $sformatf(" %0d:%0d", ids[i], shown[i])};
    end
    sync.average(shown, ids, usable, spread_ok, o8, step);
    sync.last_kept = kept;
    if (usable && o8 != reported)
      mismatch($sformatf(
               "cycle %0d: SYNC_OFFSET %0d/256 ns, from the shown readings (id:ns)%s %0d/256 ns",
               cycle,
               reported,
               listed,
               o8
               ));
  endtask

  task check_state(string when);
    bit [31:0] value;
    bit [31:0] status;
    bit synced = !sync.enabled || sync.state == SyncSynchronized;
    env.bus.read(RegSyncStatus, value);
    env.bus.read(RegStatus, status);
    if (value[1:0] != 2'(sync.state) || value[2] != synced || status[1] != synced)
      mismatch($sformatf(
               "%s: SYNC_STATUS 0x%08x (state %0d) STATUS.SYNCED %0d, model state %s",
               when,
               value,
               value[1:0],
               status[1],
               sync.state.name()
               ));

    // both counts read 0 in the states that do not count them
    if (value[11:8] != 4'(sync.good))
      mismatch($sformatf("%s: SYNC_STATUS.GOOD %0d, model %0d", when, value[11:8], sync.good));
    if (value[15:12] != 4'(sync.bad))
      mismatch($sformatf("%s: SYNC_STATUS.BAD %0d, model %0d", when, value[15:12], sync.bad));
  endtask

  // No master sends after the last judged close, so from the next close point on every
  // close is empty and short.
  task predict_idle_closes();
    env.api.sync_prediction = points;
  endtask

  // every counter of the unit against the model
  task check_sync_counters();
    bit [31:0] value;
    string names[6] = '{"STEP", "MALFORMED", "SOURCE", "CYCLE", "WINDOW", "DUPLICATE"};
    for (int reason = 0; reason < 6; reason++) begin
      env.bus.read(RegSyncDropStep + 16'(4 * reason), value);
      if (value != sync.verdicts[reason])
        mismatch($sformatf(
                 "SYNC_DROP_%s %0d, model %0d", names[reason], value, sync.verdicts[reason]));
    end
    for (int id = 0; id < SyncMasters; id++) begin
      env.bus.read(reg_sync_master(id, 2), value);
      if (value != sync.accepted[id])
        mismatch($sformatf("SYNC_MASTER_ACCEPTED %0d: %0d, model %0d", id, value, sync.accepted[id]
                 ));
    end
    env.bus.read(RegSyncCloses + 4, value);
    if (value != sync.short_closes)
      mismatch($sformatf("SYNC_SHORT %0d, model %0d", value, sync.short_closes));
    env.bus.read(RegSyncCloses + 8, value);
    if (value != sync.spread_closes)
      mismatch($sformatf("SYNC_SPREAD %0d, model %0d", value, sync.spread_closes));
    env.bus.read(RegSyncCloses, value);
    if (value != sync.closes) mismatch($sformatf("SYNC_CLOSES %0d, model %0d", value, sync.closes));
    env.bus.read(RegSyncSteps, value);
    if (value != sync.steps) mismatch($sformatf("SYNC_STEPS %0d, model %0d", value, sync.steps));
  endtask

  // reset values of the synchronization registers
  task check_sync_resets();
    bit [15:0] offsets[8] = '{
        RegSyncStatus,
        RegSyncCycleLen,
        RegSyncCloseDelay,
        RegSyncWindow,
        RegSyncPrecision,
        RegSyncLimits,
        RegSyncGain,
        RegSyncRateLimit
    };
    bit [31:0] expected[8] = '{
        32'h4,
        50000,
        10000,
        1000,
        16,
        32'h0003_0403,
        32'h0000_0a09,
        32'h0040_0000
    };
    bit [31:0] value;
    foreach (offsets[i]) begin
      env.bus.read(offsets[i], value);
      if (value != expected[i])
        mismatch($sformatf(
                 "register 0x%04x reads 0x%08x after reset, expected 0x%08x",
                 offsets[i],
                 value,
                 expected[i]
                 ));
    end
  endtask

  // the switch starts about 232 us ahead of the masters, so its closes fall 28 us into their cycles
  task start_switch_ahead();
    longint unsigned ns;
    realtime sampled;
    real target = sync.global_ns($realtime + 2000000.0) + 230000.0;
    bit [63:0] value = 64'(longint'(target));
    env.bus.write(RegTimeSetLo, value[31:0]);
    env.bus.write(RegTimeSetHi, value[63:32]);
    #(2000000.0);
    env.api.calibrate_time();
  endtask

  // The time map is read again first, so that the mark of an enable and the end of the
  // closes at a disable are known.
  task sync_on();
    env.api.calibrate_time();
    env.bus.write(RegControl, 32'h1);
    sync.enabled = 1'b1;
    points.enabled();
  endtask

  task sync_off();
    env.api.calibrate_time();
    env.bus.write(RegControl, 32'h0);
    points.disabled();
  endtask

  // a set that the close points follow; its mark depends on the time since the last close
  task set_time_followed(bit [63:0] target);
    env.api.calibrate_time();
    set_time(target);
    points.moved(points.now_ns(), longint'(target));
  endtask

  // enable at 35 us into a master cycle, clear of every burst and close
  task enable_sync(output longint cycle);
    cycle = longint'($floor(sync.global_ns($realtime) / real'(sync.cycle_len))) + 1;
    wait_phase(cycle, 35000.0);
    sync_on();
    cycle++;
  endtask

  task setup_masters(int faulty_mode);
    hg_sync_master master;
    real ppm[4] = '{100.0, -100.0, 60.0, -35.0};
    real delay[4] = '{500.0, 1000.0, 2050.0, 777.0};
    int offsets[4] = '{1000, 1400, 1800, 2200};
    for (int id = 0; id < 4; id++) begin
      master = new(sync, id, id, 300 + id, ppm[id], delay[id], offsets[id]);
      if (id == 1) begin
        master.vid = 77;
        master.upstream_ns = 300.5;
        master.link_ns = 1300.0;
      end
      if (id == 2) begin
        master.vid = 78;
        master.inner_vid = 5;
      end
      add_master(master);
    end
    if (faulty_mode == MasterArbitrary || faulty_mode == MasterDouble) begin
      master = new(sync, 4, 4, 304, -80.0, 640.0, 2600);
      master.mode = hg_master_mode_e'(faulty_mode);
      if (faulty_mode == MasterDouble) master.frames_per_cycle = 2;
      add_master(master);
    end
  endtask

  task run_sync_target();
    longint cycle;
    longint unsigned ns;
    realtime sampled;
    int cycles;
    int synchronized_at = -1;
    if (!$value$plusargs("SYNC_CYCLES=%d", cycles)) cycles = 110;
    setup_masters(MasterArbitrary);
    start_switch_ahead();
    enable_sync(cycle);
    fork
      planner(cycle, cycle + cycles - 1);
    join_none
    for (int index = 0; index < cycles; index++) begin
      longint unsigned late_ns;
      realtime late_at;
      wait_phase(cycle, 6500.0);
      sample_target(index >= 9, ns, sampled);
      wait_phase(cycle, 40000.0);
      judge_cycle(cycle, ns, sampled, 1'b1);
      if (sync.state == SyncSynchronized && synchronized_at < 0) synchronized_at = index + 1;
      sample_target(index >= 9, late_ns, late_at);
      cycle++;
    end
    predict_idle_closes();
    check_sync_counters();
    tests.finish_and_check('{300, 301, 302, 303, 304});
    tests.results = $sformatf(
        {
          "%0d integration cycles of 50 us, 4 correct masters at -100 to +100 ppm and one ",
          "arbitrary, core clock %.0f ppm slow; synchronized after %0d closes; from cycle 10 on %0d ",
          "samples, worst offset %.1f ns (bound 20), %0d outside, masters' spread up to %.1f ns"
        },
        cycles,
        (ctrl_vif.core_period * 575.0 / 1.0e6 - 1.0) * 1.0e6,
        synchronized_at,
        target_samples,
        worst_offset,
        target_misses,
        worst_spread
    );
    if (synchronized_at < 0) tb_error("never reached SYNCHRONIZED");
    if (target_samples < 200) tb_error($sformatf("only %0d target samples", target_samples));
  endtask

  task run_sync_faulty();
    longint cycle;
    longint unsigned ns;
    realtime sampled;
    int cycles;
    hg_sync_master borrower;
    hg_sync_master stranger;
    if (!$value$plusargs("SYNC_CYCLES=%d", cycles)) cycles = 40;
    setup_masters(MasterDouble);

    // master 1's identifier from another port, and master 4's from another stream
    borrower = new(sync, 1, 5, 305, 20.0, 400.0, 1600);
    borrower.mode = MasterBorrowed;
    add_master(borrower);
    stranger = new(sync, 4, 4, 306, -80.0, 640.0, 3400);
    stranger.mode = MasterBorrowed;
    add_master(stranger);
    sync.masters[4].bias_ns = 700.0;
    sync.masters[3].malformed_every = 3;
    borrower.bias_ns = -800.0;
    stranger.bias_ns = -800.0;
    start_switch_ahead();
    enable_sync(cycle);
    fork
      planner(cycle, cycle + cycles - 1);
    join_none
    for (int index = 0; index < cycles; index++) begin
      longint unsigned late_ns;
      realtime late_at;
      wait_phase(cycle, 6500.0);
      sample_target(index >= 9, ns, sampled);
      wait_phase(cycle, 40000.0);
      judge_cycle(cycle, ns, sampled, 1'b1);
      sample_target(index >= 9, late_ns, late_at);
      cycle++;
    end
    predict_idle_closes();
    check_sync_counters();
    tests.finish_and_check('{300, 301, 302, 303, 304, 305, 306});
    if (sync.verdicts[DropDuplicate] == 0 || sync.verdicts[DropSource] == 0)
      tb_error("the model saw no duplicate or borrowed reading");
    tests.results = $sformatf(
        {
          "%0d cycles, master 4 sending two readings per cycle, master 1's and master 4's ",
          "identifiers borrowed from another port and stream; duplicates %0d, source %0d, ",
          "accepted from master 4 %0d; worst offset from cycle 10 on %.1f ns over %0d samples"
        },
        cycles,
        sync.verdicts[DropDuplicate],
        sync.verdicts[DropSource],
        sync.accepted[4],
        worst_offset,
        target_samples
    );
  endtask

  // the interrupt follows every state change and nothing else
  task check_irq(int changes_before, string when);
    bit [31:0] value;
    env.bus.read(RegIrqStatus, value);
    if (value[SyncIrqBit] != (sync.state_changes != changes_before))
      mismatch($sformatf(
               "%s: IRQ_STATUS.SYNC_STATE %0d after %0d state changes",
               when,
               value[SyncIrqBit],
               sync.state_changes - changes_before
               ));
    if (value[SyncIrqBit] && !env.ctrl_irq()) mismatch($sformatf("%s: irq_o low", when));
    if (value[SyncIrqBit]) env.bus.write(RegIrqStatus, 32'(1) << SyncIrqBit);
  endtask

  task run_sync_coldstart();
    longint cycle;
    longint unsigned ns;
    realtime sampled;
    int plan[$];
    int phases[9] = '{3, 3, 7, 3, 4, 7, 2, 6, 7};
    bit [4:0] masks[9] = '{
        5'b00001,
        5'b00011,
        5'b00111,
        5'b11111,
        5'b00011,
        5'b01111,
        5'b11111,
        5'b11111,
        5'b00100
    };
    string visited = "";
    hg_sync_state_e seen = SyncColdstart;
    for (int id = 0; id < 5; id++) begin
      hg_sync_master master = new(
          sync, id, id, 300 + id, 90.0 - 45.0 * id, 300.0 + 211.0 * id, 1000 + 300 * id
      );
      add_master(master);
    end
    check_sync_resets();
    env.bus.write(RegIrqEnable, 32'(1) << SyncIrqBit);
    start_switch_ahead();
    enable_sync(cycle);
    foreach (phases[p]) for (int i = 0; i < phases[p]; i++) plan.push_back(p);

    for (int index = 0; index < plan.size(); index++) begin
      int phase = plan[index];
      int changes = sync.state_changes;
      bit first = index == 0 || plan[index-1] != phase;

      // clearing SYNC_ENABLE returns to coldstart at once and counts as synchronized
      if (first && (phase == 6 || phase == 8)) begin
        sync_off();
        check_state("after SYNC_ENABLE was cleared");
      end
      if (first && phase == 8) begin
        env.bus.write(RegSyncLimits, 32'h0003_0401);
        sync.min_masters = 1;
      end
      if (first && (phase == 7 || phase == 8)) sync_on();
      foreach (sync.masters[i]) sync.masters[i].active = masks[phase][i];
      plan_cycle(cycle);
      wait_phase(cycle, 6500.0);
      env.api.read_time(ns, sampled);
      wait_phase(cycle, 40000.0);

      // while disabled the unit collects and counts nothing
      if (phase == 6) begin
        check_state($sformatf("cycle %0d with synchronization disabled", index));
        cycle_frames.delete(cycle);
      end else judge_cycle(cycle, ns, sampled, 1'b1);
      check_irq(changes, $sformatf("cycle %0d of phase %0d", index, phase));
      if (sync.state != seen) begin
        visited = {visited, $sformatf(" %0d:%s", index, sync.state.name())};
        seen = sync.state;
      end
      cycle++;
    end
    predict_idle_closes();
    check_sync_counters();
    if (sync.state != SyncSynchronized) tb_error($sformatf("final state %s", sync.state.name()));
    tests.results = $sformatf(
        {
          "%0d cycles: 1 and 2 masters at MIN_MASTERS 3, coldstart with 3, 5 joining, loss with 2, ",
          "recovery with 4, 2 cycles disabled, coldstart with 5, coldstart with 1 at MIN_MASTERS 1; ",
          "state changes at close%s; short closes %0d"
        },
        plan.size(),
        visited,
        sync.short_closes
    );
    tests.finish_and_check('{300, 301, 302, 303, 304});
  endtask

  task write_limits(int unsigned min_masters, int unsigned sync_cycles, int unsigned loss_cycles);
    bit [31:0] limits = {12'h0, 4'(loss_cycles), 4'h0, 4'(sync_cycles), 4'h0, 4'(min_masters)};
    bit [31:0] value;
    env.bus.write(RegSyncLimits, limits);
    env.bus.read(RegSyncLimits, value);
    if (value != limits)
      mismatch($sformatf("SYNC_LIMITS reads 0x%08x after a write of 0x%08x", value, limits));
    sync.min_masters = min_masters;
    sync.sync_cycles = sync_cycles;
    sync.loss_cycles = loss_cycles;
  endtask

  // Short closes in INTEGRATING with one of three masters silent. Two stay below LOSS_CYCLES 3
  // and three reach it, then a single one reaches LOSS_CYCLES 1 and 0.
  task run_sync_integrating_loss();
    longint cycle;
    longint unsigned ns;
    realtime sampled;
    int plan[$];
    int phases[9] = '{1, 2, 3, 3, 12, 1, 1, 1, 1};
    bit [2:0] masks[9] = '{3'b111, 3'b011, 3'b111, 3'b110, 3'b111, 3'b111, 3'b011, 3'b111, 3'b101};
    int short_run = 0;
    int losses = 0;
    string visited = "";
    hg_sync_state_e seen = SyncColdstart;
    for (int id = 0; id < 3; id++) begin
      hg_sync_master master = new(
          sync, id, id, 300 + id, 90.0 - 45.0 * id, 300.0 + 211.0 * id, 1000 + 300 * id
      );
      add_master(master);
    end
    check_sync_resets();

    // SYNC_CYCLES 8 keeps GOOD short of SYNCHRONIZED through the first three phases
    write_limits(3, 8, 3);
    env.bus.write(RegIrqEnable, 32'(1) << SyncIrqBit);
    start_switch_ahead();
    enable_sync(cycle);
    foreach (phases[p]) for (int i = 0; i < phases[p]; i++) plan.push_back(p);

    for (int index = 0; index < plan.size(); index++) begin
      int phase = plan[index];
      int changes = sync.state_changes;
      bit first = index == 0 || plan[index-1] != phase;
      bit short_close = $countones(masks[phase]) < 3;
      int limit;

      // LOSS_CYCLES 1 written with synchronization off, 0 while it runs in COLDSTART
      if (first && phase == 5) begin
        sync_off();
        check_state("after SYNC_ENABLE was cleared");
        write_limits(3, 8, 1);
        sync_on();
      end
      if (first && phase == 7) write_limits(3, 8, 0);
      limit = sync.loss_cycles == 0 ? 1 : int'(sync.loss_cycles);

      // a short close outside INTEGRATING would not exercise the loss count
      if (short_close && sync.state != SyncIntegrating)
        tb_error($sformatf("cycle %0d of phase %0d: short close planned in %s", index, phase,
                           sync.state.name()));
      foreach (sync.masters[i]) sync.masters[i].active = masks[phase][i];
      plan_cycle(cycle);
      wait_phase(cycle, 6500.0);
      env.api.read_time(ns, sampled);
      wait_phase(cycle, 40000.0);
      judge_cycle(cycle, ns, sampled, 1'b1);
      check_irq(changes, $sformatf("cycle %0d of phase %0d", index, phase));

      // the expected course, so that a model fault shared with the switch still fails
      short_run = short_close ? short_run + 1 : 0;
      if (short_close) begin
        bit lost = short_run >= limit;
        if (lost) losses++;
        if (sync.state != (lost ? SyncColdstart : SyncIntegrating)
            || sync.bad != (lost ? 0 : short_run) || sync.good != 0)
          tb_error($sformatf(
                   "cycle %0d: short close %0d at LOSS_CYCLES %0d left %s GOOD %0d BAD %0d",
                   index,
                   short_run,
                   sync.loss_cycles,
                   sync.state.name(),
                   sync.good,
                   sync.bad
                   ));
      end else if (sync.state == SyncIntegrating && sync.bad != 0)
        tb_error($sformatf("cycle %0d: usable close left BAD %0d", index, sync.bad));
      if (phase == 4 && index + 1 < plan.size() && plan[index+1] != phase
          && sync.state != SyncSynchronized)
        tb_error($sformatf("cycle %0d: %s after the recovery phase", index, sync.state.name()));
      if (sync.state != seen) begin
        visited = {visited, $sformatf(" %0d:%s", index, sync.state.name())};
        seen = sync.state;
      end
      cycle++;
    end
    predict_idle_closes();
    check_sync_counters();
    if (losses != 3) tb_error($sformatf("%0d losses of INTEGRATING, expected 3", losses));
    tests.results = $sformatf(
        {
          "%0d cycles of three masters with one dropped: two short closes in INTEGRATING at ",
          "LOSS_CYCLES 3, recovery, three short closes to COLDSTART, synchronized with three, ",
          "one short close each at LOSS_CYCLES 1 and 0; state changes at close%s; short closes %0d"
        },
        plan.size(),
        visited,
        sync.short_closes
    );
    tests.finish_and_check('{300, 301, 302});
  endtask

  // the set takes effect a few core cycles after the write of the high word
  task set_time(bit [63:0] target);
    env.bus.write(RegTimeSetLo, target[31:0]);
    step_first = $realtime;
    env.bus.write(RegTimeSetHi, target[63:32]);
    step_last = $realtime + 20.0 * env.model.core_period;
    step_written = 1'b1;
  endtask

  function hg_sync_frame send_at(hg_sync_master master, longint cycle, realtime arrival);
    hg_sync_frame frame = make_sync(
        stream_mac(master.stream), master.port, master.id, 32'(cycle), 64'h0, -1, -1, 72
    );
    frame.master = master;
    frame.not_before = arrival - master.link_ns * 1000.0;
    cycle_frames[cycle].push_back(frame);
    env.drivers[master.port].send(frame);
    return frame;
  endfunction

  task run_sync_checks();
    longint cycle;
    longint unsigned ns;
    realtime sampled;
    bit [31:0] value;
    hg_sync_frame early[$];
    real bias[2] = '{3.0e9, -3.0e9};
    longint extreme[2];
    longint shown[2];
    int unsigned steps_before;
    int unsigned accepted_before[SyncMasters];

    // two masters stay below MIN_MASTERS, so no close steps the time
    for (int id = 0; id < 2; id++) begin
      hg_sync_master master = new(
          sync, id, id + 5, 300 + id, 60.0 - 110.0 * id, 400.0 + 350.0 * id, 1200 + 500 * id
      );
      master.bias_ns = bias[id];
      add_master(master);
    end
    start_switch_ahead();
    enable_sync(cycle);

    // masters 3 s ahead and 3 s behind the switch
    for (int index = 0; index < 2; index++) begin
      plan_cycle(cycle);
      wait_phase(cycle, 6500.0);
      env.api.read_time(ns, sampled);
      wait_phase(cycle, 40000.0);
      judge_cycle(cycle, ns, sampled, 1'b1);
      cycle++;
    end
    extreme = '{sync.last_offset[0], sync.last_offset[1]};
    foreach (extreme[id]) shown[id] = hg_sync_model::saturate32(extreme[id]);
    if (sync.accepted[0] != 2 || sync.accepted[1] != 2
        || extreme[0] < 64'sh8000_0000 || extreme[1] >= -64'sh8000_0000)
      tb_error("the model accepted no offset beyond 32 bits from each master");

    // a set 20 us into a master cycle brings the switch to the masters' time, so the next
    // close comes 40 us after it
    sync.masters[0].bias_ns = 650.0;
    sync.masters[1].bias_ns = -420.0;
    steps_before = sync.verdicts[DropStep];
    accepted_before = sync.accepted;
    wait_phase(cycle, 20000.0);
    set_time_followed(64'(cycle * sync.cycle_len + 20000));
    #(20.0 * env.model.core_period);
    env.api.calibrate_time();
    early.push_back(send_at(sync.masters[0], cycle, step_first + 2000000.0));
    early.push_back(send_at(sync.masters[1], cycle, step_first + 5000000.0));
    void'(send_at(sync.masters[0], cycle, step_first + 12000000.0));
    void'(send_at(sync.masters[1], cycle, step_first + 13000000.0));

    // the early records are ignored as they arrive
    #(step_first + 8000000.0 - $realtime);
    begin
      bit holds[SyncMasters] = '{default: 1'b0};
      int unsigned steps = sync.verdicts[DropStep];
      int unsigned accepted[SyncMasters] = sync.accepted;
      longint offsets[SyncMasters] = sync.last_offset;
      bit past_coldstart = sync.state == SyncIntegrating || sync.state == SyncSynchronized;
      foreach (early[i]) begin
        int id = early[i].master.id;
        longint offset = reading(early[i], longint'(env.model.ns_origin), env.model.time_origin);
        hg_sync_verdict_e verdict = check_record(early[i], offset, cycle, past_coldstart, holds);
        if (verdict == DropStep) steps++;
        if (verdict != Accepted) continue;
        holds[id] = 1'b1;
        accepted[id]++;
        offsets[id] = offset;
      end
      env.bus.read(RegSyncDropStep, value);
      if (value != steps)
        mismatch($sformatf("SYNC_DROP_STEP %0d after the set, model %0d", value, steps));
      for (int id = 0; id < 2; id++) begin
        env.bus.read(reg_sync_master(id, 2), value);
        if (value != accepted[id])
          mismatch($sformatf(
                   "SYNC_MASTER_ACCEPTED %0d: %0d after the set, model %0d", id, value, accepted[id]
                   ));
        check_master_offset(id, offsets[id], "after the set");
      end
    end

    // the later records join the collection that closes 40 us after the set
    wait_phase(cycle + 1, 20000.0);
    judge_cycle(cycle, longint'(env.model.ns_origin), env.model.time_origin, 1'b1);
    if (sync.verdicts[DropStep] - steps_before != 2 || sync.accepted[0] - accepted_before[0] != 1
        || sync.accepted[1] - accepted_before[1] != 1)
      tb_error("the model did not ignore exactly the two early records");
    predict_idle_closes();
    check_sync_counters();
    tests.finish_and_check('{300, 301});
    tests.results = $sformatf(
        {
          "offsets %0d and %0d ns shown as 0x%08x and 0x%08x; after a TIME_SET records at 2 and ",
          "5 us counted as STEP, records at 12 and 13 us accepted with offsets %0d and %0d ns"
        },
        extreme[0],
        extreme[1],
        32'(shown[0]),
        32'(shown[1]),
        sync.last_offset[0],
        sync.last_offset[1]
    );
  endtask

  // sync frames forwarded under load: each leaves with its correction raised by its
  // residence time in continuous time
  task run_sync_residence();
    hg_sync_frame sent[int];
    int classes[5] = '{ClassRc0, ClassRc1, 3, 0, ClassRc0};
    bit [8:0] masks[5] = '{9'h004, 9'h004, 9'h004, 9'h004, 9'h030};
    int checked = 0;
    int late = 0;
    real worst = 0.0;
    real longest = 0.0;
    int streams[$] = '{400, 401, 410, 411, 412, 413, 414, 415, 416};
    hg_stream_rec_t record = '{default: 0};
    int code;
    realtime started;

    env.api.add_stream(stream_mac(400), 12'd1, 400, 0, 9'h004);
    env.api.add_stream(stream_mac(401), 12'd1, 401, 0, 9'h040);
    for (int k = 0; k < 5; k++) begin
      env.api.add_stream(stream_mac(410 + k), 12'd1, 410 + k, classes[k], masks[k]);
      env.api.insert_key(stream_mac(410 + k), 12'd90, 410 + k, code);
    end
    env.api.add_stream(stream_mac(415), 12'd1, 415, ClassRc0, 9'h040);
    env.api.add_stream(stream_mac(416), 12'd1, 416, 0, 9'h040);
    env.keep_captures = 1'b1;

    // port 0 fills port 2 at line rate while ports 1 and 3 send sync frames into it
    started = $realtime;
    for (int i = 0; i < 120; i++) env.drivers[0].send(env.make_frame(stream_mac(400), 0, 1000));
    for (int i = 0; i < 64; i++) begin
      int k = i % 5;
      int tags = (i / 5) % 3;
      int port = i % 2 == 0 ? 1 : 3;
      longint whole = longint'($urandom_range(2000000)) - 1000000;
      bit [63:0] correction = 64'(whole * 65536 + longint'($urandom_range(65535)));
      hg_sync_frame frame = make_sync(
          stream_mac(
              410 + k
          ),
          port,
          i % 8,
          32'(i),
          correction,
          tags == 0 ? -1 : 90,
          tags == 2 ? 7 : -1,
          60 + $urandom_range(
              200)
      );
      frame.not_before = started + 3000000.0 + real'(i) * 1400000.0;
      sent[int'(frame.id)] = frame;
      env.drivers[port].send(frame);
    end
    env.drain(200000000.0);

    // sync frames queued behind a jumbo frame while the time is set forward, then back
    for (int round = 0; round < 2; round++) begin
      hg_frame jumbo = env.make_frame(stream_mac(401), 7, 9212);
      longint unsigned ns;
      realtime sampled;
      bit [63:0] target;
      env.drivers[7].send(jumbo);
      wait (jumbo.start_time != 0.0);
      for (int i = 0; i < 4; i++) begin
        hg_sync_frame frame = make_sync(
            stream_mac(i < 2 ? 415 : 416), 3, 5, 32'(i), 64'(i * 1000), -1, -1, 80
        );
        frame.not_before = jumbo.start_time + 8000000.0 + real'(i) * 200000.0;
        sent[int'(frame.id)] = frame;
        env.drivers[3].send(frame);
      end
      #(jumbo.start_time + 11000000.0 - $realtime);
      env.api.read_time(ns, sampled);
      target = round == 0 ? 64'(ns + 64'd1_000_000_000) : 64'(ns - 64'd3_000_000);
      env.bus.write(RegTimeSetLo, target[31:0]);
      env.bus.write(RegTimeSetHi, target[63:32]);
      env.drain(100000000.0);
    end

    // every forwarded copy against its ingress frame
    foreach (env.captures[i]) begin
      hg_frame copy = env.captures[i];
      int payload = hg_model::sync_payload(copy.data);
      int unsigned id;
      hg_sync_frame original;
      real expected;
      real seen;
      real error;
      if (payload < 0 || copy.error_char || !copy.fcs_ok) continue;
      id = {
        copy.data[payload+27], copy.data[payload+26], copy.data[payload+25], copy.data[payload+24]
      };
      if (!sent.exists(int'(id))) continue;
      original = sent[int'(id)];
      expected = (copy.start_time - original.start_time) / env.model.core_period
          * env.model.ns_per_cycle;
      seen = real'(longint'(hg_sync_frame::get64(copy.data, payload + 16) - original.correction)) /
          65536.0;
      error = seen - expected;
      checked++;
      if ($test$plusargs("TRACE_SYNC"))
        tb_info($sformatf(
                "sync frame %0d port %0d lanes %0d/%0d: correction %.2f ns, wire %.2f ns",
                id,
                copy.egress,
                original.start_lane,
                copy.start_lane,
                seen,
                expected
                ));
      if (expected > longest) longest = expected;
      if ((error < 0 ? -error : error) > (worst < 0 ? -worst : worst)) worst = error;
      if (error > 6.4 || error < -6.4) begin
        late++;
        if (late <= 5)
          tb_error($sformatf(
                   "sync frame %0d on port %0d: residence %.2f ns in the correction, %.2f ns measured",
                   id,
                   copy.egress,
                   seen,
                   expected
                   ));
      end
    end
    if (checked != 76 + 8) tb_error($sformatf("%0d sync copies checked, expected 84", checked));
    tests.finish_and_check(streams);
    tests.results = $sformatf(
        {
          "%0d sync copies (RC0, RC1, BE3, BE0 under line-rate BE load, multicast, and 8 queued ",
          "behind a jumbo frame across time sets of +1 s and -3 ms), residence up to %.0f ns, ",
          "worst correction error %.2f ns (bound 6.4), %0d outside"
        },
        checked,
        longest,
        worst,
        late
    );
  endtask
endclass
