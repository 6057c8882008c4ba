localparam bit [8:0] XgmiiIdle = {1'b1, 8'h07};
localparam bit [8:0] XgmiiStart = {1'b1, 8'hfb};
localparam bit [8:0] XgmiiTerminate = {1'b1, 8'hfd};
localparam bit [8:0] XgmiiError = {1'b1, 8'hfe};

class hg_xgmii_driver;
  virtual hg_xgmii_if       vif;
  int                       port;
  hg_frame                  pending            [$];
  hg_frame_sink             sink;
  realtime                  link_delay;

  // gaps of 5 bytes, the shortest that a receiver must take at 10 Gb/s
  bit                       shortest_gaps;

  // starts 5 bytes after the terminate where the lanes allow it, one byte closer than
  // shortest_gaps after a terminate on lane 3 or 7
  bit                       least_gaps;

  bit                 [8:0] lanes              [$];
  longint unsigned          position;
  longint unsigned          terminate_position;
  bit                       had_frame;
  int                       deficit;
  hg_frame                  starts             [$];
  longint unsigned          start_positions    [$];

  realtime                  first_start;
  realtime                  last_start;

  function new(int port_index, virtual hg_xgmii_if port_vif);
    port = port_index;
    vif  = port_vif;
  endfunction

  function void send(hg_frame frame);
    pending.push_back(frame);
  endfunction

  function void append_frame(hg_frame frame, bit immediate = 1'b0);
    longint unsigned next_free = position + lanes.size();
    longint unsigned start;
    hg_bytes_t on_wire;
    bit [31:0] fcs;

    // deficit idle count against the previous terminate
    if (immediate) begin
      start = next_free;
      if (start % 4 != 0)
        tb_error($sformatf("port %0d: a restart falls on lane %0d, not on lane 0 or 4", port,
                           start % 8));
    end else if (had_frame && frame.gap_bytes >= 0) begin
      start = (terminate_position + frame.gap_bytes + 3) / 4 * 4;
      if (start < next_free) start = (next_free + 3) / 4 * 4;
      deficit = 0;
    end else if (had_frame && least_gaps) begin
      start = (terminate_position + 8) / 4 * 4;
      if (start < next_free) start = (next_free + 3) / 4 * 4;
      deficit = 0;
    end else if (had_frame && shortest_gaps) begin
      start = (terminate_position + 9) / 4 * 4;
      if (start < next_free) start = (next_free + 3) / 4 * 4;
      deficit = 0;
    end else if (had_frame && terminate_position + 12 >= next_free) begin
      longint unsigned nominal = terminate_position + 12;
      int remainder = int'(nominal % 4);
      if (remainder == 0) start = nominal;
      else if (deficit + remainder <= 3) begin
        start = nominal - remainder;
        deficit += remainder;
      end else begin
        start = nominal + 4 - remainder;
        deficit -= 4 - remainder;
      end
      if (start < next_free) start = (next_free + 3) / 4 * 4;
    end else begin
      start   = (next_free + 3) / 4 * 4;
      deficit = 0;
    end
    if (!immediate && frame.force_lane >= 0 && int'(start % 8) != frame.force_lane) start += 4;

    while (position + lanes.size() < start) lanes.push_back(XgmiiIdle);
    frame.prepare_wire($realtime + vif.period / 2.0 + real'((start - position) / 8) * vif.period
                       + (start % 8 == 4 ? 3200.0 : 0.0));
    starts.push_back(frame);
    start_positions.push_back(start);
    lanes.push_back(XgmiiStart);
    for (int i = 0; i < 6; i++)
    lanes.push_back({1'b0, (frame.bad_preamble && i == 3) ? 8'h54 : 8'h55});
    lanes.push_back({1'b0, frame.bad_sfd ? 8'hd4 : 8'hd5});

    on_wire = frame.data;
    fcs = crc32(on_wire, on_wire.size());
    if (frame.bad_fcs) fcs = ~fcs;
    for (int i = 0; i < 4; i++) on_wire.push_back(fcs[8*i+:8]);
    if (frame.wire_length >= 0)
      while (on_wire.size() > frame.wire_length) void'(on_wire.pop_back());

    // the next frame starts in place of byte code_error_at, which may be the terminate
    if (frame.restart != null) begin
      for (int i = 0; i < frame.code_error_at && i < on_wire.size(); i++)
      lanes.push_back({1'b0, on_wire[i]});
      append_frame(frame.restart, 1'b1);
      return;
    end
    foreach (on_wire[i]) begin
      if (i == frame.code_error_at) lanes.push_back({1'b1, frame.code_char});
      else lanes.push_back({1'b0, on_wire[i]});
    end
    terminate_position = position + lanes.size();
    lanes.push_back(XgmiiTerminate);
    had_frame = 1'b1;
  endfunction

  task run();
    forever begin
      @(negedge vif.clk);
      while (lanes.size() < 8 && pending.size() > 0) begin
        if (pending[0].not_before + link_delay > $realtime) break;
        append_frame(pending.pop_front());
      end
      while (lanes.size() < 8) lanes.push_back(XgmiiIdle);

      // stamp frames whose start character goes out in this word
      while (start_positions.size() > 0 && start_positions[0] < position + 8) begin
        longint unsigned lane = start_positions.pop_front() - position;
        hg_frame started_frame = starts.pop_front();
        started_frame.start_lane = int'(lane);
        started_frame.start_time = $realtime + vif.period / 2.0 + (lane == 4 ? 3200.0 : 0.0);
        if (first_start == 0.0) first_start = started_frame.start_time;
        last_start = started_frame.start_time;
        if (sink != null) sink.ingress_started(started_frame, port);
      end

      for (int lane = 0; lane < 8; lane++) begin
        bit [8:0] value = lanes.pop_front();
        vif.c[lane] = value[8];
        vif.d[8*lane+:8] = value[7:0];
      end
      position += 8;
    end
  endtask

  function bit idle();
    return pending.size() == 0 && lanes.size() == 0 && starts.size() == 0;
  endfunction
endclass

class hg_xgmii_monitor;
  typedef enum int {
    Idle,
    Preamble,
    Data,
    Errored
  } state_e;

  virtual hg_xgmii_if vif;
  int                 port;
  hg_frame_sink       sink;
  hg_frame            captured           [$];
  hg_pcap_writer      pcap;

  state_e             state;
  int                 preamble_count;
  hg_bytes_t          bytes;
  hg_frame            current;
  longint unsigned    position;
  longint unsigned    terminate_position;
  bit                 had_terminate;
  bit          [ 7:0] end_char;

  int unsigned        frames;
  int                 short_gaps;
  string              short_gap_first;
  int                 misaligned_starts;
  string              misaligned_first;
  string              stray_first;

  // deficit idle count: no run of consecutive gaps may save more than 3 bytes against 12
  int                 deficit;
  int                 deficit_errors;
  longint unsigned    deficit_error_position;
  string              deficit_error_first;

  // backlog window, declared by a test whose traffic keeps a frame ready
  bit                 backlog_armed;
  bit                 backlog_open;
  int                 backlog_after;
  int                 backlog_below;
  int unsigned        backlog_windows;
  int unsigned        backlog_gaps;
  int                 surplus;
  int                 long_gaps;
  string              long_gap_first;
  int                 surplus_errors;
  string              surplus_error_first;
  bit                 gap_pending;
  longint unsigned    gap_bytes;
  string              gap_where;

  // good frames since the last window reset, for rate measurements
  int unsigned        window_frames;
  longint unsigned    window_bytes;
  longint unsigned    window_last_bytes;
  realtime            window_first;
  realtime            window_last;
  int                 stray_characters;

  function new(int port_index, virtual hg_xgmii_if port_vif);
    port = port_index;
    vif  = port_vif;
  endfunction

  function void finish_frame(bit error_char);
    hg_frame frame;
    if (error_char) begin
      frame = new(bytes);
      frame.error_char = 1'b1;
      frame.fcs_ok = 1'b0;
    end else if (bytes.size() < 4) begin
      frame = new(bytes);
      frame.fcs_ok = 1'b0;
    end else begin
      hg_bytes_t body = bytes[0:bytes.size()-5];
      bit [31:0] fcs = crc32(body, body.size());
      frame = new(body);
      frame.fcs_ok = fcs == {bytes[$], bytes[$-1], bytes[$-2], bytes[$-3]};
    end
    check_backlog(error_char || bytes.size() < 4 ? -1 : bytes.size() - 4);
    frame.egress = port;
    frame.end_char = end_char;
    frame.framing_error = state == Preamble;
    frame.start_time = current.start_time;
    frame.start_lane = current.start_lane;
    frames++;
    if (!error_char && frame.fcs_ok) begin
      if (window_frames == 0) window_first = frame.start_time;
      window_last = frame.start_time;
      window_last_bytes = bytes.size();
      window_frames++;
      window_bytes += bytes.size();
    end
    if (pcap != null) pcap.write(frame);
    if (sink != null) sink.egress_captured(frame);
  endfunction

  function void reset_window();
    window_frames = 0;
    window_bytes  = 0;
  endfunction

  // frames per microsecond between the first and the last start of the window
  function real window_mfps();
    if (window_frames < 2 || window_last <= window_first) return 0.0;
    return real'(window_frames - 1) / ((window_last - window_first) * 1.0e-6);
  endfunction

  // The window opens at the end of the first frame of at least after_length
  // stored bytes. A frame shorter than below_length that follows it was
  // received long before the port finished the frames ahead of it, so the
  // gap in front of it is one that the transmitter chose with a frame ready.
  function void backlog_begin(int after_length, int below_length);
    backlog_armed = 1'b1;
    backlog_open  = 1'b0;
    backlog_after = after_length;
    backlog_below = below_length;
    backlog_windows++;
    surplus       = 0;
    gap_pending   = 1'b0;
  endfunction

  function void backlog_end();
    backlog_armed = 1'b0;
    backlog_open  = 1'b0;
    gap_pending   = 1'b0;
  endfunction

  function void clear_violations();
    stray_characters  = 0;
    short_gaps        = 0;
    deficit_errors    = 0;
    misaligned_starts = 0;
    long_gaps         = 0;
    surplus_errors    = 0;
  endfunction

  function string at_byte(longint unsigned here);
    return $sformatf("byte %0d (%.1f ns)", here, $realtime / 1000.0);
  endfunction

  function void note_stray(bit control, bit [7:0] value, longint unsigned here, string where);
    if (stray_characters == 0)
      stray_first = $sformatf("%s 0x%02x %s at %s", control ? "control" : "data", value, where,
                              at_byte(here));
    stray_characters++;
  endfunction

  // gaps count from the terminate, or from the character after an error character
  function void check_gap(longint unsigned gap, longint unsigned here);
    if (gap < 9) begin
      if (short_gaps == 0) short_gap_first = $sformatf("%0d bytes at %s", gap, at_byte(here));
      short_gaps++;
    end
    deficit += 12 - int'(gap > 64 ? 64 : gap);
    if (deficit < 0) deficit = 0;
    if (deficit > 3) begin
      if (deficit_errors == 0) begin
        deficit_error_position = here;
        deficit_error_first = $sformatf("%0d bytes at %s", gap, at_byte(here));
      end
      deficit_errors++;
      deficit = 3;
    end
    gap_pending = backlog_open;
    gap_bytes   = gap;
    gap_where   = at_byte(here);
  endfunction

  // The gap ahead of a frame is judged once the frame's length is known. Over
  // a run of gaps with a frame ready, the deficit idle count lets the gaps
  // exceed 12 bytes each by at most 3 bytes in all.
  function void check_backlog(int length);
    if (gap_pending) begin
      if (length >= 0 && length < backlog_below) begin
        backlog_gaps++;
        if (gap_bytes > 15) begin
          if (long_gaps == 0)
            long_gap_first = $sformatf("%0d bytes ahead of a %0d-byte frame at %s", gap_bytes,
                                       length, gap_where);
          long_gaps++;
        end
        surplus += int'(gap_bytes > 64 ? 64 : gap_bytes) - 12;
        if (surplus < 0) surplus = 0;
        if (surplus > 3) begin
          if (surplus_errors == 0)
            surplus_error_first = $sformatf("%0d bytes ahead of a %0d-byte frame at %s",
                                            gap_bytes, length, gap_where);
          surplus_errors++;
          surplus = 3;
        end
      end else surplus = 0;
    end
    gap_pending = 1'b0;
    if (backlog_armed && length >= backlog_after) backlog_open = 1'b1;
  endfunction

  function void report_violations();
    if (backlog_windows != 0) begin
      $display("port %0d: %0d gaps checked with a frame ready in %0d backlog windows", port,
               backlog_gaps, backlog_windows);
      if (backlog_gaps == 0) tb_error($sformatf("port %0d: no gap checked with a frame ready", port));
    end
    if (short_gaps != 0)
      tb_error($sformatf("port %0d: gap under 9 bytes, first %s (%0d gaps)", port,
                         short_gap_first, short_gaps));
    if (deficit_errors != 0)
      tb_error($sformatf(
               "port %0d: deficit idle count, gaps save more than 3 bytes against a 12-byte mean, first %s (%0d gaps)",
               port,
               deficit_error_first,
               deficit_errors
               ));
    if (misaligned_starts != 0)
      tb_error($sformatf("port %0d: start character not on lane 0 or 4, first %s (%0d starts)",
                         port, misaligned_first, misaligned_starts));
    if (stray_characters != 0)
      tb_error($sformatf("port %0d: coding, first %s (%0d characters)", port, stray_first,
                         stray_characters));
    if (long_gaps != 0)
      tb_error($sformatf("port %0d: gap over 15 bytes with a frame ready, first %s (%0d gaps)",
                         port, long_gap_first, long_gaps));
    if (surplus_errors != 0)
      tb_error($sformatf(
               "port %0d: mean gap with a frame ready, gaps exceed 12 bytes by more than 3 bytes in all, first %s (%0d gaps)",
               port,
               surplus_error_first,
               surplus_errors
               ));
  endfunction

  task run();
    forever begin
      @(negedge vif.clk);
      if ((state != Preamble && state != Data && vif.c == 8'hff && vif.d == {8{8'h07}})) begin
        position += 8;
        continue;
      end
      for (int lane = 0; lane < 8; lane++) begin
        bit                    control = vif.c[lane];
        bit              [7:0] value = vif.d[8*lane+:8];
        longint unsigned       here = position + lane;
        case (state)
          Idle, Errored: begin
            if (control && value == 8'hfb) begin
              if (lane != 0 && lane != 4) begin
                if (misaligned_starts == 0)
                  misaligned_first = $sformatf("lane %0d at %s", lane, at_byte(here));
                misaligned_starts++;
              end
              if (had_terminate) check_gap(here - terminate_position, here);
              current = new(bytes);
              current.start_lane = lane;
              current.start_time = $realtime - vif.period / 2.0 + 800.0 * lane;
              bytes.delete();
              preamble_count = 0;
              state = Preamble;
            end else if (control && value == 8'hfe && state == Errored && had_terminate) begin
              terminate_position = here + 1;
            end else if (!(control && (value == 8'h07 || value == 8'hfe))) begin
              note_stray(control, value, here, "between frames");
            end
          end
          Preamble: begin
            if (!control && preamble_count < 6 && value == 8'h55) preamble_count++;
            else if (!control && preamble_count == 6 && value == 8'hd5) state = Data;
            else if (control && value == 8'hfe) begin
              end_char = value;
              finish_frame(1'b1);
              terminate_position = here + 1;
              had_terminate = 1'b1;
              state = Errored;
            end else begin
              note_stray(control, value, here, "in the preamble");
              gap_pending = 1'b0;
              state = Idle;
            end
          end
          default: begin
            if (!control) bytes.push_back(value);
            else if (value == 8'hfd) begin
              end_char = value;
              finish_frame(1'b0);
              terminate_position = here;
              had_terminate = 1'b1;
              state = Idle;
            end else begin
              if (value != 8'hfe) note_stray(control, value, here, "ends a frame");
              end_char = value;
              finish_frame(1'b1);
              terminate_position = here + 1;
              had_terminate = value == 8'hfe;
              state = Errored;
            end
          end
        endcase
      end
      position += 8;
    end
  endtask
endclass
