// results
int unsigned passed;
int unsigned failed;
int unsigned errors;
string       check_name;

// time base
longint      cycle;
longint      now_ns;
longint      offset_ns;
longint      step_ns;
bit          synced;
bit          verbose;

localparam longint FRACTION_ONE = 64'd65536;

// A stream must be idle this long after its next has passed. Before that
// the model lets it be idle or not and accepts either verdict where the two
// differ.
localparam longint IDLE_WITHIN_NS = 64'd10_000_000;

function automatic void error(string what);
  errors++;
  if (errors <= 40) $display("[%0d] %s: %s", cycle, check_name, what);
endfunction

// frames as the testbench sees them
class frame_c;
  int unsigned                      id;
  hg_eof_rec_t                      rec;
  logic          [HG_MAC_PORTS-1:0] refuse;
  bit                               expect_valid;
  hg_in_reason_e                    expect_reason;
  longint                           taken_cycle;
  longint                           taken_ns;
  longint                           bucket_low;
  longint                           bucket_debits;
  bit                               asked;
  hg_tt_enq_t                       slot_request;
  hg_in_reason_e                    reason;
  bit                               slots;
endclass

typedef struct {
  hg_cell_t handle;
  hg_desc_t desc;
  logic     enq_valid;
  hg_enq_t  enq;
} desc_seen_t;

typedef struct {
  longint                  due;
  logic [HG_MAC_PORTS-1:0] refused;
} response_t;

int unsigned                     next_id;
frame_c                          port_queue           [HG_PORTS]     [       $];
frame_c                          admitted             [       $];
int unsigned                     evaluated;
frame_c                          by_handle            [int unsigned];
frame_c                          desc_due             [       $];
frame_c                          free_due             [       $];
frame_c                          stream_due           [       $];
desc_seen_t                      desc_seen            [       $];
hg_free_t                        free_seen            [       $];
hg_stream_event_t                stream_seen          [       $];
response_t                       responses            [       $];
longint                          last_due;

// agent settings
logic             [HG_PORTS-1:0] taken;
bit                              gate_open;
int unsigned                     gap_percent;
int unsigned                     free_percent;
int unsigned                     in_percent;
int unsigned                     stream_percent;
int unsigned                     response_delay_max;

// statistics
int unsigned                     reason_count         [      16];
int unsigned                     frames_taken;
int unsigned                     in_events;
int unsigned                     stream_events;
int unsigned                     frees;
int unsigned                     hits;
int unsigned                     ambiguous;
int unsigned                     rc_conformed;
int unsigned                     rc_policed;
int unsigned                     interlock_same_port;
int unsigned                     interlock_other_port;
int unsigned                     boundary_conform;
int unsigned                     boundary_police;
int unsigned                     same_cycle_offers;
longint                          first_taken;
longint                          last_taken;

// RC state per stream in 64-bit continuous time, where next is known only to
// lie between next_low and next_high
bit                              rc_idle              [      ];
longint                          rc_next_low          [      ];
longint                          rc_next_high         [      ];
longint                          rc_last_cycle        [      ];
bit                              rc_last_conform      [      ];
int                              rc_last_port         [      ];

// BE bucket bounds in 1/65536 byte
longint                          be_low               [       2]     [HG_PORTS];
longint                          be_high              [       2]     [HG_PORTS];
longint                          be_debits            [       2]     [HG_PORTS];
// active bank of the last three cycles, the newest first
logic                            active_history       [       3];

