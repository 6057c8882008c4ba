localparam int unsigned RaceCycleNs = 12400;
localparam int RaceEntries = 100;
localparam int RaceFirstStream = 1000;
localparam real RaceFrameNs = 67.2;
localparam int WindowPhases = 8;
localparam int WindowTrials = 4 * WindowPhases;
localparam int PointKinds = 4;
localparam int PointSettleCycles = 40;
localparam int StreamWriteFirst = 1;
localparam int StreamWriteLast = 3;
localparam int BlockTakeLead = 2;
localparam int CommitTakeLead = 5;
localparam int AbortLastWin = 4;
localparam int RetireStreamFirst = 9424;
localparam int RetireBlockFirst = 9426;
localparam int PointOffsets[6] = '{2, 3, 4, 5, 6, 7};
localparam int WriteStream = 950;
localparam int EpochStream = 960;
localparam int HostMissStream = 4000;

class hg_sched_tests;
  hg_tests          tests;
  hg_env            env;
  hg_reconfig_tests reconfig;
  hg_tt_tests       dispatch;
  hg_tt_model       tt;
  hg_tt_api         sched;
  hg_reconfig_api   api;
  hg_axil_bfm       bus;
  bit               host_load;

  // activations of the race test and the frames sent around them
  longint           epoch_boundaries[$];
  int               epoch_new_bank  [$];
  hg_frame          epoch_frames    [$];
  hg_cycle_clock    clock;
  int               point_aborted;
  int               point_activated;
  bit               point_outcomes  [PointKinds][int];
  int               retire_refused;
  int               retire_accepted;

  function new(hg_tests base);
    tests    = base;
    env      = base.env;
    reconfig = new(base);
    dispatch = reconfig.dispatch;
    tt       = reconfig.tt;
    sched    = reconfig.sched;
    api      = reconfig.api;
    bus      = env.bus;
    clock    = new(bus);
  endfunction

  task run(string name);
    case (name)
      "reconfig_races": run_races();
      "reconfig_jumbo_commit": run_jumbo_commit();
      "schedule_start": run_schedule_start();
      "step_guard": run_step_guard();
      "tt_time_wrap": run_tt_time_wrap();
      default: tb_error($sformatf("unknown test %s", name));
    endcase
  endtask

  function real cycle_start(longint cycle);
    return real'(cycle) * real'(tt.cycle_len);
  endfunction

  function real period_ns();
    return env.model.ns_per_cycle;
  endfunction

  // the port streams 100 to 108 with the same record in both banks
  task port_streams(ref int streams[$]);
    int code;
    tests.add_port_streams();
    for (int port = 0; port < AllPorts; port++) begin
      env.api.write_stream(1, 100 + port, env.model.streams[0][100+port], code);
      if (code != TblOk)
        tb_error($sformatf("STREAM_WRITE %0d bank 1: status %0d", 100 + port, code));
      streams.push_back(100 + port);
    end
  endtask

  // a best-effort stream with its own record in each bank
  task banked_stream(int stream, int class_code, bit [8:0] mask_0, bit [8:0] mask_1);
    hg_stream_rec_t record = '{default: 0};
    int code;
    record.valid = 1'b1;
    record.class_code = class_code;
    record.max_len = 9216;
    for (int bank = 0; bank < 2; bank++) begin
      record.port_mask = bank == 0 ? mask_0 : mask_1;
      env.api.write_stream(bank, stream, record, code);
      if (code != TblOk) tb_error($sformatf("STREAM_WRITE %0d bank %0d: status %0d", stream, bank, code));
    end
    env.api.insert_key(stream_mac(stream), 12'd1, stream, code);
    if (code != TblOk) tb_error($sformatf("INSERT stream %0d: status %0d", stream, code));
  endtask

  task insert_keys(int streams[$]);
    int code;
    foreach (streams[i]) begin
      env.api.insert_key(dispatch.tt_mac(streams[i]), 12'd1, streams[i], code);
      if (code != TblOk) tb_error($sformatf("INSERT stream %0d: status %0d", streams[i], code));
    end
  endtask

  // a start aimed at at_ns, with the model's margin around the end of the start's seek
  task start_at(int bank, real at_ns, real margin_ns);
    sched.wait_until(at_ns);
    sched.write_control(1'b0, bank, 1'b1);
    env.model.active_bank = bank;
    tt.active_bank = bank;
    tt.start(at_ns, margin_ns);
  endtask

  // the queues of a port can hold several jumbo frames, which take longer than the drain's
  // quiet time to leave, so wait for the buffer to empty first
  task wait_buffer_idle(real timeout_ns);
    bit [31:0] value;
    real deadline = api.now_ns() + timeout_ns;
    while (!env.drivers_idle() && api.now_ns() < deadline) dispatch.wait_ns(api.now_ns() + 2000.0);
    do begin
      dispatch.wait_ns(api.now_ns() + 2000.0);
      dispatch.read_free(value);
    end while (value != dispatch.idle_free && api.now_ns() < deadline);
    if (value != dispatch.idle_free)
      tb_error($sformatf("FREE_CELLS still %0d after %.0f us, %0d idle", value, timeout_ns / 1000.0,
                         dispatch.idle_free));
  endtask

  // the arguments of a STREAM_WRITE whose command is written later
  task stream_args(int stream, hg_stream_rec_t record);
    bus.write(RegTblStream, 32'(stream));
    bus.write(RegTblRecCtrl, {
              7'h0,
              record.port_mask,
              4'h0,
              record.pcp_rewrite,
              record.pcp,
              record.class_code[3:0],
              3'h0,
              record.valid
              });
    bus.write(RegTblRecMaxLen, record.max_len);
    bus.write(RegTblRecWindowOpen, record.window_open);
    bus.write(RegTblRecWindowClose, record.window_close);
    bus.write(RegTblRecRcInterval, record.rc_interval);
    bus.write(RegTblRecRcJitter, record.rc_jitter);
  endtask

  task expect_resp(bit [1:0] resp, bit [1:0] expected, string what);
    if (resp != expected)
      tb_error($sformatf("%s: response %0d, expected %0d", what, resp, expected));
  endtask

  task wait_validation(output bit [31:0] result);
    bit [31:0] status;
    int unsigned polls = 0;
    do begin
      api.read_status(status);
      polls++;
    end while (status[0] && polls < 20000);
    if (status[0]) tb_error("validation still running");
    bus.read(RegValidateResult, result);
  endtask

  task wait_table_idle(output int code);
    bit [31:0] status;
    int unsigned polls = 0;
    do begin
      bus.read(RegTblStatus, status);
      polls++;
    end while (status[0] && polls < 100000);
    if (status[0]) tb_error("table command still busy");
    code = int'(status[6:4]);
  endtask

  // one-beat host frames to a key that is not in the table, each a lookup
  task feed_host();
    while (host_load) begin
      if (env.host_driver.pending.size() < 4) begin
        hg_frame frame = env.make_frame(stream_mac(HostMissStream), HostPort, 18);
        frame.data = frame.data[0:7];
        env.host_driver.send(frame);
      end
      @(negedge ctrl_vif.clk_core);
    end
  endtask

  // every port's load restarted at one time, so the lookups of the ports come in runs
  task align_ports(output realtime first_start);
    hg_frame first[MacPorts];
    realtime at;
    foreach (dispatch.feeds[port]) dispatch.feeds[port].be_on = 1'b0;
    #(1000000.0);
    at = $realtime + 100000.0;
    foreach (first[port]) begin
      first[port] = env.make_frame(dispatch.feeds[port].be_mac, port, 60);
      first[port].not_before = at;
      env.drivers[port].send(first[port]);
    end
    foreach (dispatch.feeds[port]) dispatch.feeds[port].be_on = 1'b1;
    while (first[0].start_time == 0.0) #(10000.0);
    first_start = first[0].start_time;
  endtask

  // reconfiguration races: entry and stream writes against VALIDATE and COMMIT, ABORT at the
  // commit point, and the epoch of frames that reach the ingress port after a boundary

  function hg_schedule race_schedule();
    hg_schedule plan = new("races");
    for (int i = 0; i < RaceEntries; i++) begin
      plan.add_stream(RaceFirstStream + i, 9'h001, 10100, 10200, 64);
      plan.add_entry(0, 1000 + 90 * i, RaceFirstStream + i);
    end
    return plan;
  endfunction

  task run_races();
    hg_schedule plan;
    int streams[$];
    int plan_streams[$];
    int code;
    bit [1:0] resp;
    bit [31:0] value;
    bit [31:0] status_first;
    bit [31:0] status_then;
    bit [31:0] result;
    longint cycle;
    real start_ns;
    bit seek_held;
    int commit_pending = 0;
    int commit_passed = 0;
    int validate_refused = 0;
    int validate_taken = 0;
    int busy_seen = 0;
    string abort_text = "";
    realtime frame_zero;
    int load_frames;
    real load_ns;
    int epoch_before = 0;
    int epoch_after = 0;
    int epoch_old = 0;
    int epoch_new = 0;

    dispatch.setup(RaceCycleNs);
    port_streams(streams);
    banked_stream(EpochStream, 0, 9'h010, 9'h020);
    streams.push_back(EpochStream);

    // same table on port 0 in both banks
    plan = race_schedule();
    foreach (plan.records[stream]) plan_streams.push_back(stream);
    api.load(0, plan, plan_streams);
    api.load(1, plan, plan_streams);

    // the table's streams and the written stream have no key, so their rows must read zero
    foreach (plan_streams[i]) streams.push_back(plan_streams[i]);
    streams.push_back(WriteStream);
    api.validate_expect(0, 1'b0, 0, "race schedule in bank 0");

    // the seek after the start reads 200 entries, one per core cycle, and holds an entry read
    // for that long, while VALIDATE is refused
    bus.write(RegEntrySelect, {7'h0, 1'b0, 5'h0, 3'd0, 6'h0, 10'd7});
    bus.read(RegValidateResult, result);
    cycle = api.cycle_now() + 2;
    start_ns = cycle_start(cycle) + 10450.0;
    start_at(0, start_ns, 100.0);
    bus.write_order(RegEntryCommand, 32'd1, AddressWithData, resp);
    expect_resp(resp, 2'b00, "entry read after the start");
    api.read_status(status_first);
    api.command(SchedValidate, 1, resp);
    api.read_status(status_then);
    seek_held = status_first[10] && status_then[10];
    if (!seek_held)
      tb_error($sformatf(
               "entry read not busy around the VALIDATE (SCHED_STATUS 0x%03x, then 0x%03x)",
               status_first[10:0],
               status_then[10:0]
               ));
    expect_resp(resp, 2'b10, "VALIDATE while an entry read is busy");
    if (status_then[0]) tb_error("VALIDATING set by a VALIDATE refused during an entry read");
    bus.read(RegValidateResult, value);
    if (value != result)
      tb_error($sformatf("VALIDATE_RESULT 0x%08x after a refused VALIDATE, 0x%08x before", value,
                         result));
    sched.wait_entry_idle();
    api.expect_result(SchedResultStarted, "start with an entry read");
    api.expect_status("started", 1, 0, 0, 0, 1, 2, 0);

    // entry write held by a validation
    api.command(SchedValidate, 1, resp);
    expect_resp(resp, 2'b00, "VALIDATE of the shadow bank");
    bus.write(RegEntrySelect, {7'h0, 1'b1, 5'h0, 3'd0, 6'h0, 10'd3});
    bus.write(RegEntryOffset, {2'b00, 30'(plan.tables[0][3].offset)});
    bus.write(RegEntryStream, {20'h0, 12'(plan.tables[0][3].stream)});
    bus.write_order(RegEntryCommand, 32'd2, AddressWithData, resp);
    expect_resp(resp, 2'b00, "entry write during a validation");
    api.read_status(status_first);
    reconfig.clear_irq();
    api.expect_commit(api.cycle_now() + 2, RefuseWritePending, "COMMIT during an entry write");
    api.read_status(status_then);
    if (!status_first[10] || !status_then[10] || !status_then[0])
      tb_error($sformatf(
               "entry write not held by the validation around the COMMIT (SCHED_STATUS 0x%03x, then 0x%03x)",
               status_first[10:0],
               status_then[10:0]
               ));
    api.expect_irq(IrqCommitRefused, 1'b1, "COMMIT during an entry write");
    wait_validation(result);
    if (result != 32'h8000_010f)
      tb_error($sformatf("validation with an entry write: VALIDATE_RESULT 0x%08x, expected 0x8000010f",
                         result));
    sched.wait_entry_idle();
    api.expect_status("after the entry write", 1, 0, 0, 0, 1, 2, 0);

    // 64-byte frames at line rate on every port and one-beat host frames, every frame a lookup;
    // port 7 sends to the host, because the table leaves port 0 little room
    for (int port = 0; port < MacPorts; port++) begin
      dispatch.feeds[port].be_mac = stream_mac(port == 7 ? 108 : 100 + port + 1);
      dispatch.feeds[port].be_min = 60;
      dispatch.feeds[port].be_max = 60;
      dispatch.feeds[port].be_on  = 1'b1;
    end
    host_load = 1'b1;
    fork
      feed_host();
    join_none
    dispatch.wait_ns(api.now_ns() + 3000.0);

    // STREAM_WRITE to the shadow bank followed by COMMIT or VALIDATE taken in the last core
    // cycle in which the write is in progress and in the first one after it, at phases over the
    // frame time of the load
    align_ports(frame_zero);
    load_frames = env.model.expects.size();
    load_ns = api.now_ns();
    clock.calibrate();
    clock.measure_delays();
    begin
      hg_stream_rec_t record = '{default: 0};
      record.valid = 1'b1;
      record.max_len = 1522;
      record.port_mask = 9'h002;
      env.api.write_stream(1, WriteStream, record, code);
      if (code != TblOk) tb_error($sformatf("STREAM_WRITE %0d: status %0d", WriteStream, code));
      for (int trial = 0; trial < WindowTrials; trial++) begin
        bit with_validate = trial % 2 == 1;
        bit after = (trial / 2) % 2 == 1;
        int phase = trial / 4;
        int lead = with_validate ? BlockTakeLead : CommitTakeLead;
        string name = with_validate ? "VALIDATE" : "COMMIT";
        string what;
        bit [31:0] result_then;
        bit [31:0] irq;
        bit [31:0] probe;
        bit [15:0] addresses[$];
        bit [31:0] values[$];
        longint cycles[$];
        bit [1:0] responses[$];
        longint performed[$];
        realtime issue;
        longint write_cycle;
        longint taken;
        longint probe_cycle;
        bit in_progress;
        int commit_code;

        record.port_mask = 9'(1 << (trial % MacPorts));
        bus.write(RegCommitCycle, 32'(api.cycle_now() + 3));
        bus.write(RegTblStream, 32'(WriteStream));
        bus.write(RegTblRecCtrl, {7'h0, record.port_mask, 15'h0, record.valid});
        bus.read(RegValidateResult, result_then);
        reconfig.clear_irq();

        issue = frame_zero + real'(phase) * RaceFrameNs * 1000.0 / real'(WindowPhases);
        while (issue < $realtime + 40.0 * env.model.core_period) issue += RaceFrameNs * 1000.0;
        write_cycle = clock.now() + longint'((issue - $realtime) / env.model.core_period);
        addresses = {RegTblCommand, RegSchedCommand};
        values = {
          32'(TblStreamWrite) | 32'(1 << 8), 32'(with_validate ? SchedValidate : SchedCommit)
        };
        cycles = {write_cycle, write_cycle + StreamWriteLast + lead + (after ? 1 : 0)};
        probe_cycle = write_cycle + StreamWriteLast + (after ? 1 : 0);
        what = $sformatf("trial %0d: %s aimed %0d cycles after a STREAM_WRITE", trial, name,
                         cycles[1] - cycles[0]);
        fork
          clock.write_at(addresses, values, cycles, what, responses, performed);
          clock.read_at(RegTblStatus, probe_cycle, what, probe);
        join

        // expected outcome from the cycles in which the writes were performed
        taken = performed[1] - lead;
        in_progress = taken >= performed[0] + StreamWriteFirst
            && taken <= performed[0] + StreamWriteLast;
        what = $sformatf("trial %0d: %s performed %0d cycles after a STREAM_WRITE", trial, name,
                         performed[1] - performed[0]);
        if (probe[0] != (probe_cycle >= performed[0] + StreamWriteFirst
            && probe_cycle <= performed[0] + StreamWriteLast))
          tb_error($sformatf("%s: TBL_STATUS 0x%08x read %0d cycles after the STREAM_WRITE",
                             what, probe, probe_cycle - performed[0]));
        if (probe[0]) busy_seen++;
        expect_resp(responses[0], 2'b00, {what, ", the STREAM_WRITE"});
        wait_table_idle(code);
        if (code != TblOk) tb_error($sformatf("%s: STREAM_WRITE completes with status %0d", what, code));
        else env.model.streams[1][WriteStream] = record;

        if (with_validate) begin
          expect_resp(responses[1], in_progress ? 2'b10 : 2'b00, what);
          if (responses[1] == 2'b00) begin
            wait_validation(result);
            if (result[3:0] != 4'(CheckOk) || !result[31] || result[8] != 1'b1)
              tb_error($sformatf("%s: VALIDATE_RESULT 0x%08x", what, result));
            api.expect_irq(IrqValidateDone, 1'b1, what);
          end else begin
            api.read_status(value);
            bus.read(RegValidateResult, result);
            if (value[0] || result != result_then)
              tb_error($sformatf("%s: SCHED_STATUS 0x%03x, VALIDATE_RESULT 0x%08x, 0x%08x before",
                                 what, value[10:0], result, result_then));
            api.expect_irq(IrqValidateDone, 1'b0, what);
          end
          if (in_progress) validate_refused++;
          else validate_taken++;
        end else begin
          expect_resp(responses[1], 2'b00, what);
          api.read_result(commit_code);
          if (commit_code != (in_progress ? RefuseWritePending : RefuseNotValidated))
            tb_error($sformatf("%s: SCHED_RESULT %0d, expected %0d", what, commit_code,
                               in_progress ? RefuseWritePending : RefuseNotValidated));
          api.take_irq(irq);
          if (!irq[IrqCommitRefused])
            tb_error($sformatf("%s: IRQ_STATUS 0x%08x, COMMIT_REFUSED not set", what, irq));
          if (in_progress) commit_pending++;
          else commit_passed++;
        end
        api.read_status(value);
        if (value[1] || value[2]) begin
          tb_error($sformatf("%s: a commit is armed (SCHED_STATUS 0x%03x)", what, value[10:0]));
          api.command(SchedAbort, 0, resp);
        end
      end
    end
    clock.check_time("after the STREAM_WRITE trials");
    load_frames = env.model.expects.size() - load_frames;
    load_ns = api.now_ns() - load_ns;
    host_load = 1'b0;
    foreach (dispatch.feeds[port]) dispatch.feeds[port].be_on = 1'b0;
    dispatch.wait_ns(api.now_ns() + 4000.0);

    // ABORT, VALIDATE, STREAM_WRITE and entry write of the shadow bank performed in each core
    // cycle around the one in which the controller takes the commit point; the commits that go
    // on activate, with frames of the epoch stream around their boundaries
    foreach (PointOffsets[i]) begin
      for (int kind = 0; kind < PointKinds; kind++) point_trial(kind, PointOffsets[i]);
      clock.check_time("after a commit point trial");
    end

    // stop clear of the handling times
    cycle = api.cycle_now() + 2;
    sched.stop(cycle_start(cycle) + 11500.0);
    dispatch.stop_feeds();
    dispatch.finish(streams);
    tests.check_link_errors();

    // bank of each epoch frame
    foreach (epoch_frames[i]) begin
      real arrival = env.model.ns_at(epoch_frames[i].start_time);
      foreach (env.model.expects[j]) begin
        hg_expect outcome = env.model.expects[j];
        if (outcome.frame != epoch_frames[i]) continue;
        foreach (epoch_boundaries[k]) begin
          real boundary_ns = cycle_start(epoch_boundaries[k]);
          if (arrival > boundary_ns - 2000.0 && arrival < boundary_ns - 10.0) begin
            epoch_before++;
            if (outcome.delivered == (epoch_new_bank[k] == 1 ? 9'h010 : 9'h020))
              epoch_old++;
          end else if (arrival >= boundary_ns + 10.0 && arrival < boundary_ns + 2000.0) begin
            epoch_after++;
            if (outcome.delivered == (epoch_new_bank[k] == 0 ? 9'h010 : 9'h020))
              epoch_new++;
          end else if (arrival > boundary_ns - 10.0 && arrival < boundary_ns + 10.0)
            tb_error($sformatf("epoch frame arrives %.1f ns from a boundary", arrival - boundary_ns));
        end
      end
    end
    if (epoch_old != epoch_before || epoch_new != epoch_after)
      tb_error($sformatf(
               "epoch frames: %0d of %0d before a boundary left by the old bank, %0d of %0d after by the new",
               epoch_old,
               epoch_before,
               epoch_new,
               epoch_after
               ));
    foreach (point_outcomes[0][offset]) begin
      string outcome = "lost";
      if (point_outcomes[0][offset]) outcome = "won";
      abort_text = {abort_text, $sformatf(" k+%0d %s", offset, outcome)};
    end
    tests.results = $sformatf(
        {
          "VALIDATE refused while the start seek held an entry read %0d, COMMIT refused as ",
          "WRITE_PENDING during an entry write 1; STREAM_WRITE under 64-byte frames in phase on ",
          "every port and one-beat host frames (%.2f lookups per core cycle) at %0d phases of the ",
          "frame time: COMMIT taken in the last cycle of the write WRITE_PENDING %0d, in the ",
          "first cycle after it NOT_VALIDATED %0d, VALIDATE SLVERR %0d, taken %0d, TBL_STATUS.BUSY ",
          "read in the last cycle %0d; commit point with k the cycle in which time reaches it, ",
          "ABORT%s, VALIDATE, shadow STREAM_WRITE and entry write refused at k+%0d to k+%0d, ",
          "aborted %0d, activated %0d; writes of the retired bank in the last cycle of the ",
          "retire interval refused %0d, in the first after it accepted %0d; synchronized time ",
          "checked in %0d core cycles, writes ",
          "placed off their aim %0d; epoch frames arriving up to 2 us before a boundary %0d (old ",
          "bank %0d), after %0d (new bank %0d)"
        },
        seek_held,
        real'(load_frames) / (load_ns / period_ns()),
        WindowPhases,
        commit_pending,
        commit_passed,
        validate_refused,
        validate_taken,
        busy_seen,
        abort_text,
        PointOffsets[0],
        PointOffsets[$size(PointOffsets)-1],
        point_aborted,
        point_activated,
        retire_refused,
        retire_accepted,
        clock.time_checks,
        clock.placement_misses,
        epoch_before,
        epoch_old,
        epoch_after,
        epoch_new
    );
  endtask

  // a commit, then an ABORT (kind 0), a VALIDATE (1), a STREAM_WRITE (2) or an entry write (3)
  // of the shadow bank performed offset core cycles after synchronized time reaches the commit
  // point
  task point_trial(int kind, int offset);
    int shadow = 1 - tt.bank_of(api.cycle_now());
    string names[PointKinds] = '{"ABORT", "VALIDATE", "STREAM_WRITE", "entry write"};
    string what = $sformatf("%s aimed at k + %0d", names[kind], offset);
    hg_stream_rec_t record = env.model.streams[shadow][WriteStream];
    hg_tt_entry_t entry = tt.tables[shadow][0][5];
    longint cycle;
    longint boundary;
    longint reached;
    bit [15:0] addresses[$];
    bit [31:0] values[$];
    longint cycles[$];
    bit [1:0] responses[$];
    longint performed[$];
    bit [31:0] value;
    bit [31:0] result_then;
    bit [31:0] irq;
    real seen_ns;
    bit aborted;
    int code;

    reconfig.wait_writable(shadow, seen_ns);
    api.read_status(value);
    if (!value[6+shadow])
      api.validate_expect(shadow, 1'b1, 1 - shadow, $sformatf("shadow bank %0d", shadow));
    bus.read(RegValidateResult, result_then);
    case (kind)
      0, 1: addresses.push_back(RegSchedCommand);
      2: begin
        stream_args(WriteStream, record);
        addresses.push_back(RegTblCommand);
      end
      default: begin
        bus.write(RegEntrySelect, {7'h0, 1'(shadow), 5'h0, 3'd0, 6'h0, 10'd5});
        bus.write(RegEntryOffset, {2'b00, 30'(entry.offset)});
        bus.write(RegEntryStream, {20'h0, 12'(entry.stream)});
        addresses.push_back(RegEntryCommand);
      end
    endcase
    values.push_back(kind == 0 ? 32'(SchedAbort) : kind == 1 ? 32'(SchedValidate) | 32'(shadow << 8)
                     : kind == 2 ? 32'(TblStreamWrite) | 32'(shadow << 8) : 32'd2);
    cycle = api.cycle_now();
    boundary = cycle + (api.now_ns() - cycle_start(cycle) > real'(RaceCycleNs) - 300.0 ? 3 : 2);
    reconfig.clear_irq();
    api.expect_commit(boundary, SchedResultArmed, what);

    reached = clock.cycle_reaching(longint'(boundary) * RaceCycleNs - RcMarginNs);
    cycles.push_back(reached + offset);
    clock.write_at(addresses, values, cycles, what, responses, performed);
    what = $sformatf("%s performed in k + %0d", names[kind], performed[0] - reached);
    aborted = kind == 0 && performed[0] <= reached + AbortLastWin;
    point_outcomes[kind][performed[0]-reached] = aborted;
    expect_resp(responses[0], aborted || kind == 2 ? 2'b00 : 2'b10, what);
    if (kind == 2) begin
      wait_table_idle(code);
      bus.read(RegTblStatus, value);
      if (code != TblLocked || value[27:16] != 12'(WriteStream))
        tb_error($sformatf("%s: TBL_STATUS 0x%08x, expected LOCKED for stream %0d", what, value,
                           WriteStream));
    end
    clock.wait_edge_before(reached + PointSettleCycles, what);

    api.read_status(value);
    if (aborted) begin
      point_aborted++;
      api.expect_result(SchedResultAborted, what);
      if (value[1] || value[2] || value[0] || value[5] != 1'(1 - shadow))
        tb_error($sformatf("%s: SCHED_STATUS 0x%03x after a winning ABORT", what, value[10:0]));
      api.take_irq(irq);
      if (irq[IrqCommitRefused] || irq[IrqCommitActivated] || irq[IrqValidateDone]
          || irq[IrqWriteRefused])
        tb_error($sformatf("%s: IRQ_STATUS 0x%08x after a winning ABORT", what, irq));
      dispatch.wait_ns(cycle_start(boundary) + 600.0);
      api.expect_status({what, ", past its boundary"}, 1, 1 - shadow, 0, 0, -1, -1, 0);
      return;
    end

    point_activated++;
    api.expect_result(SchedResultPending, what);
    if (value[1] || !value[2] || value[0] || value[5] != 1'(1 - shadow) || value[8+shadow])
      tb_error($sformatf("%s: SCHED_STATUS 0x%03x while pending", what, value[10:0]));
    bus.read(RegValidateResult, value);
    if (value != result_then)
      tb_error($sformatf("%s: VALIDATE_RESULT 0x%08x, 0x%08x before", what, value, result_then));
    api.take_irq(irq);
    if (irq[IrqCommitRefused] || irq[IrqCommitActivated] || irq[IrqValidateDone]
        || irq[IrqWriteRefused] != (kind >= 2))
      tb_error($sformatf("%s: IRQ_STATUS 0x%08x while pending", what, irq));
    tt.activations.push_back(boundary);
    reconfig.boundaries.push_back(boundary);
    epoch_boundaries.push_back(boundary);
    epoch_new_bank.push_back(shadow);
    send_epoch_frames(boundary);
    dispatch.wait_ns(cycle_start(boundary) + 600.0);
    reconfig.check_activation(boundary, shadow, {what, ", activation"});
    retire_edge(boundary, 1 - shadow);
  endtask

  // a STREAM_WRITE or TABLE_LENGTH write of the retired bank performed in the last cycle of the
  // retire interval in which it is refused or in the first in which it is accepted
  task retire_edge(longint boundary, int bank);
    int variant = point_activated % 4;
    bit refused = variant % 2 == 0;
    bit table_length = variant >= 2;
    longint reached = clock.cycle_reaching(longint'(boundary) * RaceCycleNs);
    hg_stream_rec_t record = env.model.streams[bank][WriteStream];
    bit [15:0] addresses[$];
    bit [31:0] values[$];
    longint cycles[$];
    bit [1:0] responses[$];
    longint performed[$];
    bit [31:0] irq;
    string what;
    int code;

    if (table_length) begin
      addresses.push_back(reg_table_length(bank, 0));
      values.push_back(32'(tt.tables[bank][0].size()));
      cycles.push_back(reached + RetireBlockFirst - (refused ? 1 : 0));
    end else begin
      stream_args(WriteStream, record);
      addresses.push_back(RegTblCommand);
      values.push_back(32'(TblStreamWrite) | 32'(bank << 8));
      cycles.push_back(reached + RetireStreamFirst - (refused ? 1 : 0));
    end
    clock.write_at(addresses, values, cycles, "write at the end of the retire interval", responses,
                   performed);
    what = $sformatf("%s of bank %0d performed in b + %0d", table_length ? "TABLE_LENGTH" : "STREAM_WRITE",
                     bank, performed[0] - reached);
    refused = performed[0] < reached + (table_length ? RetireBlockFirst : RetireStreamFirst);
    if (table_length) expect_resp(responses[0], refused ? 2'b10 : 2'b00, what);
    else begin
      expect_resp(responses[0], 2'b00, what);
      wait_table_idle(code);
      if (code != (refused ? TblLocked : TblOk))
        tb_error($sformatf("%s: completes with status %0d", what, code));
    end
    api.take_irq(irq);
    if (irq[IrqWriteRefused] != refused)
      tb_error($sformatf("%s: IRQ_STATUS 0x%08x", what, irq));
    if (refused) retire_refused++;
    else retire_accepted++;
  endtask

  // a host frame handed to the driver, which polls every few cycles, at at_ns
  function void host_at(hg_frame frame, real at_ns);
    fork
      begin
        dispatch.wait_ns(at_ns);
        env.host_driver.send(frame);
      end
    join_none
  endfunction

  // frames of the epoch stream around a boundary: arriving before it and reaching the ingress
  // port after it, and arriving after it
  task send_epoch_frames(longint boundary);
    real boundary_ns = cycle_start(boundary);
    int sources[6] = '{1, 1, 2, 3, 3, 2};
    real offsets[6] = '{-1800.0, -60.0, -320.0, -140.0, 200.0, 1500.0};
    int lengths[6] = '{600, 1500, 1500, 60, 60, 200};
    for (int i = 0; i < 6; i++) begin
      hg_frame frame = env.make_frame(stream_mac(EpochStream), sources[i], lengths[i]);
      dispatch.send_tt_at(sources[i], frame, boundary_ns + offsets[i]);
      epoch_frames.push_back(frame);
    end
    epoch_frames.push_back(env.make_frame(stream_mac(EpochStream), HostPort, 1000));
    epoch_frames.push_back(env.make_frame(stream_mac(EpochStream), HostPort, 60));
    host_at(epoch_frames[$-1], boundary_ns - 90.0 - 4.0 * period_ns());
    host_at(epoch_frames[$], boundary_ns + 400.0);
  endtask

  // a 9,216-byte frame committed under the old bank's guard just before the commit point, and
  // the new bank's first entry at offset 0

  task run_jumbo_commit();
    int streams[$];
    int tt_streams[$] = '{970, 972};
    int commits;
    int code;
    hg_schedule port2_late = new("late entry on port 2");
    hg_schedule port3_late = new("late entry on port 3");
    longint first_cycle;
    longint boundary;
    hg_frame probe;
    real latency_ns;
    real sigma_min = 1.0e9;
    real sigma_max = -1.0e9;
    real closest = 1.0e9;
    int hazard_frames = 0;
    int be_offered;
    int be_forwarded;
    int be_refused;
    int be_copies;
    int be_streams[$];
    longint hazard_boundary[$];
    int hazard_port[$];
    if (!$value$plusargs("COMMITS=%d", commits)) commits = 6;
    dispatch.setup(25000);
    port_streams(streams);
    for (int port = 0; port < AllPorts; port++) be_streams.push_back(100 + port);

    // 975 and 976 carry BE5 jumbo frames to ports 2 and 3, above the BE0 load
    banked_stream(975, 5, 9'h004, 9'h004);
    banked_stream(976, 5, 9'h008, 9'h008);
    streams.push_back(975);
    streams.push_back(976);
    be_streams.push_back(975);
    be_streams.push_back(976);

    // each plan has one entry at offset 0 and one at 3,000 ns, swapped between ports 2 and 3,
    // so every activation brings a first entry at the boundary on one of them; the old entry of
    // the cycle before lies 9,712 ns ahead of the commit point, clear of the jumbo frames
    port2_late.add_stream(970, 9'h004, 14000, 16000);
    port2_late.add_stream(972, 9'h008, 14000, 16000);
    port3_late.add_stream(970, 9'h004, 14000, 16000);
    port3_late.add_stream(972, 9'h008, 14000, 16000);
    port2_late.add_entry(2, 3000, 970);
    port2_late.add_entry(3, 0, 972);
    port3_late.add_entry(2, 0, 970);
    port3_late.add_entry(3, 3000, 972);
    reconfig.schedules = '{port2_late, port3_late};
    reconfig.union_streams = tt_streams;
    insert_keys(tt_streams);
    foreach (tt_streams[i]) streams.push_back(tt_streams[i]);

    // the BE0 load can outrun its egress port behind the guards and the jumbo frames
    env.model.buffer_may_drop = 1'b1;

    // ingress to wire latency
    probe = env.make_frame(stream_mac(975), 0, 9212);
    dispatch.send_tt_at(0, probe, api.now_ns() + 500.0);
    dispatch.wait_ns(api.now_ns() + 20000.0);
    if (tt.lower_start[2].size() != 1) tb_error("the probe frame did not leave port 2");
    latency_ns = tt.lower_start[2][0] - env.model.ns_at(probe.start_time) - 0.8 * real'(9212 + 12);

    api.load(0, port2_late, tt_streams);
    api.validate_expect(0, 1'b0, 0, "first plan in bank 0");
    reconfig.first_schedule = 0;
    first_cycle = api.cycle_now() + 2;

    // BE0 load into ports 2 and 3
    dispatch.feeds[1].be_mac = stream_mac(102);
    dispatch.feeds[2].be_mac = stream_mac(103);
    dispatch.feeds[1].be_on = 1'b1;
    dispatch.feeds[2].be_on = 1'b1;
    sched.start(0, cycle_start(first_cycle) + 1000.0);
    reconfig.traffic_until = 64'h7fff_ffff;
    fork
      tt_traffic(first_cycle);
    join_none

    // the k-th commit puts a jumbo frame on the hazard port's wire from 300 + 1,400 k ns before
    // the commit point, with a second one queued behind it and a third on the same link
    boundary = first_cycle + 2;
    for (int k = 0; k < commits; k++) begin
      int plan = (k + 1) % 2;
      int port = plan == 1 ? 2 : 3;
      int sources[2];
      int stream = plan == 1 ? 975 : 976;
      real commit_point = cycle_start(boundary) - real'(RcMarginNs);
      real sigma = 300.0 + 1400.0 * real'(k % 6);
      real ingress = commit_point - sigma - latency_ns - 0.8 * real'(9212 + 12);
      sources[0] = plan == 1 ? 0 : 4;
      sources[1] = sources[0] + 1;
      if (ingress < api.now_ns() + 200.0) tb_error($sformatf("commit %0d planned too late", k));
      dispatch.send_tt_at(sources[0], env.make_frame(stream_mac(stream), sources[0], 9212), ingress);
      dispatch.send_tt_at(sources[1], env.make_frame(stream_mac(stream), sources[1], 9212), ingress);
      dispatch.send_tt_at(sources[0], env.make_frame(stream_mac(stream), sources[0], 9212),
                          ingress + 100.0);
      hazard_boundary.push_back(boundary);
      hazard_port.push_back(port);
      reconfig.prepare(plan, $sformatf("%s for commit %0d", reconfig.schedules[plan].name, k + 1));
      reconfig.commit_plan(plan, boundary, $sformatf("commit %0d", k + 1));
      dispatch.wait_ns(cycle_start(boundary) + 600.0);
      reconfig.check_activation(boundary, tt.bank_of(boundary), $sformatf("commit %0d", k + 1));
      boundary += 2;
    end

    reconfig.traffic_until = api.cycle_now() + 1;
    sched.stop(cycle_start(reconfig.traffic_until + 2) + 6000.0);
    dispatch.stop_feeds();
    wait_buffer_idle(1000000.0);
    dispatch.finish(streams);
    tests.check_link_errors();

    // frames around each first entry
    foreach (hazard_boundary[k]) begin
      int port = hazard_port[k];
      real boundary_ns = cycle_start(hazard_boundary[k]);
      real commit_point = boundary_ns - real'(RcMarginNs);
      for (int i = 0; i < tt.lower_start[port].size(); i++) begin
        real length = tt.lower_end[port][i] - tt.lower_start[port][i];
        if (tt.lower_start[port][i] >= boundary_ns || tt.lower_end[port][i] < commit_point) continue;
        if (boundary_ns - tt.lower_end[port][i] < closest) closest = boundary_ns - tt.lower_end[port][i];
        if (length < 7000.0) continue;
        tb_info($sformatf(
                "boundary %0d port %0d: jumbo frame on the wire from %.0f to %.0f ns after the commit point",
                hazard_boundary[k],
                port,
                tt.lower_start[port][i] - commit_point,
                tt.lower_end[port][i] - commit_point
                ));
        hazard_frames++;
        if (tt.lower_start[port][i] - commit_point < sigma_min)
          sigma_min = tt.lower_start[port][i] - commit_point;
        if (tt.lower_start[port][i] - commit_point > sigma_max)
          sigma_max = tt.lower_start[port][i] - commit_point;
      end
    end
    tests.stream_figures(be_streams, be_offered, be_forwarded, be_refused, be_copies);
    tests.check_captured(be_copies + int'(tt.launched.sum()), "BE copies and TT frames");
    tests.results = $sformatf(
        {
          "%0d activations, each with a first entry at offset 0 on port 2 or 3; jumbo frames on ",
          "that port's wire between its commit point and boundary %0d, starting %.0f to %.0f ns ",
          "after the commit point; ",
          "closest lower-class end before a first entry at a boundary %.1f ns; TT frames sent %0d, ",
          "away from their entry %0d, worst start error per port (frames early/late ns) %s; ",
          "BE frames offered %0d, forwarded %0d"
        },
        reconfig.boundaries.size(),
        hazard_frames,
        sigma_min,
        sigma_max,
        closest,
        tt.launched.sum(),
        tt.off_time,
        tt.accuracy_text(),
        be_offered,
        be_forwarded
    );
    if (reconfig.boundaries.size() != commits) tb_error("not every commit was activated");
  endtask

  // one frame of 970 from port 6 and of 972 from port 7 in their window of every cycle
  task tt_traffic(longint first_cycle);
    for (longint cycle = first_cycle; cycle <= reconfig.traffic_until; cycle++) begin
      real base = cycle_start(cycle);
      dispatch.wait_ns(base - 3000.0);
      if (cycle > reconfig.traffic_until) break;
      dispatch.send_tt_at(6, env.make_frame(dispatch.tt_mac(970), 6, $urandom_range(1500, 60)),
                          base + 14300.0 + real'($urandom_range(500)));
      dispatch.send_tt_at(7, env.make_frame(dispatch.tt_mac(972), 7, $urandom_range(1500, 60)),
                          base + 14300.0 + real'($urandom_range(500)));
    end
  endtask

  // starts under a backlog of jumbo frames: an entry inside the start's margin is passed
  // over, and one just past it is sent on time

  task run_schedule_start();
    int streams[$];
    int tt_streams[$] = '{980, 981};
    int rounds;
    int be_offered;
    int be_forwarded;
    int be_refused;
    int be_copies;
    int be_streams[$] = '{100, 101, 102, 103, 104, 105, 106, 107, 108};
    real busy_min = 1.0e9;
    real busy_max = -1.0e9;
    real starts[$];
    longint cycle;
    int first_sent = 0;
    hg_counter_t late_launch;
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 5;
    dispatch.setup(25000);
    port_streams(streams);

    // 980 is due 4,000 ns after each start, inside the margin, and 981 12,330 ns after it
    sched.add_tt_stream(0, 980, 9'h004, 1522, 1000, 3000, dispatch.tt_mac(980));
    sched.add_tt_stream(0, 981, 9'h004, 1522, 1000, 3000, dispatch.tt_mac(981));
    tt.tables[0][2].push_back('{offset: 9000, stream: 980, next_cycle: 1'b0});
    tt.tables[0][2].push_back('{offset: 5000 + 12330, stream: 981, next_cycle: 1'b0});
    sched.load_tables(0);
    sched.validate_and_compare(0);
    foreach (tt_streams[i]) streams.push_back(tt_streams[i]);

    // two jumbo sources into port 2
    env.model.buffer_may_drop = 1'b1;

    // jumbo backlog on port 2
    for (int port = 0; port < 2; port++) begin
      dispatch.feeds[port].be_mac = stream_mac(102);
      dispatch.feeds[port].be_min = 9212;
      dispatch.feeds[port].be_max = 9212;
      dispatch.feeds[port].be_on  = 1'b1;
    end

    // each round: frames of both streams while stopped, a start 5,000 ns into the cycle, one
    // more cycle of frames, then a stop
    cycle = api.cycle_now() + 2;
    for (int round = 0; round < rounds; round++) begin
      real base = cycle_start(cycle);
      for (int k = 0; k < 2; k++) begin
        dispatch.send_tt_at(6, env.make_frame(dispatch.tt_mac(980), 6, $urandom_range(1500, 60)),
                            base + 25000.0 * k + 1300.0);
        dispatch.send_tt_at(7, env.make_frame(dispatch.tt_mac(981), 7, $urandom_range(1500, 60)),
                            base + 25000.0 * k + 1500.0);
      end
      start_at(0, base + 5000.0, 30.0);
      api.expect_result(SchedResultStarted, $sformatf("start %0d", round + 1));
      starts.push_back(base + 5000.0);
      sched.stop(base + 25000.0 + 20000.0);
      cycle += 2;
    end
    dispatch.wait_ns(cycle_start(cycle) + 2000.0);
    dispatch.stop_feeds();
    wait_buffer_idle(1000000.0);
    dispatch.finish(streams);
    tests.check_link_errors();

    // frame on the wire at each start
    foreach (starts[k]) begin
      for (int i = 0; i < tt.lower_start[2].size(); i++) begin
        if (tt.lower_start[2][i] > starts[k] || tt.lower_end[2][i] <= starts[k]) continue;
        if (tt.lower_end[2][i] - starts[k] < busy_min) busy_min = tt.lower_end[2][i] - starts[k];
        if (tt.lower_end[2][i] - starts[k] > busy_max) busy_max = tt.lower_end[2][i] - starts[k];
      end
    end
    tests.stream_figures(be_streams, be_offered, be_forwarded, be_refused, be_copies);
    tests.check_captured(be_copies + int'(tt.launched.sum()), "BE copies and TT frames");
    foreach (env.model.expects[i]) begin
      hg_expect outcome = env.model.expects[i];
      if (outcome.stream != 981 || !outcome.delivered[2]) continue;
      foreach (starts[k])
        if (outcome.arrival_ns < starts[k] && outcome.arrival_ns > starts[k] - 5000.0) first_sent++;
    end
    env.api.read_counter(1, EgressKinds * 2 + KindLateLaunch, late_launch);
    tests.results = $sformatf(
        {
          "%0d starts with port 2 busy with 9,216-byte frames, the frame on the wire ending %.0f ",
          "to %.0f ns after the start; TT frames sent %0d, of them by the entry 12,330 ns after a ",
          "start %0d, away from their entry %0d, counted LATE_LAUNCH %0d, worst start error ",
          "(frames early/late ns) %s; frames of the entry 4,000 ns after a start (passed over) ",
          "discarded as late in the next cycle %0d, empty entries on port 2 %0d; BE frames offered ",
          "%0d, forwarded %0d, refused by buffer admission %0d"
        },
        rounds,
        busy_min,
        busy_max,
        tt.launched.sum(),
        first_sent,
        tt.off_time,
        late_launch.frames,
        tt.accuracy_text(),
        tt.late[2].frames,
        tt.empty[2].frames,
        be_offered,
        be_forwarded,
        be_refused
    );
    if (first_sent != rounds)
      tb_error($sformatf("%0d frames sent by the first entry after %0d starts", first_sent, rounds));
    if (busy_min > busy_max) tb_error("port 2 was idle at every start");
  endtask

  // A move made while port 2 is idle between two entries 5 us apart, with 9,216-byte BE frames
  // waiting, to 3 us before the entry of the given stream, whose frame is sent after the move.
  // Kind 0 sets the time forward, 1 sets it back and 2 writes a new cycle length.
  task jump_time(int kind, longint cycle, real old_ns, real landing_ns, int stream,
                 real window_ns, ref real landings[$], ref real entries[$], ref int marks[$]);
    real entry_ns;
    longint unsigned length = 0;

    // a cycle length that puts the old position near landing_ns, in this cycle or a later one
    if (kind == 2) begin
      for (int shift = 0; shift < 4 && length == 0; shift++) begin
        longint unsigned write_ns = longint'(cycle_start(cycle + shift) + old_ns);
        for (longint unsigned trial = 43000; trial < 50000 && length == 0; trial++) begin
          longint unsigned position = write_ns % trial;
          if (position > longint'(landing_ns) - 150 && position < longint'(landing_ns) + 150) begin
            length = trial;
            cycle  = cycle + shift;
          end
        end
      end
      if (length == 0) begin
        tb_error($sformatf("no cycle length puts a write near %.0f ns into a cycle", landing_ns));
        return;
      end
    end

    dispatch.wait_ns(cycle_start(cycle) + old_ns);
    tt.advance_all(sched.now_ns());
    if (kind < 2) begin
      real set_ns = cycle_start(cycle) + landing_ns;
      bit [63:0] value = 64'(longint'(set_ns));
      realtime sampled;
      real before_ns;
      env.bus.write(RegTimeSetLo, value[31:0]);
      env.bus.write(RegTimeSetHi, value[63:32]);
      #(20.0 * env.model.core_period);
      sampled = $realtime;
      before_ns = env.model.ns_at(sampled);
      env.api.calibrate_time();
      tt.moved(env.model.ns_at(sampled) - before_ns);
      tt.seek(set_ns + 200.0);
      landings.push_back(set_ns);
    end else begin
      real write_ns = cycle_start(cycle) + old_ns;
      sched.set_cycle_len(length);
      tt.seek(write_ns + 250.0);
      landings.push_back(write_ns);
    end
    marks.push_back(tt.lower_start[2].size());
    begin
      longint landed = tt.cycle_of(landings[$]);
      entry_ns = real'(landed) * real'(tt.cycle_len) + (stream == 981 ? 10000.0 : 25000.0);
      dispatch.send_tt_at(6, env.make_frame(dispatch.tt_mac(stream), 6, 300),
                          real'(landed) * real'(tt.cycle_len) + window_ns);
    end
    entries.push_back(entry_ns);
  endtask

  // a time at or after from_ns that lies 1 us or more from the handling time of every entry
  // of port 2, under both the current and the given cycle length
  function real clear_of_entries(real from_ns, longint unsigned length);
    longint unsigned lengths[2] = '{tt.cycle_len, length};
    for (real at_ns = from_ns; at_ns < from_ns + 200000.0; at_ns += 500.0) begin
      bit clear = 1'b1;
      foreach (lengths[l]) begin
        real position = at_ns - $floor(at_ns / real'(lengths[l])) * real'(lengths[l]);
        foreach (tt.tables[0][2][i]) begin
          real handle_ns = real'(tt.tables[0][2][i].offset) - real'(TtLeadNs);
          if (position > handle_ns - 1000.0 && position < handle_ns + 1000.0) clear = 1'b0;
          if (position - real'(lengths[l]) > handle_ns - 1000.0) clear = 1'b0;
        end
      end
      if (clear) return at_ns;
    end
    tb_error($sformatf("no time after %.0f ns is clear of the entries", from_ns));
    return from_ns;
  endfunction

  // back to the first cycle length, away from every entry, so no TT frame is due near it
  task restore_length(real from_ns, longint unsigned length);
    real at_ns = clear_of_entries(from_ns, length);
    dispatch.wait_ns(at_ns);
    tt.advance_all(sched.now_ns());
    sched.set_cycle_len(length);
    tt.seek(at_ns + 250.0);
  endtask

  task run_step_guard();
    int streams[$];
    int tt_streams[$] = '{980, 981, 982, 983, 984};
    int unsigned offsets[5] = '{5000, 10000, 25000, 30000, 42000};
    int unsigned opens[5] = '{1000, 7000, 20000, 26000, 36000};
    int unsigned closes[5] = '{3000, 8500, 23500, 28000, 40000};
    string names[3] = '{"forward TIME_SET", "backward TIME_SET", "cycle length change"};
    real landings[$];
    real entries[$];
    int marks[$];
    int rounds;
    int held_starts = 0;
    longint cycle;
    hg_counter_t late_launch;
    string moves = "";
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 2;
    dispatch.setup(50000);
    port_streams(streams);

    foreach (tt_streams[k]) begin
      sched.add_tt_stream(0, tt_streams[k], 9'h004, 400, opens[k], closes[k],
                          dispatch.tt_mac(tt_streams[k]));
      tt.tables[0][2].push_back('{offset: offsets[k], stream: tt_streams[k], next_cycle: 1'b0});
      streams.push_back(tt_streams[k]);
    end
    sched.load_tables(0);
    sched.validate_and_compare(0);

    // ports 0 and 1 keep port 2 backlogged, so their BE0 shares can fill
    env.model.buffer_may_drop = 1'b1;
    for (int port = 0; port <= 1; port++) begin
      dispatch.feeds[port].be_mac = stream_mac(102);
      dispatch.feeds[port].be_min = 9212;
      dispatch.feeds[port].be_max = 9212;
      dispatch.feeds[port].be_on  = 1'b1;
    end

    cycle = tt.cycle_of(sched.now_ns()) + 2;
    sched.start(0, cycle_start(cycle) + 12000.0);
    cycle++;

    // forward from 1 us after the entry at 5,000 ns to 3 us before 982, backward from 1 us
    // after the entry at 25,000 ns to 3 us before 981, and a cycle length that puts the
    // position 3 us before 982
    for (int round = 0; round < rounds; round++) begin
      jump_time(0, cycle, 6000.0, 22000.0, 982, 22400.0, landings, entries, marks);
      cycle = tt.cycle_of(sched.now_ns()) + 1;
      jump_time(1, cycle, 26000.0, 7000.0, 981, 7400.0, landings, entries, marks);
      cycle = tt.cycle_of(sched.now_ns()) + 1;
      jump_time(2, cycle, 7000.0, 22000.0, 982, 22400.0, landings, entries, marks);
      restore_length(entries[$] + 2000.0, 50000);
      cycle = tt.cycle_of(sched.now_ns()) + 1;
    end
    sched.stop(cycle_start(cycle) + 36000.0);
    dispatch.stop_feeds();
    wait_buffer_idle(1000000.0);
    tests.finish_and_check(streams);
    if (tt.slot_frames() != 0)
      tb_error($sformatf("%0d TT frames left in their slots", tt.slot_frames()));
    tt.check_guard();
    tests.check_link_errors();

    // the backlog waits from each move until the entry, because no 9,216-byte frame fits
    // between the end of the seek and an entry 3 us away
    foreach (landings[j]) begin
      real first = 1.0e30;
      int  last = j + 1 < marks.size() ? marks[j+1] : tt.lower_start[2].size();
      for (int i = marks[j]; i < last; i++) begin
        if (tt.lower_start[2][i] > landings[j] && tt.lower_start[2][i] < entries[j]) begin
          held_starts++;
          tb_error($sformatf(
                   "port 2: lower-class frame from %.1f to %.1f ns starts between the %s to %.0f ns and the entry at %.0f ns",
                   tt.lower_start[2][i],
                   tt.lower_end[2][i],
                   names[j%3],
                   landings[j],
                   entries[j]
                   ));
        end
        if (tt.lower_start[2][i] >= entries[j] && tt.lower_start[2][i] < first)
          first = tt.lower_start[2][i];
      end
      moves = {moves, $sformatf("%s%.0f", j == 0 ? "" : " ", first - entries[j])};
    end
    env.api.read_counter(1, EgressKinds * 2 + KindLateLaunch, late_launch);
    if (late_launch.frames != 0)
      tb_error($sformatf("port 2 LATE_LAUNCH %0d after the moves", late_launch.frames));
    if (tt.launched[2] != landings.size())
      tb_error($sformatf("%0d TT frames sent on port 2, expected one after each of %0d moves",
                         tt.launched[2], landings.size()));
    tests.results = $sformatf(
        {
          "%0d moves of the time or cycle length on port 2 backlogged with 9,216-byte BE frames, ",
          "each 3 us before an entry: TT frames sent %0d, worst start error (frames early/late ns) ",
          "%s, LATE_LAUNCH %0d, lower-class starts between a move and its entry %0d, first BE ",
          "start after each entry (ns) %s"
        },
        landings.size(),
        tt.launched[2],
        tt.accuracy_text(),
        late_launch.frames,
        held_starts,
        moves
    );
  endtask

  // The schedule runs on a cycle of 65,536 ns, which divides 2^64, when a TIME_SET puts the
  // time 60 us into the fourth cycle below 2^64, and the time base then runs through the wrap.
  // Every entry lies 15 us or more into its cycle, clear of the seek after the set and the wrap.
  task run_tt_time_wrap();
    int streams[$];
    int tt_streams[3] = '{985, 986, 987};
    int unsigned offsets[3] = '{15000, 32000, 50000};
    int unsigned opens[3] = '{9000, 26000, 44000};
    int unsigned closes[3] = '{12000, 29000, 47000};
    real set_ns = -4.0 * 65536.0 + 60000.0;
    longint cycle;
    int expected;
    realtime sampled;
    real before_ns;
    bit [63:0] value = 64'(longint'(set_ns));
    bit [31:0] number;
    bit [31:0] low;
    dispatch.setup(65536);
    port_streams(streams);

    foreach (tt_streams[k]) begin
      sched.add_tt_stream(0, tt_streams[k], 9'h004, 400, opens[k], closes[k],
                          dispatch.tt_mac(tt_streams[k]));
      tt.tables[0][2].push_back('{offset: offsets[k], stream: tt_streams[k], next_cycle: 1'b0});
      streams.push_back(tt_streams[k]);
    end
    sched.load_tables(0);
    sched.validate_and_compare(0);

    cycle = tt.cycle_of(sched.now_ns()) + 2;
    sched.start(0, cycle_start(cycle) + 5000.0);
    cycle++;
    foreach (tt_streams[k])
      dispatch.send_tt_at(6, env.make_frame(dispatch.tt_mac(tt_streams[k]), 6, 300),
                          cycle_start(cycle) + real'(opens[k]) + 1000.0);

    // the set, after the last entry of the cycle
    dispatch.wait_ns(cycle_start(cycle) + 58000.0);
    tt.advance_all(sched.now_ns());
    env.bus.write(RegTimeSetLo, value[31:0]);
    env.bus.write(RegTimeSetHi, value[63:32]);
    #(20.0 * env.model.core_period);
    sampled = $realtime;
    before_ns = env.model.ns_at(sampled);
    env.api.calibrate_time();
    tt.moved(env.model.ns_at(sampled) - before_ns);
    tt.seek(set_ns + 200.0);
    for (longint frame_cycle = -3; frame_cycle <= 1; frame_cycle++)
      foreach (tt_streams[k])
        dispatch.send_tt_at(6, env.make_frame(dispatch.tt_mac(tt_streams[k]), 6, 300),
                            cycle_start(frame_cycle) + real'(opens[k]) + 1000.0);
    expected = 3 * 6;

    // the wrap seeks like a step
    dispatch.wait_ns(-3000.0);
    tt.advance_all(sched.now_ns());
    dispatch.wait_ns(1000.0);
    tt.seek(200.0);

    // cycle 0 from the wrap on
    env.bus.read(RegTimeNsLo, low);
    env.bus.read(RegTimeCycleNum, number);
    if (number != 0 || low > 2000)
      tb_error($sformatf("cycle %0d at time %0d ns, 1 us after the wrap", number, low));

    sched.stop(cycle_start(2) + 5000.0);
    dispatch.stop_feeds();
    wait_buffer_idle(1000000.0);
    tests.finish_and_check(streams);
    if (tt.slot_frames() != 0)
      tb_error($sformatf("%0d TT frames left in their slots", tt.slot_frames()));
    tt.check_guard();
    tests.check_link_errors();
    if (tt.launched[2] != expected)
      tb_error($sformatf("%0d TT frames sent on port 2, expected %0d", tt.launched[2], expected));
    tests.results = $sformatf(
        "TT frames sent on port 2 across a TIME_SET to 2^64 - %0d ns and the wrap: %0d of %0d, worst start error (frames early/late ns) %s",
        -longint'(set_ns),
        tt.launched[2],
        expected,
        tt.accuracy_text()
    );
  endtask
endclass
