localparam int unsigned TimingCycleNs = 12400;
localparam int unsigned HoldLeadNs = 64;
localparam int HoldLastFree = 1;
localparam int SetDelayCycles = 8;
localparam int FlipCycles = 3;
localparam int HeldSetCycles = 11;
localparam int StateLagCycles = 2;
localparam int HoldOffsets[8] = '{1, 2, 1, 2, 2, 2, 0, 3};
localparam longint unsigned RefusedSetNs = 3000;
localparam longint unsigned HeldSetNs = 7000;
localparam int EntryWriteDelay = 40;
localparam int EntryProbeIndex = 1000;
localparam int ScrubPhases = 4;
localparam int EntryAloneRepeats = 2;

class hg_timing_tests;
  hg_tests          tests;
  hg_env            env;
  hg_reconfig_tests reconfig;
  hg_tt_tests       dispatch;
  hg_tt_model       tt;
  hg_tt_api         sched;
  hg_reconfig_api   api;
  hg_axil_bfm       bus;
  hg_cycle_clock    clock;
  int               active;
  int               read_latency;
  int               validation_cycles    [ScrubPhases];

  // tallies for the results line
  int               refused_sets[int];
  int               held_sets[int];
  int               flip_reads[int];
  int               time_reads[int];
  int               busy_reads[int];
  int               commit_outcomes[int];
  int               alone_reads;
  int               alone_commits;
  longint           alone_read_gap;
  longint           alone_commit_gap;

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
      "cycle_timing": run_cycle_timing();
      default: tb_error($sformatf("unknown test %s", name));
    endcase
  endtask

  function real cycle_start(longint cycle);
    return real'(cycle) * real'(tt.cycle_len);
  endfunction

  function longint unsigned cycle_ns(longint cycle);
    return longint'(cycle) * longint'(tt.cycle_len);
  endfunction

  task expect_resp(bit [1:0] resp, bit [1:0] expected, string what);
    if (resp != expected)
      tb_error($sformatf("%s: response %0d, expected %0d", what, resp, expected));
  endtask

  // a read offered at the next falling edge; answered is the cycle in which RVALID is high
  task read_timed(bit [15:0] address, output bit [31:0] data, output longint answered);
    int unsigned waited = 0;
    answered = -1;
    data = '0;
    @(negedge bus.vif.clk);
    bus.vif.araddr  = address;
    bus.vif.arvalid = 1'b1;
    bus.vif.rready  = 1'b1;
    forever begin
      bit address_fire;
      bit data_fire;
      #1;
      address_fire = bus.vif.arvalid && bus.vif.arready;
      data_fire = bus.vif.rvalid;
      if (data_fire) begin
        data = bus.vif.rdata;
        answered = clock.now();
        if (bus.vif.rresp != 2'b00)
          tb_error($sformatf("read of 0x%04x: response %0d", address, bus.vif.rresp));
      end
      @(negedge bus.vif.clk);
      if (address_fire) bus.vif.arvalid = 1'b0;
      if (data_fire) break;
      if (++waited > bus.timeout_cycles) begin
        tb_error($sformatf("read of 0x%04x: no data", address));
        bus.vif.arvalid = 1'b0;
        break;
      end
    end
    bus.vif.rready = 1'b0;
  endtask

  // a read of a schedule register is taken as performed in the cycle before RVALID, as a write
  // is before BVALID, and it returns the state of two cycles before that
  function longint state_of(longint answered);
    return answered - 1 - StateLagCycles;
  endfunction

  task measure_read_latency();
    bit [31:0] value;
    longint offer = clock.now() + 4;
    longint answered;
    clock.wait_edge_before(offer, "read latency");
    read_timed(RegSchedStatus, value, answered);
    read_latency = int'(answered - offer);
  endtask

  // a read of a schedule register aimed at the state of the given cycle
  task state_read(bit [15:0] address, longint cycle, string what, output bit [31:0] data);
    longint answered;
    clock.wait_edge_before(cycle + StateLagCycles + 1 - read_latency, what);
    read_timed(address, data, answered);
    if (state_of(answered) != cycle) begin
      clock.placement_misses++;
      tb_error($sformatf(
               "%s: read of 0x%04x returns the state of core cycle %0d, aimed at %0d",
               what,
               address,
               state_of(
                   answered
               ),
               cycle
               ));
    end
  endtask

  // the full time latched by a TIME_NS_LO read performed in the given cycle
  task time_read(longint cycle, string what, output bit [95:0] value);
    bit [31:0] low;
    bit [31:0] high;
    bit [31:0] fraction;
    clock.read_at(RegTimeNsLo, cycle, what, low);
    bus.read(RegTimeNsHi, high);
    bus.read(RegTimeFrac, fraction);
    value = {high, low, fraction};
  endtask

  // the cycle in which the time base took on a set time, from a later read of the time; the
  // clock is calibrated on that read
  task set_cycle_seen(longint unsigned set_ns, string what, output longint cycle);
    bit [95:0] set_time = {set_ns, 32'h0};
    bit [95:0] value;
    bit [95:0] since;
    longint read_cycle;
    bit placed = 1'b0;
    cycle = -1;
    for (int attempt = 0; attempt < 8 && !placed; attempt++)
      clock.read_time(read_cycle, value, placed);
    if (!placed) begin
      tb_error($sformatf("%s: TIME_NS_LO read never taken in the cycle it was offered", what));
      return;
    end
    clock.base_cycle = read_cycle;
    clock.base_time  = value;
    if (value < set_time) begin
      tb_error($sformatf("%s: time %0d ns is before the set time %0d ns", what, value[95:32], set_ns
               ));
      return;
    end
    since = value - set_time;
    if (since % TimeIncrement != 0) begin
      tb_error($sformatf(
               "%s: time %0d.%08x ns is not the set time %0d ns plus whole increments",
               what,
               value[95:32],
               value[31:0],
               set_ns
               ));
      return;
    end
    cycle = read_cycle - longint'(since / TimeIncrement);
  endtask

  // the model and the clock follow the time base again after a set
  task follow_set();
    env.api.calibrate_time();
    api.wait_cycle_valid();
  endtask

  task prepare_shadow(output int shadow);
    bit [31:0] value;
    real seen_ns;
    api.read_status(value);
    active = value[5];
    shadow = 1 - active;
    reconfig.wait_writable(shadow, seen_ns);
    api.read_status(value);
    if (!value[6+shadow])
      api.validate_expect(shadow, 1'b1, active, $sformatf("shadow bank %0d", shadow));
  endtask

  // step hold

  // a commit of the next boundary and a TIME_SET_HI performed offset cycles after h; the
  // held sets also read the epoch flip and the time on either side of b + 5 and b + 11
  task hold_trial(int offset, int variant);
    string what = $sformatf("TIME_SET_HI aimed at h + %0d", offset);
    int shadow;
    longint cycle;
    longint boundary;
    longint hold_cycle;
    longint reached;
    longint seen;
    longint unsigned set_ns;
    bit [15:0] addresses[$];
    bit [31:0] values[$];
    longint cycles[$];
    bit [1:0] responses[$];
    longint performed[$];
    bit [31:0] irq;
    bit [31:0] status;
    bit [95:0] value;
    bit [95:0] expected;
    longint flip_read;
    longint time_cycle;
    bit flipped;
    bit held;

    prepare_shadow(shadow);
    cycle = api.cycle_now();
    boundary = cycle + (api.now_ns() - cycle_start(cycle) > real'(TimingCycleNs) - 1500.0 ? 3 : 2);
    set_ns = offset > HoldLastFree ? cycle_ns(boundary) + HeldSetNs :
        cycle_ns(boundary - 1) + RefusedSetNs;
    bus.write(RegTimeSetLo, set_ns[31:0]);
    reconfig.clear_irq();
    api.expect_commit(boundary, SchedResultArmed, what);

    hold_cycle = clock.cycle_reaching(cycle_ns(boundary) - RcMarginNs - HoldLeadNs);
    reached = clock.cycle_reaching(cycle_ns(boundary));
    addresses = {RegTimeSetHi};
    values = {set_ns[63:32]};
    cycles = {hold_cycle + offset};
    clock.write_at(addresses, values, cycles, what, responses, performed);
    what = $sformatf("TIME_SET_HI performed in h + %0d", performed[0] - hold_cycle);
    expect_resp(responses[0], 2'b00, what);
    held = performed[0] > hold_cycle + HoldLastFree;

    if (!held) begin
      clock.wait_edge_before(performed[0] + SetDelayCycles + 60, what);
      api.expect_result(RefuseStepped, what);
      api.take_irq(irq);
      if (!irq[IrqCommitRefused] || irq[IrqCommitActivated])
        tb_error($sformatf("%s: IRQ_STATUS 0x%08x after the refusal", what, irq));
      api.expect_status(what, 1, active, 0, 0);
      set_cycle_seen(set_ns, what, seen);
      if (seen != performed[0] + SetDelayCycles)
        tb_error($sformatf(
                 "%s: set time held from w + %0d, expected w + %0d",
                 what,
                 seen - performed[0],
                 SetDelayCycles
                 ));
      refused_sets[performed[0]-hold_cycle]++;
      follow_set();
      return;
    end

    flip_read  = reached + FlipCycles - (variant % 2 == 0 ? 1 : 0);
    time_cycle = reached + HeldSetCycles - ((variant / 2) % 2 == 0 ? 1 : 0);
    clock.wait_edge_before(clock.cycle_reaching(cycle_ns(boundary) - 2000), what);
    api.expect_result(SchedResultPending, what);

    // flip in the state of b + 2 or b + 3, read in b + 4 or b + 5
    state_read(RegSchedStatus, flip_read, what, status);
    flipped = flip_read >= reached + FlipCycles;
    if (status[2] == flipped || status[5] != 1'(flipped ? shadow : active) || !status[4])
      tb_error($sformatf(
               "%s: SCHED_STATUS 0x%03x read in b + %0d, expected pending %0d and active bank %0d",
               what,
               status[10:0],
               flip_read + StateLagCycles - reached,
               !flipped,
               flipped ? shadow : active
               ));
    flip_reads[flip_read+StateLagCycles-reached]++;

    // held set time in b + 10 or b + 11
    time_read(time_cycle, what, value);
    expected = time_cycle >= reached + HeldSetCycles ? {set_ns, 32'h0} : clock.time_at(time_cycle);
    if (value != expected)
      tb_error($sformatf(
               "%s: time %0d.%08x ns in b + %0d, expected %0d.%08x",
               what,
               value[95:32],
               value[31:0],
               time_cycle - reached,
               expected[95:32],
               expected[31:0]
               ));
    time_reads[time_cycle-reached]++;

    clock.wait_edge_before(reached + 200, what);
    api.expect_result(SchedResultActivated, what);
    api.read_status(status);
    if (status[5] == 1'(shadow)) tt.activations.push_back(boundary);
    bus.read(RegActivatedCycle, status);
    if (status != 32'(boundary))
      tb_error($sformatf("%s: ACTIVATED_CYCLE %0d, expected %0d", what, status, boundary));
    api.take_irq(irq);
    if (!irq[IrqCommitActivated] || irq[IrqCommitRefused])
      tb_error($sformatf("%s: IRQ_STATUS 0x%08x after the activation", what, irq));
    set_cycle_seen(set_ns, what, seen);
    if (seen != reached + HeldSetCycles)
      tb_error($sformatf(
               "%s: held set time taken from b + %0d, expected b + %0d",
               what,
               seen - reached,
               HeldSetCycles
               ));
    held_sets[performed[0]-hold_cycle]++;
    active = shadow;
    follow_set();
  endtask

  // entry write window

  // VALIDATE of the shadow bank performed in a cycle of the given phase modulo four, then an
  // entry write of it that waits for the validation
  task validate_with_entry(int shadow, int phase, string what, output longint validate_cycle,
                           output longint write_cycle);
    bit [15:0] addresses[$] = {RegSchedCommand, RegEntryCommand};
    bit [31:0] values[$] = {32'(SchedValidate), 32'd2};
    longint cycles[$];
    bit [1:0] responses[$];
    longint performed[$];
    bus.write(RegEntrySelect, {7'h0, 1'(shadow), 5'h0, 3'd0, 6'h0, 10'(EntryProbeIndex)});
    bus.write(RegEntryOffset, 32'd0);
    bus.write(RegEntryStream, 32'd0);
    reconfig.clear_irq();
    validate_cycle = clock.now() + 40;
    validate_cycle += (phase - validate_cycle % ScrubPhases + ScrubPhases) % ScrubPhases;
    cycles = {validate_cycle, validate_cycle + EntryWriteDelay};
    clock.write_at(addresses, values, cycles, what, responses, performed);
    expect_resp(responses[0], 2'b00, {what, ", VALIDATE"});
    expect_resp(responses[1], 2'b00, {what, ", entry write"});
    validate_cycle = performed[0];
    write_cycle = performed[1];
  endtask

  // the validation ends as interrupted by the entry write
  task finish_validation(int shadow, string what);
    bit [31:0] status;
    bit [31:0] result;
    bit [31:0] irq;
    int unsigned polls = 0;
    do begin
      api.read_status(status);
      polls++;
    end while (status[0] && polls < 20000);
    if (status[0]) tb_error($sformatf("%s: validation still running", what));
    bus.read(RegValidateResult, result);
    if (result != (32'h8000_0000 | 32'(CheckInterrupted) | 32'(shadow << 8)))
      tb_error($sformatf(
               "%s: VALIDATE_RESULT 0x%08x, expected INTERRUPTED of bank %0d", what, result, shadow
               ));
    sched.wait_entry_idle();
    api.take_irq(irq);
    if (!irq[IrqValidateDone] || irq[IrqWriteRefused])
      tb_error($sformatf("%s: IRQ_STATUS 0x%08x after the validation", what, irq));
    api.expect_status({what, ", after the validation"}, 1, active, 0, 0);
  endtask

  // the first cycle in which the validation no longer runs, counted from the VALIDATE, from
  // reads of VALIDATING: polls first, then one read per validation in each cycle left open
  task find_validation_end(int shadow, int phase);
    string what = $sformatf("validation end, VALIDATE in phase %0d", phase);
    bit [31:0] status;
    longint validate_cycle;
    longint write_cycle;
    longint answered;
    longint last_busy = -1;
    longint first_idle = -1;
    int unsigned polls = 0;
    longint low;
    longint high;

    validate_with_entry(shadow, phase, what, validate_cycle, write_cycle);
    do begin
      read_timed(RegSchedStatus, status, answered);
      if (status[0]) last_busy = state_of(answered);
      else first_idle = state_of(answered);
      polls++;
    end while (first_idle < 0 && polls < 20000);
    finish_validation(shadow, what);
    if (last_busy < write_cycle) tb_error({what, ": VALIDATING low behind the entry write"});
    low  = last_busy - validate_cycle + 1;
    high = first_idle - validate_cycle;

    for (longint offset = low; offset < high; offset++) begin
      validate_with_entry(shadow, phase, what, validate_cycle, write_cycle);
      state_read(RegSchedStatus, validate_cycle + offset, what, status);
      finish_validation(shadow, what);
      if (!status[0]) begin
        high = offset;
        break;
      end
    end
    validation_cycles[phase] = int'(high);
  endtask

  // VALIDATING and ENTRY_BUSY in the state of the cycle offset cycles after the validation end
  task busy_trial(int shadow, int phase, int offset);
    string what = $sformatf(
        "SCHED_STATUS for the state of v %s %0d, VALIDATE in phase %0d",
        offset < 0 ? "-" : "+",
        offset < 0 ? -offset : offset,
        phase
    );
    bit [31:0] status;
    longint validate_cycle;
    longint write_cycle;
    validate_with_entry(shadow, phase, what, validate_cycle, write_cycle);
    state_read(RegSchedStatus, validate_cycle + validation_cycles[phase] + offset, what, status);
    if (status[0] != (offset < 0) || status[10] != (offset <= 0))
      tb_error($sformatf(
               "%s: VALIDATING %0d and ENTRY_BUSY %0d, expected %0d and %0d",
               what,
               status[0],
               status[10],
               offset < 0,
               offset <= 0
               ));
    busy_reads[offset]++;
    finish_validation(shadow, what);
  endtask

  // a COMMIT taken offset cycles after the validation end, while an entry write waits for it
  task window_commit_trial(int shadow, int phase, int offset);
    string what = $sformatf(
        "COMMIT aimed to be taken in v + %0d, VALIDATE in phase %0d", offset, phase
    );
    bit [15:0] addresses[$] = {RegSchedCommand};
    bit [31:0] values[$] = {32'(SchedCommit)};
    longint cycles[$];
    bit [1:0] responses[$];
    longint performed[$];
    longint validate_cycle;
    longint write_cycle;
    longint validation_end;
    longint taken;
    bit [31:0] irq;
    int code;
    bit in_progress;

    bus.write(RegCommitCycle, 32'(api.cycle_now() + 3));
    validate_with_entry(shadow, phase, what, validate_cycle, write_cycle);
    validation_end = validate_cycle + validation_cycles[phase];
    cycles = {validation_end + offset + CommitTakeLead};
    clock.write_at(addresses, values, cycles, what, responses, performed);
    taken = performed[0] - CommitTakeLead;
    what =
        $sformatf("COMMIT taken in v + %0d, VALIDATE in phase %0d", taken - validation_end, phase);
    expect_resp(responses[0], 2'b00, what);
    in_progress = taken >= write_cycle - 1 && taken <= validation_end;
    api.read_result(code);
    if (code != (in_progress ? RefuseWritePending : RefuseNotValidated))
      tb_error($sformatf(
               "%s: SCHED_RESULT %0d, expected %0d",
               what,
               code,
               in_progress ? RefuseWritePending : RefuseNotValidated
               ));
    commit_outcomes[taken-validation_end]++;
    finish_validation(shadow, what);
  endtask

  // an entry write with no validation running, followed at once by a read of ENTRY_STATUS or
  // by a COMMIT
  task entry_alone_trial(bit with_commit);
    string what = with_commit ? "COMMIT right behind an entry write" :
        "ENTRY_STATUS read right behind an entry write";
    bit [15:0] addresses[$];
    bit [31:0] values[$];
    int offsets[$];
    bit [1:0] responses[$];
    int accepted[$];
    int answered[$];
    bit [31:0] status;
    longint read_answered;
    longint first;
    longint write_cycle;
    int shadow;
    int code;

    prepare_shadow(shadow);
    bus.write(RegCommitCycle, 32'(api.cycle_now() + 3));
    bus.write(RegEntrySelect, {7'h0, 1'(shadow), 5'h0, 3'd0, 6'h0, 10'(EntryProbeIndex)});
    bus.write(RegEntryOffset, 32'd0);
    bus.write(RegEntryStream, 32'd0);
    reconfig.clear_irq();

    // a read last, so that the write goes ahead of a read offered with it
    api.read_status(status);
    addresses = {RegEntryCommand};
    values = {32'd2};
    offsets = {0};
    if (with_commit) begin
      addresses.push_back(RegSchedCommand);
      values.push_back(32'(SchedCommit));
      offsets.push_back(0);
    end
    first = clock.now() + 4;
    clock.wait_edge_before(first, what);
    if (with_commit) bus.write_timed(addresses, values, offsets, responses, accepted, answered);
    else
      fork
        bus.write_timed(addresses, values, offsets, responses, accepted, answered);
        read_timed(RegEntryStatus, status, read_answered);
      join
    write_cycle = first + answered[0] - 1;
    expect_resp(responses[0], 2'b00, {what, ", entry write"});

    if (with_commit) begin
      longint taken = first + answered[1] - 1 - CommitTakeLead;
      expect_resp(responses[1], 2'b00, what);
      api.read_result(code);
      if (code != RefuseNotValidated)
        tb_error($sformatf(
                 "%s: COMMIT taken in s + %0d gives SCHED_RESULT %0d, expected %0d",
                 what,
                 taken - write_cycle,
                 code,
                 RefuseNotValidated
                 ));
      alone_commit_gap = taken - write_cycle;
      alone_commits++;
    end else begin
      if (read_answered - 1 <= write_cycle)
        tb_error($sformatf(
                 "%s: read performed in s + %0d, not after the write",
                 what,
                 read_answered - 1 - write_cycle
                 ));
      if (status[0])
        tb_error($sformatf(
                 "%s: ENTRY_STATUS.BUSY reads 1 in s + %0d", what, read_answered - 1 - write_cycle
                 ));
      alone_read_gap = read_answered - 1 - write_cycle;
      alone_reads++;
    end
    sched.wait_entry_idle();
    api.expect_status({what, ", after it"}, 1, active, 0, 0, -1, -1, 0);
  endtask

  function string tally(int counts[int], string prefix);
    string text = "";
    string separator = "";
    int offsets[$];
    foreach (counts[offset]) begin
      int index = offsets.size();
      while (index > 0 && offsets[index-1] > offset) index--;
      offsets.insert(index, offset);
    end
    foreach (offsets[i]) begin
      string sign = offsets[i] < 0 ? "-" : "+";
      text = {
        text,
        separator,
        $sformatf(
            "%s %s %0d (%0d)",
            prefix,
            sign,
            offsets[i] < 0 ? -offsets[i] : offsets[i],
            counts[offsets[i]]
        )
      };
      separator = ", ";
    end
    if (text == "") text = "none";
    return text;
  endfunction

  task run_cycle_timing();
    // the probe entry names stream 0, whose row must read zero
    int streams[$] = '{0};
    int shadow;
    longint cycle;

    dispatch.setup(TimingCycleNs);

    // empty tables in both banks, so no entry read competes with the validator
    api.validate_expect(0, 1'b0, 0, "empty bank 0");
    sched.start(0, api.now_ns() + 2000.0);
    active = 0;
    clock.calibrate();
    clock.measure_delays();
    measure_read_latency();

    // step hold and held set
    foreach (HoldOffsets[i]) begin
      hold_trial(HoldOffsets[i], i / 2);
      clock.check_time("after a step hold trial");
    end

    // entry write window
    // the validation takes one cycle longer in one phase of the core cycle count modulo 4, so
    // each phase is timed and checked on its own
    prepare_shadow(shadow);
    for (int phase = 0; phase < ScrubPhases; phase++) begin
      find_validation_end(shadow, phase);
      for (int offset = -1; offset <= 1; offset++) busy_trial(shadow, phase, offset);
      for (int offset = 0; offset <= 1; offset++) window_commit_trial(shadow, phase, offset);
    end
    for (int repeat_index = 0; repeat_index < EntryAloneRepeats; repeat_index++) begin
      entry_alone_trial(1'b0);
      entry_alone_trial(1'b1);
    end
    clock.check_time("after the entry write trials");

    cycle = api.cycle_now() + 2;
    sched.stop(cycle_start(cycle) + 6000.0);
    dispatch.stop_feeds();
    dispatch.finish(streams);
    tests.check_link_errors();

    tests.results = $sformatf(
        {
          "with h the first cycle 64 ns before the commit point: TIME_SET_HI taken at once ",
          "(set time from w + %0d, commit STEPPED) %s, held %s; of the held sets the time ",
          "read in b + 10 before and b + 11 at the set time %s, taken from b + %0d; SCHED_STATUS ",
          "pending and active bank read %s; validation of the shadow bank from the VALIDATE ",
          "in phases 0 to 3 of the core cycle count modulo 4 %0d, %0d, %0d and %0d cycles, ",
          "SCHED_STATUS for the state of v - 1 to v + 1 (VALIDATING, then ENTRY_BUSY falls one ",
          "cycle later) %s; COMMIT during the entry write WRITE_PENDING or NOT_VALIDATED %s; ",
          "entry write alone, ",
          "ENTRY_STATUS read in s + %0d not busy %0d, COMMIT taken in s + %0d NOT_VALIDATED %0d; ",
          "synchronized time checked in %0d core cycles, accesses off their aim %0d"
        },
        SetDelayCycles,
        tally(
            refused_sets, "h"
        ),
        tally(
            held_sets, "h"
        ),
        tally(
            time_reads, "b"
        ),
        HeldSetCycles,
        tally(
            flip_reads, "b"
        ),
        validation_cycles[0],
        validation_cycles[1],
        validation_cycles[2],
        validation_cycles[3],
        tally(
            busy_reads, "v"
        ),
        tally(
            commit_outcomes, "v"
        ),
        alone_read_gap,
        alone_reads,
        alone_commit_gap,
        alone_commits,
        clock.time_checks,
        clock.placement_misses
    );
  endtask
endclass