// The model is a class of static functions so that Verilator compiles each
// function once instead of inlining it into the monitor.
class model;

  static function void clear();
    rc_idle         = new[STREAMS];
    rc_next_low     = new[STREAMS];
    rc_next_high    = new[STREAMS];
    rc_last_cycle   = new[STREAMS];
    rc_last_conform = new[STREAMS];
    rc_last_port    = new[STREAMS];
    for (int stream = 0; stream < STREAMS; stream++) begin
      rc_idle[stream]         = 1'b1;
      rc_next_low[stream]     = 0;
      rc_next_high[stream]    = 0;
      rc_last_cycle[stream]   = -10;
      rc_last_conform[stream] = 1'b0;
      rc_last_port[stream]    = -1;
    end
    for (int bank = 0; bank < 2; bank++) begin
      for (int port = 0; port < HG_PORTS; port++) begin
        be_low[bank][port]    = longint'(be_rate[bank][port].burst) * FRACTION_ONE;
        be_high[bank][port]   = be_low[bank][port];
        be_debits[bank][port] = 0;
      end
    end
    foreach (active_history[age]) active_history[age] = active_bank;
  endfunction

  static function longint max_ns(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  static function longint min_ns(longint a, longint b);
    return (a < b) ? a : b;
  endfunction

  static function int unsigned ones(logic [HG_PORTS-1:0] mask);
    int unsigned total = 0;
    for (int port = 0; port < HG_PORTS; port++) total += mask[port];
    return total;
  endfunction

  // The limiter registers the active bank before its configuration stage, so
  // for two cycles after a change either bank may be the one that refills.
  static function void be_refill();
    active_history[2] = active_history[1];
    active_history[1] = active_history[0];
    active_history[0] = active_bank;
    for (int bank = 0; bank < 2; bank++) begin
      bit refill_low = 1'b1;
      bit refill_high = 1'b0;
      foreach (active_history[age]) begin
        refill_low  = refill_low && (active_history[age] == 1'(bank));
        refill_high = refill_high || (active_history[age] == 1'(bank));
      end
      for (int port = 0; port < HG_PORTS; port++) begin
        longint cap = longint'(be_rate[bank][port].burst) * FRACTION_ONE;
        longint rate = longint'(be_rate[bank][port].rate);
        if (be_rate[bank][port].enable) begin
          be_low[bank][port]  = min_ns(be_low[bank][port] + (refill_low ? rate : 0), cap);
          be_high[bank][port] = min_ns(be_high[bank][port] + (refill_high ? rate : 0), cap);
        end else begin
          be_low[bank][port]  = cap;
          be_high[bank][port] = cap;
        end
      end
    end
  endfunction

  // The frame was checked somewhere between the cycle it was taken and the
  // cycle of its counter event. The lower bound takes the earliest check and
  // every earlier debit as late as possible, the upper bound the opposite.
  // The bucket as it was when the frame was taken, less the frames still in
  // flight then, is a second lower bound.
  static function bit be_verdict(frame_c frame, bit device_pass);
    int unsigned  bank = frame.rec.epoch;
    int unsigned  port = frame.rec.port;
    hg_rate_cfg_t cfg = be_rate[bank][port];
    longint       need = longint'(frame.rec.length) * FRACTION_ONE;
    longint       window = cycle - frame.taken_cycle + 2;
    longint       rate = longint'(cfg.rate);
    longint       cap = longint'(cfg.burst) * FRACTION_ONE;
    longint       lower;
    longint       upper;
    bit           pass;
    if (!cfg.enable) return 1'b1;
    lower = max_ns(
        be_low[bank][port] - rate * window,
        frame.bucket_low - (be_debits[bank][port] - frame.bucket_debits)
    );
    lower = max_ns(lower, 0);
    upper = be_high[bank][port];
    if (need <= lower) begin
      pass = 1'b1;
    end else if (need > upper) begin
      pass = 1'b0;
    end else begin
      pass = device_pass;
      ambiguous++;
      if (verbose) begin
        $display("[%0d] BE frame %0d of %0d bytes against %0d to %0d", cycle, frame.id,
                 frame.rec.length, lower / FRACTION_ONE, upper / FRACTION_ONE);
      end
    end
    if (pass) begin
      be_debits[bank][port] += need;
      be_low[bank][port]  = max_ns(be_low[bank][port] - need, 0);
      be_high[bank][port] = max_ns(min_ns(be_high[bank][port] - need + rate * window, cap), 0);
    end else begin
      // a refusal shows that the bucket held less than the frame
      be_high[bank][port] = min_ns(be_high[bank][port], need + rate * window);
    end
    return pass;
  endfunction

  // virtual scheduling, with idle allowed from the moment next has passed and
  // required once it has passed by IDLE_WITHIN_NS
  static function bit rc_verdict(frame_c frame, bit device_conform);
    int unsigned    stream = frame.rec.stream;
    hg_stream_rec_t record = frame.rec.rec;
    longint         arrival = longint'(frame.rec.arrival.continuous_ns);
    longint         jitter = longint'(record.rc_jitter);
    longint         interval = longint'(record.rc_interval);
    longint         slack = 3 * step_ns + 16;
    bit             maybe_idle;
    bit             surely_idle;
    bit             conform;
    maybe_idle = rc_idle[stream] || (now_ns + slack > rc_next_low[stream]);
    surely_idle = rc_idle[stream]
               || (frame.taken_ns - slack - rc_next_high[stream] >= IDLE_WITHIN_NS);
    if (surely_idle || arrival >= rc_next_high[stream] - jitter) begin
      conform = 1'b1;
    end else if (!maybe_idle && arrival < rc_next_low[stream] - jitter) begin
      conform = 1'b0;
    end else begin
      conform = device_conform;
      ambiguous++;
      if (verbose) begin
        $display("[%0d] RC frame %0d arrived %0d with next %0d to %0d, now %0d", cycle, frame.id,
                 arrival, rc_next_low[stream], rc_next_high[stream], now_ns);
      end
    end

    if (!maybe_idle && rc_next_low[stream] == rc_next_high[stream]) begin
      if (arrival == rc_next_low[stream] - jitter) boundary_conform++;
      if (arrival == rc_next_low[stream] - jitter - 1) boundary_police++;
    end
    if (frame.taken_cycle == rc_last_cycle[stream] + 1 && rc_last_conform[stream]) begin
      if (int'(frame.rec.port) == rc_last_port[stream]) interlock_same_port++;
      else interlock_other_port++;
    end
    rc_last_cycle[stream]   = frame.taken_cycle;
    rc_last_conform[stream] = conform;
    rc_last_port[stream]    = int'(frame.rec.port);

    if (conform) begin
      rc_conformed++;
      rc_next_low[stream] = (maybe_idle ? arrival : max_ns(arrival, rc_next_low[stream])) +
          interval;
      rc_next_high[stream] = (surely_idle ? arrival : max_ns(arrival, rc_next_high[stream])) +
          interval;
      rc_idle[stream] = 1'b0;
    end else begin
      rc_policed++;
    end
    return conform;
  endfunction

  static function hg_in_reason_e status_reason(hg_rx_status_e status);
    case (status)
      HG_RX_OK:       return HG_IN_FORWARDED;
      HG_RX_FCS:      return HG_IN_FCS;
      HG_RX_RUNT:     return HG_IN_RUNT;
      HG_RX_OVERSIZE: return HG_IN_OVERSIZE;
      HG_RX_CODE:     return HG_IN_CODE;
      default:        return HG_IN_TRUNCATED;
    endcase
  endfunction

  // admission checks in order
  static function void evaluate(frame_c frame, hg_in_reason_e device_reason);
    hg_stream_rec_t record = frame.rec.rec;
    hg_in_reason_e  reason;
    bit             tt;
    bit             rc;
    tt = record.tclass == HG_TC_TT;
    rc = (record.tclass == HG_TC_RC0) || (record.tclass == HG_TC_RC1);
    frame.slots = 1'b0;
    reason = status_reason(frame.rec.status);
    if (reason == HG_IN_FORWARDED && !frame.rec.hit) begin
      reason = HG_IN_MISS;
    end else if (reason == HG_IN_FORWARDED
                 && (!record.valid || record.port_mask == '0
                     || (tt && record.port_mask[HG_HOST_PORT]))) begin
      reason = HG_IN_STREAM_INVALID;
    end
    if (reason == HG_IN_FORWARDED && tt) begin
      if (!synced) begin
        reason = HG_IN_TT_UNSYNC;
      end else if (int'(frame.rec.length) + 4 > int'(record.max_len)) begin
        reason = HG_IN_TT_LENGTH;
      end else if (frame.rec.arrival.cycle_ns < record.window_open
                   || frame.rec.arrival.cycle_ns > record.window_close) begin
        reason = HG_IN_TT_WINDOW;
      end
    end
    if (reason == HG_IN_FORWARDED && rc) begin
      if (!rc_verdict(frame, device_reason != HG_IN_RC_POLICED)) reason = HG_IN_RC_POLICED;
    end
    if (reason == HG_IN_FORWARDED && !rc && !tt) begin
      if (!be_verdict(frame, device_reason != HG_IN_BE_RATE)) reason = HG_IN_BE_RATE;
    end
    if (reason == HG_IN_FORWARDED && frame.rec.chain.denied) begin
      reason = HG_IN_BUFFER;
    end
    if (reason == HG_IN_FORWARDED && tt) begin
      frame.slots = 1'b1;
      if (!frame.asked) begin
        error($sformatf("frame %0d never asked for its slots", frame.id));
      end else if ((record.port_mask[HG_MAC_PORTS-1:0] & ~frame.refuse) == '0) begin
        reason = HG_IN_TT_SLOT_FULL;
      end
    end else if (frame.asked) begin
      error($sformatf("frame %0d asked for slots", frame.id));
    end
    frame.reason = reason;
  endfunction

  static function int unsigned destinations(frame_c frame);
    hg_port_mask_t mask = frame.rec.rec.port_mask;
    if (frame.slots) mask = mask & ~hg_port_mask_t'(frame.refuse);
    return ones(mask);
  endfunction

  // outputs in admission order
  static function void match_outputs();
    while (desc_due.size() != 0 && desc_seen.size() != 0) begin
      frame_c      frame = desc_due.pop_front();
      desc_seen_t  seen = desc_seen.pop_front();
      hg_eof_rec_t rec = frame.rec;
      hg_desc_t    want;
      hg_enq_t     want_enq;
      want = '{
          length: rec.length,
          tail: rec.chain.tail,
          cells: rec.chain.cells,
          in_port: rec.port,
          tclass: rec.rec.tclass,
          epoch: rec.epoch,
          stream: rec.stream,
          pcp_rewrite: rec.rec.pcp_rewrite,
          pcp: rec.rec.pcp,
          is_sync: rec.is_sync,
          destinations: 4'(destinations(frame))
      };
      want_enq = '{
          port_mask: rec.rec.port_mask,
          queue_index: hg_queue_t'(rec.rec.tclass),
          handle: rec.chain.head,
          length: rec.length,
          is_sync: rec.is_sync,
          in_port: rec.port
      };
      if (seen.handle != rec.chain.head || seen.desc != want) begin
        error($sformatf(
              "frame %0d descriptor %p at %0d, expected %p at %0d",
              frame.id,
              seen.desc,
              seen.handle,
              want,
              rec.chain.head
              ));
      end
      if (seen.enq_valid != !frame.slots) begin
        error($sformatf("frame %0d enqueue valid %0d", frame.id, seen.enq_valid));
      end else if (seen.enq_valid && seen.enq != want_enq) begin
        error($sformatf("frame %0d enqueue %p, expected %p", frame.id, seen.enq, want_enq));
      end
    end
    while (free_due.size() != 0 && free_seen.size() != 0) begin
      frame_c   frame = free_due.pop_front();
      hg_free_t seen = free_seen.pop_front();
      hg_free_t want;
      want = '{
          head: frame.rec.chain.head,
          tail: frame.rec.chain.tail,
          cells: frame.rec.chain.cells,
          in_port: frame.rec.port,
          tclass: frame.rec.rec.tclass
      };
      if (seen != want) error($sformatf("frame %0d free %p, expected %p", frame.id, seen, want));
    end
    while (stream_due.size() != 0 && stream_seen.size() != 0) begin
      frame_c           frame = stream_due.pop_front();
      hg_stream_event_t seen = stream_seen.pop_front();
      hg_stream_event_t want;
      want = '{
          stream: frame.rec.stream,
          accepted: frame.reason == HG_IN_FORWARDED,
          length: frame.rec.length
      };
      if (seen != want) begin
        error($sformatf("frame %0d stream event %p, expected %p", frame.id, seen, want));
      end
    end
  endfunction

  // retirement at the counter event
  static function void retire(hg_in_event_t seen);
    frame_c       frame;
    hg_tt_enq_t   want_slot;
    hg_in_event_t want;
    if (evaluated >= admitted.size()) begin
      error($sformatf("counter event %p without a frame", seen));
      return;
    end
    frame = admitted[evaluated];
    evaluated++;

    // the frame before this one has left completely
    while (free_due.size() != 0 && free_due[0].id != frame.id) begin
      error($sformatf("frame %0d was never freed", free_due[0].id));
      void'(free_due.pop_front());
    end
    while (stream_due.size() != 0 && stream_due[0].id != frame.id) begin
      error($sformatf("frame %0d has no stream event", stream_due[0].id));
      void'(stream_due.pop_front());
    end

    evaluate(frame, seen.reason);
    reason_count[frame.reason]++;
    want = '{
        port: frame.rec.port,
        reason: frame.reason,
        length: frame.rec.length,
        arrival_ns: frame.rec.arrival.ns
    };
    if (seen != want) begin
      error($sformatf(
            "frame %0d (port %0d stream %0d class %0d) counted %s, expected %s",
            frame.id,
            frame.rec.port,
            frame.rec.stream,
            frame.rec.rec.tclass,
            seen.reason.name(),
            frame.reason.name()
            ));
      if (seen.port != want.port || seen.length != want.length || seen.arrival_ns != want.arrival_ns)
        error($sformatf("frame %0d counter event %p, expected %p", frame.id, seen, want));
    end
    if (frame.expect_valid && frame.expect_reason != frame.reason) begin
      error($sformatf(
            "frame %0d: the model gives %s where the check expects %s",
            frame.id,
            frame.reason.name(),
            frame.expect_reason.name()
            ));
    end

    // after a wrong verdict the other outputs are checked against the
    // verdict given, so one fault is reported once
    if (seen.reason != frame.reason) begin
      frame.reason = seen.reason;
      frame.slots  = frame.asked;
    end

    if (frame.slots && frame.asked) begin
      want_slot = '{
          port_mask: frame.rec.rec.port_mask[HG_MAC_PORTS-1:0],
          stream: frame.rec.stream,
          handle: frame.rec.chain.head,
          length: frame.rec.length,
          is_sync: frame.rec.is_sync,
          target_cycle: frame.rec.arrival.cycle_num
      };
      if (frame.slot_request != want_slot) begin
        error($sformatf(
              "frame %0d slot request %p, expected %p", frame.id, frame.slot_request, want_slot));
      end
    end

    if (frame.reason == HG_IN_FORWARDED) desc_due.push_back(frame);
    else if (frame.rec.chain.cells != '0) free_due.push_back(frame);
    if (frame.rec.hit) begin
      stream_due.push_back(frame);
      hits++;
    end
    match_outputs();

    // the descriptor is written no later than the counter event
    if (desc_due.size() != 0) begin
      error($sformatf("frame %0d has no descriptor", frame.id));
      desc_due.delete();
    end
    if (desc_seen.size() != 0) begin
      error($sformatf("descriptor %0d written out of turn", desc_seen[0].handle));
      desc_seen.delete();
    end
    if (free_seen.size() != 0) begin
      error($sformatf("free of %0d out of turn", free_seen[0].head));
      free_seen.delete();
    end
    if (stream_seen.size() != 0) begin
      error($sformatf("stream event of %0d out of turn", stream_seen[0].stream));
      stream_seen.delete();
    end
    by_handle.delete(int'(frame.rec.chain.head));
  endfunction

  // monitors and slot responder
  static function void sample ();
    if (!rst_n) begin
      cycle = 0;
    end else begin
      cycle++;

      if (!$onehot0(eof_valid & eof_ready)) error("two frames taken in one cycle");
      for (int port = 0; port < HG_PORTS; port++) begin
        if (eof_valid[port] && eof_ready[port]) begin
          frame_c frame;
          if (!init_done) error("frame taken before initialization finished");
          if (port_queue[port].size() == 0) begin
            error($sformatf("port %0d taken with nothing offered", port));
          end else begin
            frame = port_queue[port].pop_front();
            taken[port] = 1'b1;
            frame.taken_cycle = cycle;
            frame.taken_ns = now_ns;
            frame.bucket_low = be_low[frame.rec.epoch][port];
            frame.bucket_debits = be_debits[frame.rec.epoch][port];
            admitted.push_back(frame);
            by_handle[int'(frame.rec.chain.head)] = frame;
            frames_taken++;
            if (first_taken < 0) first_taken = cycle;
            last_taken = cycle;
          end
        end
      end

      if (desc_wr_valid) begin
        desc_seen.push_back('{handle: desc_wr_handle, desc: desc_wr, enq_valid: enq_valid,
                            enq: enq});
      end else if (enq_valid) begin
        error("enqueue without a descriptor");
      end
      if (free_valid && free_ready) begin
        free_seen.push_back(free_request);
        frees++;
      end
      if (stream_event_valid && stream_event_ready) begin
        stream_seen.push_back(stream_event);
        stream_events++;
      end
      if (tt_enq_valid) begin
        if (!by_handle.exists(int'(tt_enq.handle))) begin
          error($sformatf("slot request for unknown handle %0d", tt_enq.handle));
        end else begin
          frame_c frame = by_handle[int'(tt_enq.handle)];
          longint due = max_ns(last_due + 1, cycle + longint'($urandom_range(response_delay_max)));
          if (frame.asked) error($sformatf("frame %0d asked for its slots twice", frame.id));
          frame.asked = 1'b1;
          frame.slot_request = tt_enq;
          responses.push_back('{due: due, refused: frame.refuse});
          last_due = due;
        end
      end
      match_outputs();

      if (in_event_valid && in_event_ready) begin
        in_events++;
        retire(in_event);
      end

      be_refill();
    end
  endfunction

endclass

always @(posedge clk) model::sample ();

// drivers
always @(negedge clk) begin
  int unsigned offering;
  response_t   response;
  now_ns = now_ns + step_ns;
  timebus.continuous_ns <= hg_ns_t'(now_ns);
  timebus.now.ns        <= hg_ns_t'(now_ns + offset_ns);
  timebus.synced        <= synced;

  if (!rst_n) begin
    eof_valid          <= '0;
    eof                <= '0;
    free_ready         <= 1'b0;
    in_event_ready     <= 1'b0;
    stream_event_ready <= 1'b0;
    tt_enq_rsp_valid   <= 1'b0;
    tt_enq_refused     <= '0;
  end else begin
    offering = 0;
    for (int port = 0; port < HG_PORTS; port++) begin
      if (eof_valid[port] && !taken[port]) begin
        offering++;
      end else begin
        eof_valid[port] <= 1'b0;
        if (gate_open && port_queue[port].size() != 0 && $urandom_range(99) >= gap_percent) begin
          eof_valid[port] <= 1'b1;
          eof[port]       <= port_queue[port][0].rec;
          offering++;
        end
      end
      taken[port] = 1'b0;
    end
    if (offering > 1) same_cycle_offers++;

    free_ready         <= $urandom_range(99) < free_percent;
    in_event_ready     <= $urandom_range(99) < in_percent;
    stream_event_ready <= $urandom_range(99) < stream_percent;

    tt_enq_rsp_valid   <= 1'b0;
    tt_enq_refused     <= '0;
    if (responses.size() != 0 && responses[0].due <= cycle) begin
      response = responses.pop_front();
      tt_enq_rsp_valid <= 1'b1;
      tt_enq_refused   <= response.refused;
    end
  end
end
