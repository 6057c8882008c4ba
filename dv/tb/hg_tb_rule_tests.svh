localparam bit [31:0] IrqTblDone = 32'h0000_0400;
localparam bit [31:0] IrqCorrected = 32'h0000_0010;

// bound on the cycles from a host frame's first beat to its ECC event
localparam int HostLimit = 4000;

// a counter row read during traffic, numbered as in the test's row list
typedef struct {
  int          row;
  bit          slow;
  realtime     at;
  hg_counter_t value;
} hg_snapshot_t;

class hg_rule_tests;
  hg_tests       tests;
  hg_env         env;
  hg_cycle_clock clock;
  int            checks;

  function new(hg_tests parent);
    tests = parent;
    env   = parent.env;
    clock = new(parent.env.bus);
  endfunction

  task run(string name);
    case (name)
      "irq_ecc_logs": run_irq_ecc_logs();
      "counter_snapshot": run_counter_snapshot();
      default: tb_error($sformatf("unknown rule test %s", name));
    endcase
  endtask

  task expect_read(bit [15:0] address, bit [31:0] expected, string what, bit [31:0] known = '1);
    bit [31:0] value;
    env.bus.read(address, value);
    checks++;
    if ((value & known) != (expected & known))
      tb_error($sformatf("%s (0x%04x): 0x%08x, expected 0x%08x under 0x%08x", what, address, value,
                         expected & known, known));
  endtask

  task wait_table_idle();
    bit [31:0] value;
    int polls = 0;
    do begin
      env.bus.read(RegTblStatus, value);
      polls++;
    end while (value[0] && polls < 10000);
  endtask

  // IRQ_STATUS bit in cycle c: the event of set_cycle and the clear of
  // clear_cycle act from the next cycle on, and the event wins a tie
  function bit status_in(longint cycle, bit preset, longint set_cycle, longint clear_cycle);
    bit value = preset;
    bit cleared = clear_cycle >= 0 && clear_cycle < cycle;
    if (cleared && clear_cycle < set_cycle) value = 1'b0;
    if (set_cycle < cycle) value = 1'b1;
    if (cleared && clear_cycle > set_cycle) value = 1'b0;
    return value;
  endfunction

  // irq_o in every cycle from first to last, sampled at the falling edge
  task sample_irq(longint first, longint last, output bit levels[$]);
    levels.delete();
    clock.wait_edge_before(first + 1, "irq_o sampling");
    for (longint cycle = first; cycle <= last; cycle++) begin
      if (cycle > first) @(negedge ctrl_vif.clk_core);
      levels.push_back(ctrl_vif.irq);
    end
  endtask

  // irq_o sampled from cycle first on must follow the bit one cycle later
  function void check_levels(string what, bit levels[$], longint first, bit preset,
                             longint set_cycle, longint clear_cycle, string origin);
    foreach (levels[i]) begin
      longint cycle = first + i;
      bit level = status_in(cycle - 1, preset, set_cycle, clear_cycle);
      checks++;
      if (levels[i] != level) begin
        string trace = "";
        foreach (levels[k]) trace = {trace, levels[k] ? "1" : "0"};
        tb_error($sformatf(
                 "%s: irq_o %0d in %s + %0d, expected %0d (%s beforehand, clear in %s + %0d, irq_o from %s + %0d: %s)",
                 what, levels[i], origin, cycle, level, preset ? "set" : "clear", origin,
                 clear_cycle, origin, first, trace));
        return;
      end
    end
  endfunction

  // TBL_DONE set beforehand by a LOOKUP
  task preset_bit(bit [31:0] irq_bit);
    int code;
    int stream;
    env.api.lookup_key(stream_mac(4003), 12'd1, code, stream);
    expect_read(RegIrqStatus, irq_bit, "IRQ_STATUS before the trial", irq_bit);
  endtask

  // A command written to address and performed in cycle s, a clear of
  // irq_bit performed in s + clear_offset and a read of IRQ_STATUS performed
  // in s + probe_offset, the last two left out when negative. irq_o is sampled
  // from s - 2 to s + span.
  task command_trial(bit [15:0] address, bit [31:0] command, bit [31:0] irq_bit, bit preset,
                     int clear_offset, int probe_offset, int span, output longint start,
                     output bit [31:0] probe, output bit [31:0] after, output bit levels[$]);
    bit [15:0] addresses[$];
    bit [31:0] values[$];
    longint cycles[$];
    bit [1:0] responses[$];
    longint performed[$];
    env.bus.write(RegIrqStatus, 32'hffff_ffff);
    if (preset) preset_bit(irq_bit);
    start = clock.now() + 30;
    addresses = '{address};
    values = '{command};
    cycles = '{start};
    if (clear_offset >= 0) begin
      addresses.push_back(RegIrqStatus);
      values.push_back(irq_bit);
      cycles.push_back(start + clear_offset);
    end
    probe = '0;
    fork
      clock.write_at(addresses, values, cycles, "command and IRQ_STATUS clear", responses,
                     performed);
      if (probe_offset >= 0)
        clock.read_at(RegIrqStatus, start + probe_offset, "IRQ_STATUS probe", probe);
      sample_irq(start - 2, start + span, levels);
    join
    wait_table_idle();
    env.bus.read(RegIrqStatus, after);
    foreach (responses[i])
      if (responses[i] != 2'b00) tb_error($sformatf("trial write %0d: response %0d", i, responses[i]));
  endtask

  task probe_trial(bit [15:0] address, bit [31:0] command, bit [31:0] irq_bit, int probe_offset,
                   output bit seen);
    longint start;
    bit [31:0] probe;
    bit [31:0] after;
    bit levels[$];
    command_trial(address, command, irq_bit, 1'b0, -1, probe_offset, 2, start, probe, after, levels);
    seen = (probe & irq_bit) != 0;
  endtask

  // The cycle in which the command sets the bit, the last one read clear,
  // found by halving from s + 1 to s + limit, and read again on both sides.
  task find_set_offset(bit [15:0] address, bit [31:0] command, bit [31:0] irq_bit, int limit,
                       output int set_offset);
    int low = 1;
    int high = limit;
    bit seen;
    set_offset = -1;
    probe_trial(address, command, irq_bit, high, seen);
    if (!seen) begin
      tb_error($sformatf("IRQ_STATUS bit 0x%08x never read set within s + %0d", irq_bit, limit));
      return;
    end
    while (low < high) begin
      int middle = (low + high) / 2;
      probe_trial(address, command, irq_bit, middle, seen);
      if (seen) high = middle;
      else low = middle + 1;
    end
    set_offset = high - 1;
    probe_trial(address, command, irq_bit, high, seen);
    if (!seen) tb_error($sformatf("IRQ_STATUS bit 0x%08x read clear in s + %0d on a second trial",
                                  irq_bit, high));
    if (high > 1) begin
      probe_trial(address, command, irq_bit, high - 1, seen);
      if (seen) tb_error($sformatf("IRQ_STATUS bit 0x%08x read set in s + %0d on a second trial",
                                   irq_bit, high - 1));
    end
  endtask

  // clears one cycle before, in and one cycle after the cycle that sets the
  // bit, with the bit clear and set beforehand, and irq_o with it alone enabled
  task race_trials(string what, bit [15:0] address, bit [31:0] command, bit [31:0] irq_bit,
                   int set_offset, output int trials);
    trials = 0;
    env.bus.write(RegIrqEnable, irq_bit);
    for (int preset = 0; preset < 2; preset++) begin
      for (int clear_offset = set_offset - 1; clear_offset <= set_offset + 1; clear_offset++) begin
        longint start;
        bit [31:0] probe;
        bit [31:0] after;
        bit levels[$];
        bit expected;
        command_trial(address, command, irq_bit, preset[0], clear_offset, -1, set_offset + 8,
                      start, probe, after, levels);
        trials++;
        expected = status_in(start + 1000, preset[0], start + set_offset, start + clear_offset);
        checks++;
        if (((after & irq_bit) != 0) != expected)
          tb_error($sformatf(
                   "%s: set in s + %0d, %s beforehand, cleared in s + %0d: reads %0d, expected %0d",
                   what, set_offset, preset ? "set" : "clear", clear_offset,
                   (after & irq_bit) != 0, expected));

        check_levels(what, levels, -2, preset[0], set_offset, clear_offset, "s");
      end
    end
    env.bus.write(RegIrqEnable, 32'h0);
  endtask

  task write_table_arguments(int stream);
    env.bus.write(RegTblStream, 32'(stream));
    env.bus.write(RegTblRecCtrl, 32'h0040_0021);
    env.bus.write(RegTblRecMaxLen, 32'd9216);
    env.bus.write(RegTblRecWindowOpen, 32'h0);
    env.bus.write(RegTblRecWindowClose, 32'h0);
    env.bus.write(RegTblRecRcInterval, 32'h0);
    env.bus.write(RegTblRecRcJitter, 32'h0);
  endtask

  // A STREAM_WRITE performed in s completes in s + 3, which is read here as
  // TBL_DONE set in s + 3 and read from s + 4 on, together with the fall of
  // TBL_STATUS.BUSY.
  task check_irq_races(output string summary);
    hg_stream_rec_t record = '{default: 0};
    bit [31:0] write_command = 32'(TblStreamWrite) | 32'(1 << 8);
    int table_offset;
    int table_trials;
    clock.measure_delays();
    write_table_arguments(4003);

    find_set_offset(RegTblCommand, write_command, IrqTblDone, 8, table_offset);
    checks++;
    if (table_offset != StreamWriteLast)
      tb_error($sformatf("TBL_DONE of a STREAM_WRITE performed in s set in s + %0d, expected s + %0d",
                         table_offset, StreamWriteLast));
    race_trials("TBL_DONE", RegTblCommand, write_command, IrqTblDone, table_offset, table_trials);
    record.valid = 1'b1;
    record.class_code = 2;
    record.port_mask = 9'h040;
    record.max_len = 9216;
    env.model.streams[1][4003] = record;

    env.bus.write(RegIrqStatus, 32'hffff_ffff);
    summary = $sformatf("TBL_DONE set in s + %0d, %0d clear races", table_offset, table_trials);
  endtask

  // ECC_INJECT with DOUBLE written on its own first, because it must not
  // change while an arm bit is set
  task arm(bit [31:0] value);
    env.bus.write(RegEccInject, value & 32'h100);
    env.bus.write(RegEccInject, value);
  endtask

  task wait_injected(bit [3:0] rams, string what);
    bit [31:0] value;
    int polls = 0;
    do begin
      env.bus.read(RegEccInject, value);
      polls++;
    end while ((value[3:0] & rams) != 0 && polls < 20000);
    if ((value[3:0] & rams) != 0) tb_error($sformatf("ECC_INJECT 0x%08x still armed %s", value, what));
  endtask

  task read_logs(output bit [31:0] words[4][4]);
    for (int ram = 0; ram < 4; ram++)
      for (int word = 0; word < 4; word++) env.bus.read(reg_ecc(ram, word), words[ram][word]);
  endtask

  function string log_text(bit [31:0] words[4][4], int ram);
    return $sformatf("counts %0d/%0d, first 0x%08x, last 0x%08x", words[ram][0], words[ram][1],
                     words[ram][2], words[ram][3]);
  endfunction

  // Two frames for the stalled host output, queued behind a 600-byte frame
  // that the host egress port holds, so both wait in the queue. One has a
  // single-bit and the other a double-bit error in its first beat, and the
  // single-bit injection also arms the queue links, so the link from the
  // first frame to the one behind it is corrected when the first frame leaves
  // the head. The output is then released and every error is found within a
  // few hundred ns.
  task ecc_round(bit single_first, output bit [31:0] words[4][4]);
    string order = single_first ? "correctable first" : "uncorrectable first";
    env.bus.write(RegIrqStatus, 32'hffff_ffff);
    env.host_monitor.ready_percent = 0;
    env.drivers[2].send(env.make_frame(stream_mac(310), 2, 600));
    #(3000000.0);
    for (int i = 0; i < 2; i++) begin
      bit double_bit = (i == 0) != single_first;
      if (double_bit) env.model.abort_allowed = 1'b1;
      arm(double_bit ? 32'h101 : 32'h009);
      env.drivers[2].send(env.make_frame(stream_mac(310), 2, 200 + 100 * i));
      wait_injected(4'h1, {"after a frame, ", order});
      while (!env.drivers_idle()) #(100000.0);
      #(3000000.0);
      env.model.abort_allowed = 1'b0;
      if (!double_bit) begin
        env.drivers[2].send(env.make_frame(stream_mac(310), 2, 100));
        wait_injected(4'h8, {"after a frame queued behind the corrected one, ", order});
        #(3000000.0);
      end
    end
    env.host_monitor.ready_percent = 100;
    env.drain(20000000.0);
    read_logs(words);

    checks++;
    if (words[0][0] != 1 || words[0][1] != 1 || words[0][2][31] != 1'b1
        || words[0][2][30] == single_first || words[0][3][31] != 1'b1
        || words[0][3][30] != single_first || words[0][2][17:0] == words[0][3][17:0]
        || words[0][2][25:18] == 0 || words[0][3][25:18] == 0)
      tb_error($sformatf("buffer data log, %s: %s, expected 1/1 with the %s error first", order,
                         log_text(words, 0), single_first ? "correctable" : "uncorrectable"));
    checks++;
    if (words[3][0] != 1 || words[3][1] != 0 || words[3][2][31:30] != 2'b10
        || words[3][2][17:13] != 5'd8 || words[3][3] != words[3][2] || words[3][2][25:18] == 0)
      tb_error($sformatf("queue link log, %s: %s, expected one corrected error of port 8", order,
                         log_text(words, 3)));
    for (int ram = 1; ram < 3; ram++) begin
      checks++;
      if (words[ram][0] != 0 || words[ram][1] != 0 || words[ram][2] != 0 || words[ram][3] != 0)
        tb_error($sformatf("cell link log %0d, %s: %s, expected empty", ram, order,
                           log_text(words, ram)));
    end
    expect_read(RegIrqStatus, 32'h0000_1091, {"IRQ_STATUS after the errors, ", order});
    expect_read(RegEccInject, 32'h0, {"ECC_INJECT arm bits after the errors, ", order}, 32'hf);
  endtask

  task wait_predicted(hg_frame frame);
    for (int polls = 0; polls < 100000; polls++) begin
      foreach (env.model.expects[i]) if (env.model.expects[i].frame == frame) return;
      #(10000.0);
    end
    tb_error($sformatf("%s was never predicted", frame.describe()));
  endtask

  // A 1,500-byte frame with a single-bit error and a 200-byte frame with a
  // double-bit error in their first beats, into all nine ports. The second
  // injection is armed only once the first frame is stored, because the
  // next write of the RAM would otherwise be a later beat of that frame.
  // The nine copies of each frame are queued together, so their reads of the
  // beat fall close together. Each error is counted nine times, and every
  // port reads the first frame before the second.
  task ecc_multicast_round(output bit [31:0] words[4][4]);
    hg_frame corrected = env.make_frame(stream_mac(312), 2, 1500);
    hg_frame aborted = env.make_frame(stream_mac(312), 2, 200);
    env.bus.write(RegEccClear, 32'hf);
    env.bus.write(RegIrqStatus, 32'hffff_ffff);
    arm(32'h001);
    env.drivers[2].send(corrected);
    wait_injected(4'h1, "after the first beat of a multicast frame");
    wait_predicted(corrected);
    #(1000000.0);
    arm(32'h101);
    env.model.abort_allowed = 1'b1;
    env.drivers[2].send(aborted);
    wait_injected(4'h1, "after the first beat of the second multicast frame");
    wait_predicted(aborted);
    env.model.abort_allowed = 1'b0;
    env.drain(50000000.0);
    foreach (env.model.expects[i]) begin
      hg_expect outcome = env.model.expects[i];
      checks++;
      if (outcome.frame == corrected && (outcome.delivered != 9'h1ff || outcome.aborted != 0))
        tb_error($sformatf("corrected multicast frame delivered on 0x%03x, ended early on 0x%03x",
                           outcome.delivered, outcome.aborted));
      if (outcome.frame == aborted && outcome.aborted != 9'h1ff)
        tb_error($sformatf("multicast frame with a double-bit error ended early on 0x%03x",
                           outcome.aborted));
    end
    read_logs(words);
    checks++;
    if (words[0][0] != 9 || words[0][1] != 9 || words[0][2][31:30] != 2'b10
        || words[0][3][31:30] != 2'b11 || words[0][2][17:0] == words[0][3][17:0])
      tb_error($sformatf("buffer data log after two multicast frames: %s, expected 9/9 with the correctable error first",
                         log_text(words, 0)));
    for (int ram = 1; ram < 4; ram++) begin
      checks++;
      if (words[ram][0] != 0 || words[ram][1] != 0 || words[ram][2] != 0 || words[ram][3] != 0)
        tb_error($sformatf("ECC log %0d after two multicast frames: %s, expected empty", ram,
                           log_text(words, ram)));
    end
    expect_read(RegIrqStatus, 32'h0000_1011, "IRQ_STATUS after two multicast frames");
    env.bus.write(RegEccClear, 32'h1);
    env.bus.write(RegIrqStatus, 32'hffff_ffff);
  endtask

  task expect_logs(bit [31:0] expected[4][4], string when);
    bit [31:0] words[4][4];
    read_logs(words);
    for (int ram = 0; ram < 4; ram++) begin
      checks++;
      if (words[ram][0] != expected[ram][0] || words[ram][1] != expected[ram][1]
          || words[ram][2] != expected[ram][2] || words[ram][3] != expected[ram][3])
        tb_error($sformatf("ECC log %0d %s: %s, expected %s", ram, when, log_text(words, ram),
                           log_text(expected, ram)));
    end
  endtask

  // ECC_CLEAR clears the logs of the RAMs it names, and nothing else
  task check_ecc_clears(bit [31:0] words[4][4]);
    bit [31:0] expected[4][4] = words;
    env.bus.write(RegEccClear, 32'h0);
    expect_logs(expected, "after an ECC_CLEAR write of zero");
    env.bus.write(RegEccClear, 32'h8);
    expected[3] = '{0, 0, 0, 0};
    expect_logs(expected, "after a clear of the queue links");
    expect_read(RegIrqStatus, 32'h0000_1091, "IRQ_STATUS after a clear of the queue link log");
    env.bus.write(RegEccClear, 32'h1);
    expected[0] = '{0, 0, 0, 0};
    expect_logs(expected, "after a clear of the buffer data");
    expect_read(RegIrqStatus, 32'h0000_1091, "IRQ_STATUS after a clear of the buffer data log");
    env.bus.write(RegIrqStatus, 32'h0000_1091);
    expect_read(RegIrqStatus, 32'h0, "IRQ_STATUS after its clear");
  endtask

  // the cycle of the first beat handshake of the next host input frame
  task watch_host_start(output longint cycle);
    forever begin
      @(negedge ctrl_vif.clk_core);
      #1;
      if (host_in_vif.tvalid && host_in_vif.tready) begin
        cycle = clock.now();
        return;
      end
    end
  endtask

  // A host frame to the host output with a single-bit error in its first
  // beat, f being the cycle of that beat. A write of value to address is
  // performed in f + write_offset and ECC_CORR_COUNT read in f + probe_offset,
  // each left out when negative. With keep_status IRQ_STATUS is not cleared
  // first. irq_o is sampled from f + irq_from to f + irq_to.
  task host_trial(bit [15:0] address, bit [31:0] value, int write_offset, int probe_offset,
                  bit keep_status, int irq_from, int irq_to, output bit [31:0] probe,
                  output bit [31:0] words[4], output bit [31:0] status, output bit levels[$]);
    env.bus.write(RegEccClear, 32'h1);
    if (!keep_status) env.bus.write(RegIrqStatus, 32'hffff_ffff);
    arm(32'h001);
    probe = '0;
    levels.delete();
    fork
      begin
        longint first;
        bit [15:0] addresses[$] = '{address};
        bit [31:0] values[$] = '{value};
        longint cycles[$];
        bit [1:0] responses[$];
        longint performed[$];
        watch_host_start(first);
        cycles = '{first + write_offset};
        fork
          if (write_offset >= 0)
            clock.write_at(addresses, values, cycles, "write against the error", responses,
                           performed);
          if (probe_offset >= 0)
            clock.read_at(reg_ecc(0, 0), first + probe_offset, "ECC_CORR_COUNT probe", probe);
          if (irq_to > irq_from) sample_irq(first + irq_from, first + irq_to, levels);
        join
      end
      env.host_driver.send(env.make_frame(stream_mac(311), HostPort, 200));
    join
    env.drain(20000000.0, 500000.0);
    for (int word = 0; word < 4; word++) env.bus.read(reg_ecc(0, word), words[word]);
    env.bus.read(RegIrqStatus, status);
  endtask

  // The cycle from a host frame's first beat to its ECC event is not fixed,
  // so a trial passes when some u from 1 to HostLimit fits all it shows, u
  // being the cycle f + u in which a read first sees the error. The log and
  // ECC_CORR change in that cycle, the bit counts as set in f + u - 1, and a
  // clear of the log performed before f + u leaves the error logged.
  function void fitting_latencies(bit log_clear, int clear_offset, bit preset, int probe_offset,
                                  bit [31:0] probe, bit [31:0] words[4], bit [31:0] status,
                                  bit levels[$], int irq_from, output int fits[$]);
    int status_clear = log_clear ? -1 : clear_offset;
    fits.delete();
    for (int u = 1; u <= HostLimit; u++) begin
      bit fit = 1'b1;
      bit logged = !log_clear || clear_offset < 0 || clear_offset < u;
      if (probe_offset >= 0 && (probe != 0) != (probe_offset >= u)) fit = 1'b0;
      if ((words[0] != 0) != logged) fit = 1'b0;
      if (((status & IrqCorrected) != 0) != status_in(HostLimit + 1000, preset, u - 1, status_clear))
        fit = 1'b0;
      foreach (levels[i])
        if (fit && levels[i] != status_in(irq_from + i - 1, preset, u - 1, status_clear)) fit = 1'b0;
      if (fit) fits.push_back(u);
    end
  endfunction

  function int smallest(int values[$]);
    int result = values[0];
    foreach (values[i]) if (values[i] < result) result = values[i];
    return result;
  endfunction

  function int largest(int values[$]);
    int result = values[0];
    foreach (values[i]) if (values[i] > result) result = values[i];
    return result;
  endfunction

  // One of the latencies seen so far and a wanted relation, both picked at
  // random. The latency can change with the order of the trials, and a
  // fixed choice could then keep missing it.
  function int pick_offset(int latencies[$], int wanted[$], int shift);
    int latency = latencies[$urandom_range(latencies.size() - 1)];
    int relation = wanted[$urandom_range(wanted.size() - 1)];
    return latency + relation - shift;
  endfunction

  function string trial_text(bit [31:0] words[4], bit [31:0] status, bit levels[$], int irq_from);
    string trace = "";
    foreach (levels[i]) trace = {trace, levels[i] ? "1" : "0"};
    return $sformatf("counts %0d/%0d, first 0x%08x, last 0x%08x, IRQ_STATUS 0x%08x, irq_o from f + %0d: %s",
                     words[0], words[1], words[2], words[3], status, irq_from, trace);
  endfunction

  // Trials of one kind, each aimed with the latencies seen so far, until
  // every wanted relation has been met. Kind 0 reads ECC_CORR_COUNT in f + t
  // (relation t - u), kind 1 clears the log in f + t (t - u), and kinds 2
  // and 3 clear ECC_CORR in f + t, with the bit clear or set beforehand
  // (t - u + 1). The irq clears also read ECC_CORR_COUNT in f + t, which
  // tells a clear that meets the event from one after it.
  task host_kind(int kind, int wanted[$], ref int latencies[$], output int trials);
    string names[4] = '{"ECC_CORR_COUNT read", "ECC_CLEAR", "ECC_CORR clear, bit clear before",
                        "ECC_CORR clear, bit set before"};
    bit preset = kind == 3;
    int shift = kind >= 2 ? 1 : 0;
    int limit = 6 * wanted.size();
    trials = 0;
    while (wanted.size() > 0 && trials < limit) begin
      int offset = pick_offset(latencies, wanted, shift);
      int span = largest(latencies) + 40;
      int irq_from = 1;
      bit [31:0] probe;
      bit [31:0] words[4];
      bit [31:0] status;
      bit levels[$];
      int fits[$];
      bit [15:0] address = kind == 1 ? RegEccClear : RegIrqStatus;
      bit [31:0] value = kind == 1 ? 32'h1 : IrqCorrected;
      int probe_offset = kind == 1 ? -1 : offset;
      int write_offset = kind == 0 ? -1 : offset;
      int low;
      int high;
      int met = HostLimit;

      if (preset) host_trial(RegEccClear, 32'h1, -1, -1, 1'b0, 0, 0, probe, words, status, levels);
      host_trial(address, value, write_offset, probe_offset, preset, irq_from, span, probe, words,
                 status, levels);
      trials++;
      checks++;
      if (words[0] != 0 && (words[0] != 1 || words[1] != 0 || words[2][31:30] != 2'b10
                            || words[3] != words[2] || words[2][25:18] == 0))
        tb_error($sformatf("%s in f + %0d: %s, expected one corrected error or an empty log",
                           names[kind], offset, trial_text(words, status, levels, irq_from)));
      checks++;
      if ((status & ~IrqCorrected) != 32'h0000_1000)
        tb_error($sformatf("%s in f + %0d: IRQ_STATUS 0x%08x, expected INJECT_DONE and at most ECC_CORR",
                           names[kind], offset, status));

      fitting_latencies(kind == 1, write_offset, preset, probe_offset, probe, words, status, levels,
                        irq_from, fits);
      checks++;
      if (fits.size() == 0) begin
        tb_error($sformatf("%s in f + %0d%s: %s, which fits no cycle of the error", names[kind],
                           offset, probe_offset >= 0 ? $sformatf(", ECC_CORR_COUNT %0d", probe) : "",
                           trial_text(words, status, levels, irq_from)));
        continue;
      end
      if (fits.size() == 1) latencies.push_back(fits[0]);

      // the relation met, or the clear after the set when only that is known
      low = offset - largest(fits) + shift;
      high = offset - smallest(fits) + shift;
      if (low == high) met = low;
      else if (kind == 3 && low >= 1) met = 1;
      foreach (wanted[i])
        if (wanted[i] == met) begin
          wanted.delete(i);
          break;
        end
    end
    if (wanted.size() > 0) begin
      string missing = "";
      foreach (wanted[i]) missing = {missing, $sformatf(" %0d", wanted[i])};
      tb_error($sformatf("%s: placed at%s against the error in none of %0d trials", names[kind],
                         missing, trials));
    end
  endtask

  // The first trial finds the error within f + HostLimit. Reads are then
  // placed in the cycle before and the cycle of u, clears of the log in
  // f + u - 3 to f + u, and clears of ECC_CORR one cycle before, in and one
  // cycle after the cycle that sets it.
  task check_host_races(output string summary);
    bit [31:0] probe;
    bit [31:0] words[4];
    bit [31:0] status;
    bit levels[$];
    int fits[$];
    int latencies[$];
    int counts[int];
    int trials[4];
    int total = 1;
    string seen = "";
    env.api.add_stream(stream_mac(311), 12'd1, 311, 0, 9'h100);
    clock.measure_delays();
    env.bus.write(RegIrqEnable, IrqCorrected);

    host_trial(RegEccClear, 32'h1, -1, HostLimit, 1'b0, 1, HostLimit, probe, words, status, levels);
    fitting_latencies(1'b0, -1, 1'b0, HostLimit, probe, words, status, levels, 1, fits);
    checks++;
    if (probe != 1 || fits.size() != 1) begin
      tb_error($sformatf("ECC_CORR_COUNT %0d in f + %0d of a corrected host frame, %0d cycles fit",
                         probe, HostLimit, fits.size()));
      env.bus.write(RegIrqEnable, 32'h0);
      return;
    end
    latencies.push_back(fits[0]);

    host_kind(0, '{-1, 0}, latencies, trials[0]);
    host_kind(1, '{-3, -2, -1, 0}, latencies, trials[1]);
    host_kind(2, '{-1, 0, 1}, latencies, trials[2]);
    host_kind(3, '{-1, 0, 1}, latencies, trials[3]);

    env.bus.write(RegIrqEnable, 32'h0);
    env.bus.write(RegEccClear, 32'h1);
    env.bus.write(RegIrqStatus, 32'hffff_ffff);
    foreach (latencies[i]) counts[latencies[i]]++;
    foreach (counts[u]) seen = {seen, seen == "" ? "" : ", ", $sformatf("f + %0d in %0d", u, counts[u])};
    foreach (trials[i]) total += trials[i];
    summary = $sformatf("host frame error first read in %s trials, %0d host trials", seen, total);
  endtask

  task run_irq_ecc_logs();
    string races;
    string clears;
    bit [31:0] first_round[4][4];
    bit [31:0] second_round[4][4];
    bit [31:0] multicast[4][4];
    bit [31:0] cleared[4][4] = '{default: '{default: 0}};

    check_irq_races(races);

    env.api.add_stream(stream_mac(310), 12'd1, 310, 0, 9'h100);
    env.bus.write(RegIrqEnable, 32'h0000_1091);
    ecc_round(1'b1, first_round);
    checks++;
    if (!env.ctrl_irq()) tb_error("irq_o low with the ECC bits enabled and set");
    check_ecc_clears(first_round);
    ecc_round(1'b0, second_round);
    env.bus.write(RegEccClear, 32'hf);
    expect_logs(cleared, "after a clear of every RAM");
    env.bus.write(RegIrqStatus, 32'hffff_ffff);
    env.bus.write(RegIrqEnable, 32'h0);
    env.api.add_stream(stream_mac(312), 12'd1, 312, 3, 9'h1ff);
    ecc_multicast_round(multicast);
    check_host_races(clears);

    tests.finish_and_check('{310, 311, 312, 4003});
    tests.results = $sformatf(
        "%s; %s; buffer data first 0x%08x last 0x%08x, then first 0x%08x last 0x%08x, multicast first 0x%08x last 0x%08x, queue links 0x%08x and 0x%08x, %0d checks",
        races, clears, first_round[0][2], first_round[0][3], second_round[0][2], second_round[0][3],
        multicast[0][2], multicast[0][3], first_round[3][2], second_round[3][2], checks);
  endtask

  // snapshot instant: the cycle in which the CNT_SELECT write is performed
  task take_snapshot(int row, hg_load_e block, int row_number, bit slow, output hg_snapshot_t shot);
    bit [15:0] addresses[6] = '{RegCntFramesLo, RegCntFramesHi, RegCntBytesLo, RegCntBytesHi,
                                RegCntDropsLo, RegCntDropsHi};
    bit [31:0] words[6];
    int order[$] = '{0, 1, 2, 3, 4, 5};
    env.bus.write(RegCntSelect, 32'(row_number) | 32'(int'(block) << 16));
    shot.row = row;
    shot.slow = slow;
    shot.at = env.bus.last_response_time - env.model.core_period;
    if (slow) order.shuffle();
    foreach (order[i]) begin
      if (slow) #(real'(200000 + $urandom_range(200000)));
      env.bus.read(addresses[order[i]], words[order[i]]);
    end
    shot.value.frames = {words[1], words[0]};
    shot.value.bytes = {words[3], words[2]};
    shot.value.drops = {words[5], words[4]};
  endtask

  // frames of a list whose last byte was sent by the given time
  function int ended_by(realtime ends[$], realtime at);
    int count = 0;
    foreach (ends[i]) if (ends[i] <= at) count++;
    return count;
  endfunction

  // Port 0 sends an RC0 stream at line rate against an interval of 100 ns,
  // so its frames are forwarded and policed in turn, while the other ports
  // load the counter blocks at line rate. Four rows, loaded below carries,
  // are read again and again, one group of four in eight with its six words
  // spread over about 2 us in random order. Every read must be one copy: bytes of 60 per frame,
  // frames and drops of one prefix of port 0's frames, and that prefix
  // between the frames that had ended 2 us before the select and those that
  // had ended 200 ns after it.
  task run_counter_snapshot();
    int frame_count = 3000;
    int length = 60;
    longint unsigned carry = 64'h1_0000_0000;
    hg_load_e blocks[4] = '{LoadStream, LoadIngress, LoadIngress, LoadEgress};
    int row_numbers[4] = '{430, ReasonForwarded, ReasonRcPoliced, EgressKinds + KindSent};
    string names[4] = '{"stream 430", "FORWARDED of port 0", "RC_POLICED of port 0", "SENT of port 1"};
    hg_counter_t presets[4];
    hg_counter_t previous[4];
    hg_snapshot_t shots[$];
    hg_frame sent[$];
    realtime ends[$];
    realtime forwarded_ends[$];
    realtime policed_ends[$];
    realtime sent_ends[$];
    bit forwarded[$];
    int accepted_prefix[$];
    int carried[4];
    int row_shots[4];
    int slow_shots = 0;
    int failures = 0;
    realtime slack_before = 2000000.0;
    realtime slack_after = 200000.0;

    presets[0] = '{frames: carry - 700, bytes: carry - length * 400 - 17, drops: carry - 900};
    presets[1] = '{frames: carry - 500, bytes: carry - length * 900 - 5, drops: 0};
    presets[2] = '{frames: carry - 1000, bytes: carry - length * 300 - 9, drops: 0};
    presets[3] = '{frames: 3 * carry - 600, bytes: 5 * carry - length * 1100 - 1, drops: 0};

    env.api.add_stream(stream_mac(30), 12'd1, 430, ClassRc0, 9'h002, 1'b0, 3'd0, 100, 0);
    for (int port = 2; port < 8; port++)
      env.api.add_stream(stream_mac(100 + port), 12'd1, 100 + port, 0, 9'(1 << port));
    foreach (row_numbers[i]) env.api.load_counter(blocks[i], row_numbers[i], presets[i]);
    previous = presets;
    env.keep_captures = 1'b1;

    for (int i = 0; i < frame_count; i++) begin
      hg_frame frame = env.make_frame(stream_mac(30), 0, length);
      sent.push_back(frame);
      env.drivers[0].send(frame);
      for (int port = 2; port < 8; port++)
        env.drivers[port].send(env.make_frame(stream_mac(100 + port), port, length));
    end
    while (!env.drivers_idle() || shots.size() < 8) begin
      hg_snapshot_t shot;
      int row = shots.size() % 4;
      bit slow = shots.size() % 32 >= 28;
      take_snapshot(row, blocks[row], row_numbers[row], slow, shot);
      shots.push_back(shot);
      if (slow) slow_shots++;
    end
    env.drain(20000000.0);
    tests.finish_and_check('{430, 102, 103, 104, 105, 106, 107});

    // the outcome and end of every frame of port 0, in arrival order
    foreach (sent[i]) begin
      realtime end_time = sent[i].start_time + real'(8 + length + 4) * 800.0;
      bit accepted = 1'b0;
      foreach (env.model.expects[j])
        if (env.model.expects[j].frame == sent[i])
          accepted = env.model.expects[j].final_reason == ReasonForwarded;
      ends.push_back(end_time);
      forwarded.push_back(accepted);
      accepted_prefix.push_back((i == 0 ? 0 : accepted_prefix[i-1]) + int'(accepted));
      if (accepted) forwarded_ends.push_back(end_time);
      else policed_ends.push_back(end_time);
    end
    foreach (env.captures[i])
      if (env.captures[i].egress == 1)
        sent_ends.push_back(env.captures[i].start_time + real'(8 + length + 4) * 800.0);

    foreach (shots[i]) begin
      hg_snapshot_t shot = shots[i];
      hg_counter_t base = presets[shot.row];
      longint unsigned frames = shot.value.frames - base.frames;
      longint unsigned bytes = shot.value.bytes - base.bytes;
      longint unsigned drops = shot.value.drops - base.drops;
      realtime lowest = shot.at - slack_before;
      realtime highest = shot.at + slack_after;
      int low = 0;
      int high = 0;
      string problem = "";

      if (bytes != frames * length) problem = "bytes are not 60 per frame";
      if (shot.row != 0 && drops != 0) problem = "drops on an ingress or egress row";
      if (shot.value.frames < previous[shot.row].frames) problem = "frames went back";
      case (shot.row)
        0: begin
          longint unsigned events = frames + drops;
          low = ended_by(ends, lowest);
          high = ended_by(ends, highest);
          if (events > longint'(sent.size())) problem = "more events than frames";
          else if (events > 0 && longint'(accepted_prefix[events-1]) != frames)
            problem = "frames and drops of different instants";
          else if (events < longint'(low) || events > longint'(high))
            problem = "events outside the frames ended around the select";
        end
        1: begin
          low = ended_by(forwarded_ends, lowest);
          high = ended_by(forwarded_ends, highest);
        end
        2: begin
          low = ended_by(policed_ends, lowest);
          high = ended_by(policed_ends, highest);
        end
        default: begin
          low = ended_by(sent_ends, lowest);
          high = ended_by(sent_ends, highest);
        end
      endcase
      if (shot.row != 0 && problem == "" && (frames < longint'(low) || frames > longint'(high)))
        problem = "frames outside those ended around the select";
      checks++;
      if (problem != "") begin
        failures++;
        tb_error($sformatf(
                 "%s read %s at %.1f ns: 0x%016x/0x%016x/0x%016x frames/bytes/drops, %0d to %0d expected, %s",
                 names[shot.row], shot.slow ? "slowly" : "at once", shot.at / 1000.0,
                 shot.value.frames, shot.value.bytes, shot.value.drops, low, high, problem));
      end
      if (shot.value.frames[63:32] != base.frames[63:32] || shot.value.bytes[63:32] != base.bytes[63:32]
          || (shot.row == 0 && shot.value.drops[63:32] != base.drops[63:32]))
        carried[shot.row]++;
      row_shots[shot.row]++;
      previous[shot.row] = shot.value;
    end
    foreach (carried[row])
      if (carried[row] == 0 || carried[row] == row_shots[row])
        tb_error($sformatf("%s: %0d of the reads after a carry, expected reads on both sides",
                           names[row], carried[row]));
    tests.results = $sformatf(
        "%0d snapshots (%0d read slowly), %0d inconsistent, reads after a carry per row %0d %0d %0d %0d, port 0 forwarded %0d of %0d",
        shots.size(), slow_shots, failures, carried[0], carried[1], carried[2], carried[3],
        forwarded_ends.size(), sent.size());
  endtask
endclass
