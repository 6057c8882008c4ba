localparam bit [31:0] IrqWriteRefusedBit = 32'(1 << IrqWriteRefused);
localparam int StatusSpan = 64;
// the next write is performed no earlier than s + 2, after the response of s
localparam int StatusWriteGap = 2;
localparam int StatusRecordStream = 4003;
localparam int StatusPresentStream = 4010;
localparam int StatusMissingStream = 4011;

typedef enum int {
  StatusStreamWrite,
  StatusStreamRead,
  StatusInsertNew,
  StatusInsertExists,
  StatusDeletePresent,
  StatusDeleteMissing,
  StatusLookupPresent,
  StatusLookupMissing,
  StatusBadOp,
  StatusWhileBusy,
  StatusLockedWrite,
  StatusBeRateLocked,
  StatusBeBurstLocked,
  StatusEntryLocked,
  StatusLengthLocked
} hg_status_kind_e;

// one write and the cycles that the specification allows for its status bits,
// as offsets from the cycle s in which the write is performed
typedef struct {
  hg_status_kind_e kind;
  string           name;
  bit [15:0]       address;
  bit [31:0]       value;
  bit [1:0]        response;
  bit              completes;
  int              code;
  int              stream;
  int              done_first;
  int              done_last;
  bit              refuses;
  int              refused_first;
  int              refused_last;
  bit              refused_at_done;
  int              probe_first;
  bit [15:0]       second_address;
  bit [31:0]       second_value;
  int              second_offset;
  bit [1:0]        second_response;
} hg_status_case_t;

typedef struct {
  longint    start;
  bit [1:0]  responses[$];
  bit [31:0] before_status;
  bit [31:0] before_result;
  bit [31:0] probe;
  bit        levels[$];
  int        rise;
  bit [31:0] after_status;
  bit [31:0] after_irq;
} hg_status_trial_t;

class hg_status_tests;
  hg_tests        tests;
  hg_env          env;
  hg_cycle_clock  clock;
  hg_rule_tests   rules;
  hg_stream_rec_t record;
  int             checks;
  int             trials;
  int             races;
  int             unplaced;
  string          summary;

  function new(hg_tests parent);
    tests = parent;
    env   = parent.env;
    clock = new(parent.env.bus);
    rules = new(parent);
    record = '{default: 0};
    record.valid = 1'b1;
    record.class_code = 2;
    record.port_mask = 9'h021;
    record.max_len = 1518;
  endfunction

  function hg_status_case_t table_case(hg_status_kind_e kind, string name, int op, int bank,
                                       int code, int stream, int done_first, int done_last);
    hg_status_case_t item;
    item.kind = kind;
    item.name = name;
    item.address = RegTblCommand;
    item.value = 32'(op) | 32'(bank << 8);
    item.response = 2'b00;
    item.completes = 1'b1;
    item.code = code;
    item.stream = stream;
    item.done_first = done_first;
    item.done_last = done_last;
    return item;
  endfunction

  function hg_status_case_t refusal_case(hg_status_kind_e kind, string name, bit [15:0] address,
                                         bit [31:0] value, int refused_first, int refused_last);
    hg_status_case_t item;
    item.kind = kind;
    item.name = name;
    item.address = address;
    item.value = value;
    item.response = 2'b10;
    item.refuses = 1'b1;
    item.refused_first = refused_first;
    item.refused_last = refused_last;
    item.probe_first = refused_first - 1;
    return item;
  endfunction

  static function string cycle_text(int offset);
    return offset < 0 ? $sformatf("s - %0d", -offset) : $sformatf("s + %0d", offset);
  endfunction

  function bit expects_ok(hg_status_case_t item);
    return item.completes && item.code == TblOk;
  endfunction

  task wait_table_idle(output bit [31:0] status);
    int polls = 0;
    do begin
      env.bus.read(RegTblStatus, status);
      polls++;
    end while (status[0] && polls < 10000);
    if (status[0]) tb_error("table command still busy");
  endtask

  function bit [31:0] record_control();
    return {
      7'h0, record.port_mask, 4'h0, record.pcp_rewrite, record.pcp, record.class_code[3:0], 3'h0,
      record.valid
    };
  endfunction

  task write_record_arguments();
    env.bus.write(RegTblStream, 32'(StatusRecordStream));
    env.bus.write(RegTblRecCtrl, record_control());
    env.bus.write(RegTblRecMaxLen, record.max_len);
    env.bus.write(RegTblRecWindowOpen, record.window_open);
    env.bus.write(RegTblRecWindowClose, record.window_close);
    env.bus.write(RegTblRecRcInterval, record.rc_interval);
    env.bus.write(RegTblRecRcJitter, record.rc_jitter);
  endtask

  // the code that the case is to replace: NOT_FOUND ahead of an OK, OK otherwise
  task preset_code(hg_status_case_t item);
    int code;
    int stream;
    if (expects_ok(item)) env.api.lookup_key(stream_mac(StatusMissingStream), 12'd1, code, stream);
    else env.api.lookup_key(stream_mac(StatusPresentStream), 12'd1, code, stream);
  endtask

  task setup(hg_status_case_t item);
    hg_stream_rec_t empty;
    int code;
    case (item.kind)
      StatusDeletePresent: begin
        env.api.insert_key(stream_mac(StatusMissingStream), 12'd1, StatusMissingStream, code);
        if (code != TblOk)
          tb_error($sformatf("%s: INSERT ahead of the trial: status %0d", item.name, code));
      end
      StatusStreamRead: env.api.read_stream(0, StatusRecordStream, empty, code);
      default: ;
    endcase
  endtask

  task write_arguments(hg_status_case_t item);
    case (item.kind)
      StatusStreamWrite, StatusLockedWrite: write_record_arguments();
      StatusWhileBusy: begin
        write_record_arguments();
        env.api.write_key_args(stream_mac(StatusMissingStream), 12'd1);
      end
      StatusStreamRead: env.bus.write(RegTblStream, 32'(StatusRecordStream));
      StatusInsertNew: begin
        env.api.write_key_args(stream_mac(StatusMissingStream), 12'd1);
        env.bus.write(RegTblStream, 32'(StatusMissingStream));
      end
      StatusInsertExists: begin
        env.api.write_key_args(stream_mac(StatusPresentStream), 12'd1);
        env.bus.write(RegTblStream, 32'(StatusMissingStream));
      end
      StatusDeletePresent, StatusDeleteMissing, StatusLookupMissing:
        env.api.write_key_args(stream_mac(StatusMissingStream), 12'd1);
      StatusLookupPresent: env.api.write_key_args(stream_mac(StatusPresentStream), 12'd1);
      StatusEntryLocked: begin
        env.bus.write(RegEntrySelect, 32'h0);
        env.bus.write(RegEntryOffset, 32'd1000);
        env.bus.write(RegEntryStream, 32'(StatusRecordStream));
      end
      default: ;
    endcase
  endtask

  task cleanup(hg_status_case_t item);
    int code;
    case (item.kind)
      StatusInsertNew: begin
        env.api.delete_key(stream_mac(StatusMissingStream), 12'd1, code);
        if (code != TblOk)
          tb_error($sformatf("%s: DELETE after the trial: status %0d", item.name, code));
      end
      StatusDeletePresent:
        env.model.keys.delete(hg_model::make_key(stream_mac(StatusMissingStream), 12'd1));
      StatusStreamWrite, StatusWhileBusy: env.model.streams[1][StatusRecordStream] = record;
      default: ;
    endcase
  endtask

  task preset_bit(hg_status_case_t item, bit [31:0] irq_bit);
    bit [1:0] resp;
    if (irq_bit == IrqTblDone) preset_code(item);
    else env.bus.write_order(reg_be_rate(0, 5), 32'h8000_0100, AddressWithData, resp);
    rules.expect_read(RegIrqStatus, irq_bit, "IRQ_STATUS set before the trial", irq_bit);
  endtask

  // the case's writes from s, a clear in s + clear_offset unless negative, a
  // read of probe_address in s + probe_offset unless the address is zero, and
  // irq_o from s - 4 to s + StatusSpan; rise is StatusSpan + 1 when it stays low
  task trial(hg_status_case_t item, bit [31:0] enable, bit preset, bit [15:0] probe_address,
             int probe_offset, int clear_offset, output hg_status_trial_t result);
    bit [15:0] addresses[$];
    bit [31:0] values[$];
    longint cycles[$];
    longint performed[$];
    string what = probe_address == 0 ? item.name
        : $sformatf("%s, probe in %s", item.name, cycle_text(probe_offset));
    trials++;
    setup(item);
    preset_code(item);
    env.bus.write(RegIrqStatus, 32'hffff_ffff);
    if (preset) preset_bit(item, enable);
    write_arguments(item);
    env.bus.write(RegIrqEnable, enable);
    env.bus.read(RegTblStatus, result.before_status);
    env.bus.read(RegTblResCtrl, result.before_result);

    result.start = clock.now() + 40;
    addresses = '{item.address};
    values = '{item.value};
    cycles = '{result.start};
    if (item.second_address != 0) begin
      addresses.push_back(item.second_address);
      values.push_back(item.second_value);
      cycles.push_back(result.start + item.second_offset);
    end
    if (clear_offset >= 0) begin
      addresses.push_back(RegIrqStatus);
      values.push_back(enable);
      cycles.push_back(result.start + clear_offset);
    end
    result.probe = '0;
    fork
      clock.write_at(addresses, values, cycles, what, result.responses, performed);
      if (probe_address != 0)
        clock.read_at(probe_address, result.start + probe_offset, what, result.probe);
      rules.sample_irq(result.start - 4, result.start + StatusSpan, result.levels);
    join
    wait_table_idle(result.after_status);
    env.bus.read(RegIrqStatus, result.after_irq);
    env.bus.write(RegIrqEnable, 32'h0);
    cleanup(item);

    result.rise = StatusSpan + 1;
    foreach (result.levels[i])
      if (result.levels[i]) begin
        result.rise = i - 4;
        break;
      end
    checks++;
    if (result.responses[0] != item.response)
      tb_error($sformatf("%s: response %0d, expected %0d", what, result.responses[0],
                         item.response));
    if (item.second_address != 0) begin
      checks++;
      if (result.responses[1] != item.second_response)
        tb_error($sformatf("%s: second write response %0d, expected %0d", what, result.responses[1],
                           item.second_response));
    end
  endtask

  // irq_o of a trial without a clear rises once, no earlier than s - 3
  function int traced_event(hg_status_trial_t result, bit expected, string what);
    bit seen = 1'b0;
    checks++;
    foreach (result.levels[i]) begin
      if (seen && !result.levels[i]) begin
        tb_error($sformatf("%s: irq_o fell in %s with no clear", what, cycle_text(i - 4)));
        break;
      end
      seen |= result.levels[i];
    end
    if (result.rise == -4) tb_error($sformatf("%s: irq_o already high in s - 4", what));
    if (expected && result.rise > StatusSpan)
      tb_error($sformatf("%s: irq_o still low in s + %0d", what, StatusSpan));
    if (!expected && result.rise <= StatusSpan)
      tb_error($sformatf("%s: irq_o high from %s, no bit expected", what, cycle_text(result.rise)));
    return result.rise - 2;
  endfunction

  function void check_table_probe(hg_status_case_t item, hg_status_trial_t result, int offset,
                                  int done_at, string what);
    bit done = item.completes && offset > done_at;
    bit busy = item.completes && offset >= 1 && offset <= done_at;
    bit [2:0] code = done ? 3'(item.code) : result.before_status[6:4];
    checks++;
    if (result.probe[0] != busy || result.probe[6:4] != code
        || (!done && result.probe[27:16] != result.before_status[27:16])
        || (done && item.stream >= 0 && result.probe[27:16] != 12'(item.stream)))
      tb_error($sformatf(
               "%s: TBL_STATUS 0x%08x, expected BUSY %0d CODE %0d%s, 0x%08x before, completion in s + %0d",
               what, result.probe, busy, code,
               done && item.stream < 0 ? ""
               : $sformatf(" STREAM %0d", done ? item.stream : result.before_status[27:16]),
               result.before_status, done_at));
  endfunction

  function void check_irq_probe(hg_status_case_t item, hg_status_trial_t result, bit [31:0] enable,
                                int offset, int traced, string what);
    bit [31:0] known = '0;
    bit [31:0] expected = '0;
    if (!item.completes || enable == IrqTblDone) known |= IrqTblDone;
    if (!item.refuses || enable == IrqWriteRefusedBit) known |= IrqWriteRefusedBit;
    if (item.completes && enable == IrqTblDone && offset > traced) expected |= IrqTblDone;
    if (item.refuses && enable == IrqWriteRefusedBit && offset > traced)
      expected |= IrqWriteRefusedBit;
    checks++;
    if ((result.probe & known) != expected)
      tb_error($sformatf("%s: IRQ_STATUS 0x%08x, expected 0x%08x under 0x%08x, irq_o from %s",
                         what, result.probe, expected, known, cycle_text(traced + 2)));
  endfunction

  function void check_after(hg_status_case_t item, hg_status_trial_t result, string what);
    bit [31:0] expected = '0;
    bit [2:0] code = item.completes ? 3'(item.code) : result.before_status[6:4];
    if (item.completes) expected |= IrqTblDone;
    if (item.refuses) expected |= IrqWriteRefusedBit;
    checks++;
    if ((result.after_irq & (IrqTblDone | IrqWriteRefusedBit)) != expected
        || result.after_status[6:4] != code)
      tb_error($sformatf(
               "%s: IRQ_STATUS 0x%08x and TBL_STATUS 0x%08x once idle, expected 0x%08x and CODE %0d",
               what, result.after_irq, result.after_status, expected, code));
  endfunction

  // clears one cycle before, in and one cycle after the cycle that sets the
  // bit, where the bus can place them behind the write
  task race(hg_status_case_t item, bit [31:0] irq_bit, int set_offset);
    for (int preset = 0; preset < 2; preset++) begin
      for (int clear_offset = set_offset - 1; clear_offset <= set_offset + 1; clear_offset++) begin
        hg_status_trial_t result;
        string what = $sformatf("%s, 0x%03x set in %s, %s beforehand, cleared in %s", item.name,
                                irq_bit, cycle_text(set_offset), preset ? "set" : "clear",
                                cycle_text(clear_offset));
        bit expected;
        if (clear_offset < StatusWriteGap || item.second_address != 0) begin
          unplaced++;
          continue;
        end
        trial(item, irq_bit, preset[0], 16'h0, 0, clear_offset, result);
        races++;
        expected = rules.status_in(StatusSpan * 4, preset[0], set_offset, clear_offset);
        checks++;
        if (((result.after_irq & irq_bit) != 0) != expected)
          tb_error($sformatf("%s: reads %0d, expected %0d", what, (result.after_irq & irq_bit) != 0,
                             expected));
        rules.check_levels(what, result.levels, -4, preset[0], set_offset, clear_offset, "s");
        checks++;
      end
    end
  endtask

  // first a trial without a probe for each bit, then probes from
  // probe_first to two cycles past the last event, then the clear races
  task run_case(hg_status_case_t item);
    bit [31:0] enables[$];
    int events[$];
    int last = 0;
    int done_at = -1;
    int refused_at = -1;
    if (item.completes) enables.push_back(IrqTblDone);
    if (item.refuses) enables.push_back(IrqWriteRefusedBit);
    if (enables.size() == 0) enables.push_back(IrqTblDone | IrqWriteRefusedBit);

    foreach (enables[i]) begin
      hg_status_trial_t result;
      bit expected = enables[i] != (IrqTblDone | IrqWriteRefusedBit);
      trial(item, enables[i], 1'b0, 16'h0, 0, -1, result);
      events.push_back(traced_event(result, expected, item.name));
      check_after(item, result, item.name);
      if (expected && events[i] > last) last = events[i];
    end
    if (item.completes) done_at = events[0];
    if (item.refuses) refused_at = events[item.completes ? 1 : 0];

    // allowed event cycles
    checks++;
    if (item.completes && (done_at < item.done_first || done_at > item.done_last))
      tb_error($sformatf("%s: TBL_DONE set in s + %0d, the specification allows s + %0d to s + %0d",
                         item.name, done_at, item.done_first, item.done_last));
    if (item.refuses && !(refused_at >= item.refused_first && refused_at <= item.refused_last)
        && !(item.refused_at_done && refused_at == done_at))
      tb_error($sformatf("%s: WRITE_REFUSED set in %s, the specification allows %s to %s%s",
                         item.name, cycle_text(refused_at), cycle_text(item.refused_first),
                         cycle_text(item.refused_last), item.refused_at_done
                         ? $sformatf(" or with the completion in s + %0d", done_at) : ""));

    foreach (enables[i]) begin
      for (int offset = item.probe_first; offset <= last + 2; offset++) begin
        bit [15:0] probes[$];
        probes = '{RegIrqStatus};
        if (i == 0 && item.address == RegTblCommand)
          probes = '{RegIrqStatus, RegTblStatus, RegStatus};
        if (i == 0 && item.kind == StatusStreamRead) probes.push_back(RegTblResCtrl);
        foreach (probes[p]) begin
          hg_status_trial_t result;
          string what = $sformatf("%s, read of 0x%04x in %s", item.name, probes[p],
                                  cycle_text(offset));
          bit expected = enables[i] != (IrqTblDone | IrqWriteRefusedBit);
          int traced;
          trial(item, enables[i], 1'b0, probes[p], offset, -1, result);
          traced = traced_event(result, expected, what);
          check_after(item, result, what);
          if (probes[p] == RegIrqStatus)
            check_irq_probe(item, result, enables[i], offset, traced, what);
          else if (probes[p] == RegTblStatus) check_table_probe(item, result, offset, traced, what);
          else if (probes[p] == RegStatus) begin
            bit busy = item.completes && offset >= 1 && offset <= traced;
            checks++;
            if (result.probe[3] != busy)
              tb_error($sformatf("%s: STATUS 0x%08x, expected TBL_BUSY %0d, completion in s + %0d",
                                 what, result.probe, busy, traced));
          end
          else begin
            bit [31:0] control = offset > traced ? record_control() : result.before_result;
            checks++;
            if (result.probe != control)
              tb_error($sformatf("%s: TBL_RES_CTRL 0x%08x, expected 0x%08x, completion in s + %0d",
                                 what, result.probe, control, traced));
          end
        end
      end
    end

    if (item.completes) race(item, IrqTblDone, done_at);
    if (item.refuses) race(item, IrqWriteRefusedBit, refused_at);

    summary = {summary, summary == "" ? "" : ", ", item.name};
    if (item.completes) summary = {summary, " done in ", cycle_text(done_at)};
    if (item.refuses) summary = {summary, " refused in ", cycle_text(refused_at)};
  endtask

  task start_schedule();
    bit [31:0] value;
    env.bus.write(RegSchedCommand, 32'(SchedValidate));
    for (int poll = 0; poll < 20000; poll++) begin
      env.bus.read(RegSchedStatus, value);
      if (!value[0]) break;
    end
    rules.expect_read(RegValidateResult, 32'h8000_0000, "VALIDATE_RESULT of bank 0", 32'h8000_010f);
    env.bus.write(RegControl, 32'h4);
    rules.expect_read(RegSchedResult, 32'(SchedResultStarted), "SCHED_RESULT after the start",
                      32'h0000_000f);
    rules.expect_read(RegSchedStatus, 32'h0000_0210, "SCHED_STATUS after the start", 32'h0000_0330);
  endtask

  task run_table_status_cycles();
    hg_status_case_t item;
    hg_stream_rec_t readback;
    int code;
    clock.measure_delays();
    env.api.insert_key(stream_mac(StatusPresentStream), 12'd1, StatusPresentStream, code);
    if (code != TblOk) tb_error($sformatf("INSERT of the present key: status %0d", code));

    // schedule stopped, both banks writable
    run_case(table_case(StatusStreamWrite, "STREAM_WRITE", TblStreamWrite, 1, TblOk, -1,
                        StreamWriteLast, StreamWriteLast));
    run_case(table_case(StatusStreamRead, "STREAM_READ", TblStreamRead, 1, TblOk, -1, 0,
                        StatusSpan - 4));
    run_case(table_case(StatusInsertNew, "INSERT of a new key", TblInsert, 0, TblOk, -1, 0,
                        StatusSpan - 4));
    run_case(table_case(StatusInsertExists, "INSERT of a present key", TblInsert, 0, TblExists, -1,
                        0, StatusSpan - 4));
    run_case(table_case(StatusDeletePresent, "DELETE of a present key", TblDelete, 0, TblOk, -1, 0,
                        StatusSpan - 4));
    run_case(table_case(StatusDeleteMissing, "DELETE of a missing key", TblDelete, 0, TblNotFound,
                        -1, 0, StatusSpan - 4));
    run_case(table_case(StatusLookupPresent, "LOOKUP of a present key", TblLookup, 0, TblOk,
                        StatusPresentStream, 0, StatusSpan - 4));
    run_case(table_case(StatusLookupMissing, "LOOKUP of a missing key", TblLookup, 0, TblNotFound,
                        -1, 0, StatusSpan - 4));
    for (int op = 5; op < 8; op++) begin
      item = table_case(StatusBadOp, $sformatf("TBL_COMMAND op %0d", op), op, 0, TblOk, -1, 0, 0);
      item.response = 2'b10;
      item.completes = 1'b0;
      run_case(item);
    end
    item = table_case(StatusWhileBusy, "LOOKUP in s + 2 of a STREAM_WRITE", TblStreamWrite, 1,
                      TblOk, -1, StreamWriteLast, StreamWriteLast);
    item.second_address = RegTblCommand;
    item.second_value = 32'(TblLookup);
    item.second_offset = StatusWriteGap;
    item.second_response = 2'b10;
    run_case(item);

    // schedule running on bank 0, bank 1 the shadow bank
    start_schedule();
    item = table_case(StatusLockedWrite, "STREAM_WRITE to the active bank", TblStreamWrite, 0,
                      TblLocked, StatusRecordStream, 0, StatusSpan - 4);
    item.refuses = 1'b1;
    item.refused_at_done = 1'b1;
    run_case(item);
    env.api.read_stream(0, StatusRecordStream, readback, code);
    checks++;
    if (code != TblOk || readback != env.model.streams[0][StatusRecordStream])
      tb_error($sformatf("stream %0d of bank 0 changed by refused writes: valid %0d class %0d",
                         StatusRecordStream, readback.valid, readback.class_code));
    run_case(table_case(StatusStreamWrite, "STREAM_WRITE to the shadow bank", TblStreamWrite, 1,
                        TblOk, -1, StreamWriteLast, StreamWriteLast));
    run_case(refusal_case(StatusBeRateLocked, "BE_RATE of the active bank", reg_be_rate(0, 4),
                          32'h8000_0100, 0, 0));
    run_case(refusal_case(StatusBeBurstLocked, "BE_BURST of the active bank", reg_be_burst(0, 4),
                          32'd5000, 0, 0));
    run_case(refusal_case(StatusEntryLocked, "entry write of the active bank", RegEntryCommand,
                          32'd2, -BlockTakeLead, 0));
    run_case(refusal_case(StatusLengthLocked, "TABLE_LENGTH of the active bank",
                          reg_table_length(0, 0), 32'd1, -BlockTakeLead, 0));
    rules.expect_read(reg_be_rate(0, 4), 32'h0, "BE_RATE after refused writes");
    rules.expect_read(reg_be_burst(0, 4), 32'h4000, "BE_BURST after refused writes");
    rules.expect_read(reg_be_rate(0, 5), 32'h0, "BE_RATE of port 5 after refused writes");
    rules.expect_read(reg_table_length(0, 0), 32'h0, "TABLE_LENGTH after refused writes");
    env.bus.write(RegControl, 32'h0);
    env.bus.write(RegIrqStatus, 32'hffff_ffff);

    tests.finish_and_check('{StatusRecordStream, StatusPresentStream, StatusMissingStream});
    tests.results = $sformatf(
        "%s; %0d trials, %0d clear races, %0d races the bus cannot place, %0d checks", summary,
        trials, races, unplaced, checks + rules.checks);
  endtask
endclass
