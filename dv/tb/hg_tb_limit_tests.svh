typedef enum int {
  AccessReadWrite,
  AccessReadOnly,
  AccessOther
} hg_access_e;

typedef struct {
  bit [15:0]          address;
  string              name;
  hg_access_e access;
  bit [31:0]          reset;
  bit [31:0]          known;
  bit [31:0]          fields;
  bit [31:0]          pattern;
} hg_register_t;

class hg_limit_tests;
  hg_tests      tests;
  hg_env        env;
  hg_register_t registers[$];
  int           checks;

  function new(hg_tests parent);
    tests = parent;
    env   = parent.env;
  endfunction

  task run(string name);
    case (name)
      "register_access": run_register_access();
      "admission_limits": run_admission_limits();
      default: tb_error($sformatf("unknown limit test %s", name));
    endcase
  endtask

  function void add(bit [15:0] address, string name, hg_access_e access, bit [31:0] reset,
                    bit [31:0] fields = '1, bit [31:0] known = '1, bit [31:0] pattern = '1);
    registers.push_back('{address, name, access, reset, known, fields, pattern});
  endfunction

  // the main map, the schedule block and the synchronization block
  function void build_map();
    add(RegId, "ID", AccessReadOnly, IdValue);
    add(RegStatus, "STATUS", AccessReadOnly, 32'h1, '1, 32'hffff_fff9);
    add(RegControl, "CONTROL", AccessOther, 32'h0);
    add(RegFreeCellsMin, "FREE_CELLS_MIN", AccessOther, 32'h2000);
    add(RegIrqStatus, "IRQ_STATUS", AccessOther, 32'h0);
    add(RegIrqEnable, "IRQ_ENABLE", AccessReadWrite, 32'h0, 32'h0001_ffff);
    add(RegFreeCells, "FREE_CELLS", AccessReadOnly, 32'h2000);
    add(RegLostCells, "LOST_CELLS", AccessReadOnly, 32'h0);
    // the longest cycle length that the specification allows, with every unlisted bit set
    add(RegCycleLen, "CYCLE_LEN", AccessReadWrite, 32'h000f_4240, 32'h3fff_ffff, '1,
        32'hc000_0000 | 32'd1_000_000_000);
    add(RegIncrementFrac, "INCREMENT_FRAC", AccessReadWrite, 32'hbd37_a6f5);
    add(RegIncrementNs, "INCREMENT_NS", AccessOther, 32'h1);
    add(RegTimeSetLo, "TIME_SET_LO", AccessReadWrite, 32'h0);
    add(RegTimeSetHi, "TIME_SET_HI", AccessOther, 32'h0);
    add(RegTimeNsLo, "TIME_NS_LO", AccessReadOnly, 32'h0, '1, 32'h0);
    add(RegTimeNsHi, "TIME_NS_HI", AccessReadOnly, 32'h0);
    add(RegTimeFrac, "TIME_FRAC", AccessReadOnly, 32'h0, '1, 32'h0);
    add(RegTimeCycleNum, "TIME_CYCLE_NUM", AccessReadOnly, 32'h0);
    add(RegTimeCycleNs, "TIME_CYCLE_NS", AccessReadOnly, 32'h0, '1, 32'h0);
    add(RegTimeContLo, "TIME_CONT_LO", AccessReadOnly, 32'h0, '1, 32'h0);
    add(RegTimeContHi, "TIME_CONT_HI", AccessReadOnly, 32'h0);
    add(RegEccInject, "ECC_INJECT", AccessOther, 32'h0);
    add(RegEccClear, "ECC_CLEAR", AccessOther, 32'h0);
    for (int port = 0; port < AllPorts; port++) begin
      add(reg_default_vid(port), $sformatf("DEFAULT_VID %0d", port), AccessReadWrite, 32'h1,
          32'h0000_0fff);
      add(reg_drr_quantum(port), $sformatf("DRR_QUANTUM %0d", port), AccessReadWrite,
          32'h05ee_05ee);
      add(reg_arrival_lo(port), $sformatf("ARRIVAL_LO %0d", port), AccessReadOnly, 32'h0);
      add(reg_arrival_lo(port) + 4, $sformatf("ARRIVAL_HI %0d", port), AccessReadOnly, 32'h0);
    end
    for (int bank = 0; bank < 2; bank++) begin
      for (int port = 0; port < AllPorts; port++) begin
        add(reg_be_rate(bank, port), $sformatf("BE_RATE %0d/%0d", bank, port), AccessReadWrite,
            32'h0, 32'h80ff_ffff);
        add(reg_be_burst(bank, port), $sformatf("BE_BURST %0d/%0d", bank, port), AccessReadWrite,
            32'h4000, 32'h00ff_ffff);
      end
    end
    // the reserved field keeps its reset value, because the reservations must fit the buffer
    for (int port = 0; port < AllPorts; port++) begin
      for (int class_code = 0; class_code < 9; class_code++)
      add(reg_share(port, class_code), $sformatf("SHARE %0d/%0d", port, class_code),
          AccessReadWrite, 32'h0200_0004, 32'h3fff_3fff, '1, 32'hffff_c004);
    end
    for (int ram = 0; ram < 4; ram++) begin
      for (int word = 0; word < 4; word++)
      add(reg_ecc(ram, word), $sformatf("ECC log %0d word %0d", ram, word), AccessReadOnly, 32'h0);
    end

    add(RegTblCommand, "TBL_COMMAND", AccessOther, 32'h0);
    add(RegTblStatus, "TBL_STATUS", AccessReadOnly, 32'h0);
    add(RegTblMacLo, "TBL_MAC_LO", AccessReadWrite, 32'h0);
    add(RegTblMacHi, "TBL_MAC_HI", AccessReadWrite, 32'h0, 32'h0000_ffff);
    add(RegTblVid, "TBL_VID", AccessReadWrite, 32'h0, 32'h0000_0fff);
    add(RegTblStream, "TBL_STREAM", AccessReadWrite, 32'h0, 32'h0000_0fff);
    add(RegTblRecCtrl, "TBL_REC_CTRL", AccessReadWrite, 32'h0, 32'h01ff_0ff1);
    add(RegTblRecMaxLen, "TBL_REC_MAX_LEN", AccessReadWrite, 32'h0, 32'h0000_3fff);
    add(RegTblRecWindowOpen, "TBL_REC_WINDOW_OPEN", AccessReadWrite, 32'h0, 32'h3fff_ffff);
    add(RegTblRecWindowClose, "TBL_REC_WINDOW_CLOSE", AccessReadWrite, 32'h0, 32'h3fff_ffff);
    add(RegTblRecRcInterval, "TBL_REC_RC_INTERVAL", AccessReadWrite, 32'h0);
    add(RegTblRecRcJitter, "TBL_REC_RC_JITTER", AccessReadWrite, 32'h0);
    for (int word = 0; word < 6; word++)
    add(RegTblResCtrl + 16'(4 * word), $sformatf("TBL_RES word %0d", word), AccessReadOnly, 32'h0);
    add(RegCntSelect, "CNT_SELECT", AccessOther, 32'h0);
    add(RegCntStatus, "CNT_STATUS", AccessReadOnly, 32'h0);
    for (int word = 0; word < 6; word++)
    add(RegCntFramesLo + 16'(4 * word), $sformatf("CNT word %0d", word), AccessReadOnly, 32'h0);

    add(RegSchedCommand, "SCHED_COMMAND", AccessOther, 32'h0);
    add(RegSchedStatus, "SCHED_STATUS", AccessReadOnly, 32'h0000_0300);
    add(RegCommitCycle, "COMMIT_CYCLE", AccessReadWrite, 32'h0);
    add(RegSchedResult, "SCHED_RESULT", AccessReadOnly, 32'h0);
    add(RegValidateResult, "VALIDATE_RESULT", AccessReadOnly, 32'h0);
    add(RegActivatedCycle, "ACTIVATED_CYCLE", AccessReadOnly, 32'h0);
    add(RegEntrySelect, "ENTRY_SELECT", AccessReadWrite, 32'h0, 32'h0107_03ff);
    add(RegEntryOffset, "ENTRY_OFFSET", AccessReadWrite, 32'h0, 32'h3fff_ffff);
    add(RegEntryStream, "ENTRY_STREAM", AccessReadWrite, 32'h0, 32'h0000_0fff);
    add(RegEntryCommand, "ENTRY_COMMAND", AccessOther, 32'h0);
    add(RegEntryStatus, "ENTRY_STATUS", AccessReadOnly, 32'h0);
    add(RegEntryResOffset, "ENTRY_RES_OFFSET", AccessReadOnly, 32'h0);
    add(RegEntryResStream, "ENTRY_RES_STREAM", AccessReadOnly, 32'h0);
    for (int bank = 0; bank < 2; bank++) begin
      for (int port = 0; port < MacPorts; port++) begin
        add(reg_table_length(bank, port), $sformatf("TABLE_LENGTH %0d/%0d", bank, port),
            AccessOther, 32'h0);
        add(reg_largest_gap(bank, port), $sformatf("LARGEST_GAP %0d/%0d", bank, port),
            AccessReadOnly, 32'h3fff_ffff);
      end
    end

    // the open collection may move while synchronization is off, so its value is not compared
    add(RegSyncStatus, "SYNC_STATUS", AccessReadOnly, 32'h4);
    add(RegSyncCollection, "SYNC_COLLECTION", AccessReadOnly, 32'h0, '1, 32'h0);
    add(RegSyncOffset, "SYNC_OFFSET", AccessReadOnly, 32'h0);
    add(RegSyncRate, "SYNC_RATE", AccessReadOnly, 32'h0);
    add(RegSyncCycleLen, "SYNC_CYCLE_LEN", AccessReadWrite, 32'd50_000, 32'h3fff_ffff);
    add(RegSyncCloseDelay, "SYNC_CLOSE_DELAY", AccessReadWrite, 32'd10_000, 32'h3fff_ffff, '1,
        32'hc000_0000 | 32'd20_000);
    add(RegSyncWindow, "SYNC_WINDOW", AccessReadWrite, 32'd1_000, 32'h000f_ffff);
    add(RegSyncPrecision, "SYNC_PRECISION", AccessReadWrite, 32'd16, 32'h0000_ffff);
    add(RegSyncLimits, "SYNC_LIMITS", AccessReadWrite, 32'h0003_0403, 32'h000f_0f0f);
    add(RegSyncGain, "SYNC_GAIN", AccessReadWrite, 32'h0000_0a09, 32'h0000_1f1f);
    add(RegSyncRateLimit, "SYNC_RATE_LIMIT", AccessReadWrite, 32'h0040_0000, 32'h00ff_ffff);
    for (int reason = 0; reason < 6; reason++)
    add(RegSyncDropStep + 16'(4 * reason), $sformatf("SYNC_DROP %0d", reason), AccessReadOnly,
        32'h0);
    for (int counter = 0; counter < 4; counter++)
    add(RegSyncCloses + 16'(4 * counter), $sformatf("SYNC close counter %0d", counter),
        AccessReadOnly, 32'h0);
    for (int master = 0; master < 8; master++) begin
      add(reg_sync_master(master, 0), $sformatf("SYNC_MASTER_CONFIG %0d", master), AccessReadWrite,
          32'h0, 32'h0fff_00f1);
      add(reg_sync_master(master, 1), $sformatf("SYNC_MASTER_DELAY %0d", master), AccessReadWrite,
          32'h0);
      add(reg_sync_master(master, 2), $sformatf("SYNC_MASTER_ACCEPTED %0d", master), AccessReadOnly,
          32'h0);
      add(reg_sync_master(master, 3), $sformatf("SYNC_MASTER_OFFSET %0d", master), AccessReadOnly,
          32'h0);
    end
  endfunction

  task expect_read(bit [15:0] address, bit [31:0] expected, string what, bit [31:0] known = '1);
    bit [31:0] value;
    bit [ 1:0] resp;
    env.bus.read_resp(address, value, resp);
    checks++;
    if (resp != 2'b00 || (value & known) != (expected & known))
      tb_error($sformatf(
               "%s (0x%04x): response %0d data 0x%08x, expected OKAY and 0x%08x under 0x%08x",
               what,
               address,
               resp,
               value,
               expected & known,
               known
               ));
  endtask

  task expect_write(bit [15:0] address, bit [31:0] data, bit [1:0] expected, string what,
                    bit [3:0] strobe = 4'hf);
    bit [1:0] resp;
    env.bus.write_order(address, data, AddressWithData, resp, strobe);
    checks++;
    if (resp != expected)
      tb_error($sformatf(
               "%s (0x%04x = 0x%08x, strobes %04b): response %0d, expected %0d",
               what,
               address,
               data,
               strobe,
               resp,
               expected
               ));
  endtask

  task sweep_reset_values(string when);
    foreach (registers[i])
      expect_read(registers[i].address, registers[i].reset, {registers[i].name, " ", when},
                  registers[i].known);
  endtask

  task wait_table_idle();
    bit [31:0] value;
    int polls = 0;
    do begin
      env.bus.read(RegTblStatus, value);
      polls++;
    end while (value[0] && polls < 10000);
  endtask

  // offsets between and beyond the listed registers of every region
  task check_unmapped();
    bit [15:0] unmapped[$] = '{
        16'h002c,
        16'h0038,
        16'h003c,
        16'h005c,
        16'h0068,
        16'h00fc,
        16'h0190,
        16'h0194,
        16'h01fc,
        16'h0248,
        16'h024c,
        16'h02fc,
        16'h0348,
        16'h0424,
        16'h043c,
        16'h0624,
        16'h0640,
        16'h06fc,
        16'h0710,
        16'h0780,
        16'h07fc,
        16'h0818,
        16'h081c,
        16'h0838,
        16'h083c,
        16'h0858,
        16'h085c,
        16'h0908,
        16'h090c,
        16'h0928,
        16'h09fc,
        16'h0a18,
        16'h0a1c,
        16'h0a3c,
        16'h0a40,
        16'h0a7c,
        16'h0b2c,
        16'h0b3c,
        16'h0b58,
        16'h0b70,
        16'h0b7c,
        16'h0c00,
        16'h1000,
        16'h8000,
        16'hfffc
    };
    foreach (unmapped[i]) begin
      bit [31:0] value;
      bit [ 1:0] resp;
      env.bus.read_resp(unmapped[i], value, resp);
      checks++;
      if (resp != 2'b10 || value != 0)
        tb_error($sformatf(
                 "unmapped read 0x%04x: response %0d data 0x%08x, expected SLVERR and 0",
                 unmapped[i],
                 resp,
                 value
                 ));
      expect_write(unmapped[i], 32'hffff_ffff, 2'b10, "unmapped write");
    end
  endtask

  task check_read_only();
    foreach (registers[i]) begin
      if (registers[i].access != AccessReadOnly) continue;
      expect_write(registers[i].address, ~registers[i].reset, 2'b10, {registers[i].name, " write"});
    end
  endtask

  // all ones, then the reset value again, so no setting outlives its own check
  task check_fields();
    foreach (registers[i]) begin
      if (registers[i].access != AccessReadWrite) continue;
      expect_write(registers[i].address, registers[i].pattern, 2'b00, {registers[i].name, " write"
                   });
      expect_read(registers[i].address, registers[i].pattern & registers[i].fields, {
                  registers[i].name, " after writing its pattern"});
      expect_write(registers[i].address, registers[i].reset, 2'b00, {registers[i].name, " restore"
                   });
      expect_read(registers[i].address, registers[i].reset, {registers[i].name, " restored"});
    end

    // the double-bit select is RW beside the arm bits, which stay clear here
    expect_write(RegEccInject, 32'hffff_fff0, 2'b00, "ECC_INJECT DOUBLE");
    expect_read(RegEccInject, 32'h0000_0100, "ECC_INJECT with only DOUBLE written");
    expect_write(RegEccInject, 32'h0, 2'b00, "ECC_INJECT clear");
    expect_read(RegEccInject, 32'h0, "ECC_INJECT cleared");
    expect_write(RegEccClear, 32'hf, 2'b00, "ECC_CLEAR");
    expect_read(RegEccClear, 32'h0, "ECC_CLEAR read back");

    // table length up to DISPATCH_ENTRIES, and a refused length changes nothing
    expect_write(reg_table_length(1, 5), 32'd1024, 2'b00, "TABLE_LENGTH 1,024");
    expect_read(reg_table_length(1, 5), 32'd1024, "TABLE_LENGTH after 1,024");
    expect_write(reg_table_length(1, 5), 32'd1025, 2'b10, "TABLE_LENGTH 1,025");
    expect_read(reg_table_length(1, 5), 32'd1024, "TABLE_LENGTH after a refused 1,025");
    expect_write(reg_table_length(1, 5), 32'd2047, 2'b10, "TABLE_LENGTH 2,047");
    expect_read(reg_table_length(1, 5), 32'd1024, "TABLE_LENGTH after a refused 2,047");
    expect_write(reg_table_length(1, 5), 32'd0, 2'b00, "TABLE_LENGTH restore");
    expect_write(RegEntryCommand, 32'd0, 2'b10, "ENTRY_COMMAND op 0");
    expect_write(RegEntryCommand, 32'd3, 2'b10, "ENTRY_COMMAND op 3");
    expect_read(RegEntryStatus, 32'h0, "ENTRY_STATUS after refused entry commands");
    expect_read(RegIrqStatus, 32'h0,
                "IRQ_STATUS after range refusals, which are not lock refusals");
  endtask

  task check_strobes();
    // read-write registers keep their unstrobed bytes
    expect_write(reg_default_vid(2), 32'hffff_ff23, 2'b00, "DEFAULT_VID byte 0", 4'b0001);
    expect_read(reg_default_vid(2), 32'h0000_0023, "DEFAULT_VID after byte 0");
    expect_write(reg_default_vid(2), 32'h0000_0a00, 2'b00, "DEFAULT_VID byte 1", 4'b0010);
    expect_read(reg_default_vid(2), 32'h0000_0a23, "DEFAULT_VID after byte 1");
    expect_write(reg_default_vid(2), 32'hffff_ffff, 2'b00, "DEFAULT_VID bytes 3:2", 4'b1100);
    expect_read(reg_default_vid(2), 32'h0000_0a23, "DEFAULT_VID after bytes 3:2");
    expect_write(reg_share(4, 2), 32'h0055_0000, 2'b00, "SHARE byte 2", 4'b0100);
    expect_read(reg_share(4, 2), 32'h0255_0004, "SHARE after byte 2");
    expect_write(reg_share(4, 2), 32'h1234_5678, 2'b00, "SHARE without strobes", 4'b0000);
    expect_read(reg_share(4, 2), 32'h0255_0004, "SHARE after a write without strobes");
    expect_write(reg_drr_quantum(5), 32'h1200_0000, 2'b00, "DRR_QUANTUM byte 3", 4'b1000);
    expect_read(reg_drr_quantum(5), 32'h12ee_05ee, "DRR_QUANTUM after byte 3");
    expect_write(RegTblRecRcInterval, 32'h1122_3344, 2'b00, "TBL_REC_RC_INTERVAL");
    expect_write(RegTblRecRcInterval, 32'haabb_ccdd, 2'b00, "TBL_REC_RC_INTERVAL bytes 2 and 0",
                 4'b0101);
    expect_read(RegTblRecRcInterval, 32'h11bb_33dd, "TBL_REC_RC_INTERVAL after bytes 2 and 0");
    expect_write(RegCycleLen, 32'h0000_1234, 2'b00, "CYCLE_LEN bytes 1:0", 4'b0011);
    expect_read(RegCycleLen, 32'h000f_1234, "CYCLE_LEN after bytes 1:0");

    // the synchronization block writes whole words
    expect_write(reg_sync_master(6, 1), 32'h1234_5678, 2'b00, "SYNC_MASTER_DELAY byte 0", 4'b0001);
    expect_read(reg_sync_master(6, 1), 32'h1234_5678, "SYNC_MASTER_DELAY after byte 0");
    expect_write(RegSyncWindow, 32'h0001_2345, 2'b00, "SYNC_WINDOW byte 1", 4'b0010);
    expect_read(RegSyncWindow, 32'h0001_2345, "SYNC_WINDOW after byte 1");

    // the two low address bits are ignored
    expect_read(16'h0003, IdValue, "ID at offset 3");
    expect_write(reg_default_vid(3) + 2, 32'h0000_0abc, 2'b00, "DEFAULT_VID 3 at offset 2");
    expect_read(reg_default_vid(3), 32'h0000_0abc, "DEFAULT_VID 3 written at offset 2");
    expect_read(reg_default_vid(3) + 1, 32'h0000_0abc, "DEFAULT_VID 3 read at offset 1");

    // restore
    env.bus.write(reg_default_vid(2), 32'h1);
    env.bus.write(reg_default_vid(3), 32'h1);
    env.bus.write(reg_share(4, 2), 32'h0200_0004);
    env.bus.write(reg_drr_quantum(5), 32'h05ee_05ee);
    env.bus.write(RegTblRecRcInterval, 32'h0);
    env.bus.write(RegCycleLen, 32'h000f_4240);
    env.bus.write(reg_sync_master(6, 1), 32'h0);
    env.bus.write(RegSyncWindow, 32'd1_000);
  endtask

  // write-one-to-clear and command registers take an unstrobed byte as zero
  task check_command_strobes();
    hg_stream_rec_t record = '{default: 0};
    hg_stream_rec_t second;
    bit [31:0] status;
    int code;
    int stream;

    record.valid = 1'b1;
    record.class_code = 3;
    record.port_mask = 9'h00c;
    record.max_len = 1518;
    second = record;
    second.class_code = ClassRc1;
    second.port_mask = 9'h130;
    env.api.write_stream(0, 4000, record, code);
    env.api.write_stream(1, 4000, second, code);
    env.bus.write(RegIrqStatus, 32'hffff_ffff);
    expect_read(RegIrqStatus, 32'h0, "IRQ_STATUS after a clear of every bit");

    env.api.lookup_key(stream_mac(4000), 12'd1, code, stream);
    expect_read(RegIrqStatus, 32'h0000_0400, "IRQ_STATUS after a table command");
    expect_write(RegIrqStatus, 32'hffff_ffff, 2'b00, "IRQ_STATUS clear of byte 0", 4'b0001);
    expect_read(RegIrqStatus, 32'h0000_0400, "TBL_DONE after a clear of byte 0 only");
    expect_write(RegIrqStatus, 32'h0, 2'b00, "IRQ_STATUS write of zeros");
    expect_read(RegIrqStatus, 32'h0000_0400, "TBL_DONE after a write of zeros");
    expect_write(RegIrqStatus, 32'hffff_ffff, 2'b00, "IRQ_STATUS clear of byte 1", 4'b0010);
    expect_read(RegIrqStatus, 32'h0, "TBL_DONE after a clear of byte 1");

    // BANK sits in an unstrobed byte, so the second read is of bank 0
    env.bus.write(RegTblStream, 32'd4000);
    expect_write(RegTblCommand, 32'h0000_0104, 2'b00, "STREAM_READ of bank 1");
    wait_table_idle();
    expect_read(RegTblResCtrl, 32'h0130_0071, "TBL_RES_CTRL of bank 1");
    expect_write(RegTblCommand, 32'h0000_0104, 2'b00, "STREAM_READ with byte 0 only", 4'b0001);
    wait_table_idle();
    expect_read(RegTblStatus, 32'h0, "TBL_STATUS after STREAM_READ", 32'h0000_0071);
    expect_read(RegTblResCtrl, 32'h000c_0031, "TBL_RES_CTRL of the bank in an unstrobed byte");
    expect_read(RegTblCommand, 32'h0000_0004, "TBL_COMMAND after a write of byte 0", 32'h0000_0107);
    env.bus.read(RegTblStatus, status);
    env.bus.write(RegIrqStatus, 32'hffff_ffff);

    // without wstrb[0] no command starts
    expect_write(RegTblCommand, 32'h0000_0102, 2'b00, "TBL_COMMAND without byte 0", 4'b1110);
    repeat (20) @(posedge ctrl_vif.clk_core);
    expect_read(RegTblStatus, status, "TBL_STATUS after a command write without byte 0");
    expect_read(RegIrqStatus, 32'h0, "IRQ_STATUS after a command write without byte 0");

    // refused codes change nothing
    for (int op = 5; op < 8; op++)
      expect_write(RegTblCommand, 32'(op), 2'b10, $sformatf("TBL_COMMAND op %0d", op));
    repeat (20) @(posedge ctrl_vif.clk_core);
    expect_read(RegTblStatus, status, "TBL_STATUS after refused table commands");
    expect_read(RegIrqStatus, 32'h0, "IRQ_STATUS after refused table commands");
    expect_read(RegTblResCtrl, 32'h000c_0031, "TBL_RES_CTRL after refused table commands");
  endtask

  // A second command is written at growing distances behind a STREAM_WRITE. It
  // is a LOOKUP of a missing key, so a command that was taken ends NOT_FOUND.
  task check_table_busy(output int refused);
    hg_stream_rec_t record = '{default: 0};
    bit [15:0] addresses[$] = '{RegTblCommand, RegTblCommand};
    bit [31:0] values[$] = '{32'(TblStreamWrite) | 32'(1 << 8), 32'(TblLookup)};
    bit [1:0] responses[$];
    int accepted[$];
    int answered[$];
    bit [31:0] status;
    refused = 0;
    record.valid = 1'b1;
    record.class_code = 5;
    record.port_mask = 9'h080;
    record.max_len = 9216;
    env.api.write_key_args(stream_mac(4002), 12'd1);
    env.bus.write(RegTblStream, 32'd4002);
    env.bus.write(RegTblRecCtrl, 32'h0080_0051);
    env.bus.write(RegTblRecMaxLen, 32'd9216);
    env.bus.write(RegTblRecWindowOpen, 32'h0);
    env.bus.write(RegTblRecWindowClose, 32'h0);
    env.bus.write(RegTblRecRcInterval, 32'h0);
    env.bus.write(RegTblRecRcJitter, 32'h0);
    for (int gap = 0; gap < 8; gap++) begin
      int distance;
      bit busy;
      int offsets  [$] = '{0, gap};
      env.bus.write_timed(addresses, values, offsets, responses, accepted, answered);
      distance = answered[1] - answered[0];
      busy = distance >= StreamWriteFirst && distance <= StreamWriteLast;
      wait_table_idle();
      env.bus.read(RegTblStatus, status);
      checks++;
      if (responses[0] != 2'b00 || responses[1] != (busy ? 2'b10 : 2'b00)
          || status[6:4] != (busy ? 3'(TblOk) : 3'(TblNotFound)))
        tb_error($sformatf(
                 {
                   "TBL_COMMAND %0d cycles after a STREAM_WRITE: responses %0d and %0d, ",
                   "TBL_STATUS 0x%08x, the table %s"
                 },
                 distance,
                 responses[0],
                 responses[1],
                 status,
                 busy ? "busy" : "idle"
                 ));
      if (busy) refused++;
    end
    env.model.streams[1][4002] = record;
    if (refused == 0) tb_error("no TBL_COMMAND write met a busy table");
  endtask

  // reads and writes performed in exact core cycles, s being the cycle of the write
  task check_timed_access();
    hg_cycle_clock clock = new(env.bus);
    bit [15:0] addresses[$];
    bit [31:0] values[$];
    longint cycles[$];
    bit [1:0] responses[$];
    longint performed[$];
    bit [31:0] probe;
    clock.measure_delays();

    // TBL_STATUS.BUSY and its copy STATUS.TBL_BUSY from s to s + 5 of a STREAM_WRITE
    env.bus.write(RegTblStream, 32'd4002);
    addresses = '{RegTblCommand};
    values = '{32'(TblStreamWrite) | 32'(1 << 8)};
    for (int distance = 0; distance <= StreamWriteLast + 2; distance++) begin
      for (int copy = 0; copy < 2; copy++) begin
        longint start = clock.now() + 20;
        bit expected = distance >= StreamWriteFirst && distance <= StreamWriteLast;
        bit seen;
        cycles = '{start};
        fork
          clock.write_at(addresses, values, cycles, "STREAM_WRITE", responses, performed);
          clock.read_at(copy == 0 ? RegTblStatus : RegStatus, start + distance, "busy probe",
                        probe);
        join
        wait_table_idle();
        seen = copy == 0 ? probe[0] : probe[3];
        checks++;
        if (seen != expected)
          tb_error($sformatf(
                   "%s read in s + %0d of a STREAM_WRITE: 0x%08x, busy expected %0d",
                   copy == 0 ? "TBL_STATUS" : "STATUS",
                   distance,
                   probe,
                   expected
                   ));
      end
    end

    // a read performed in the cycle of a write returns the value held before it
    addresses = '{reg_default_vid(4)};
    for (int distance = 0; distance < 2; distance++) begin
      longint start = clock.now() + 20;
      bit [31:0] previous;
      env.bus.read(reg_default_vid(4), previous);
      values = '{32'(200 + distance)};
      cycles = '{start};
      fork
        clock.write_at(addresses, values, cycles, "DEFAULT_VID write", responses, performed);
        clock.read_at(reg_default_vid(4), start + distance, "DEFAULT_VID read", probe);
      join
      checks++;
      if (probe != (distance == 0 ? previous : values[0]))
        tb_error($sformatf(
                 "DEFAULT_VID read in s + %0d of a write of %0d: %0d, %0d before",
                 distance,
                 values[0],
                 probe,
                 previous
                 ));
    end
    env.bus.write(reg_default_vid(4), 32'd1);
  endtask

  // A read and a write of the synchronization block offered together: the
  // write goes first unless the last access to the two blocks was a write.
  task check_block_order();
    bit [15:0] last_writes[3] = '{16'h0000, RegSyncPrecision, RegCommitCycle};
    bit [31:0] last_values[3] = '{32'h0, 32'd16, 32'h0};
    bit [31:0] old_value = 32'd1_000;
    foreach (last_writes[i]) begin
      bit [31:0] value = 32'(1_100 + 100 * i);
      bit [31:0] seen;
      bit [1:0] read_resp;
      bit [1:0] write_resp;
      bit write_last = last_writes[i] != 0;
      if (write_last) env.bus.write(last_writes[i], last_values[i]);
      else env.bus.read(RegSyncWindow, seen);
      fork
        env.bus.write_order(RegSyncWindow, value, AddressWithData, write_resp);
        env.bus.read_resp(RegSyncWindow, seen, read_resp);
      join
      checks++;
      if (write_resp != 2'b00 || read_resp != 2'b00 || seen != (write_last ? old_value : value))
        tb_error($sformatf(
                 "SYNC_WINDOW read beside a write of %0d after a %s: %0d, expected %0d",
                 value,
                 write_last ? "write" : "read",
                 seen,
                 write_last ? old_value : value
                 ));
      old_value = value;
    end
    env.bus.write(RegSyncWindow, 32'd1_000);
  endtask

  // irq_o follows the enabled status bits
  task check_irq_enable();
    env.bus.write(RegIrqStatus, 32'hffff_ffff);
    env.bus.write(RegIrqEnable, 32'h0001_fbff);
    env.bus.write(RegTblStream, 32'd4000);
    env.bus.write(RegTblCommand, 32'(TblStreamRead));
    wait_table_idle();
    expect_read(RegIrqStatus, 32'h0000_0400, "IRQ_STATUS with TBL_DONE not enabled");
    repeat (2) @(posedge ctrl_vif.clk_core);
    checks++;
    if (env.ctrl_irq()) tb_error("irq_o high with only a disabled status bit set");
    env.bus.write(RegIrqEnable, 32'h0000_0400);
    repeat (2) @(posedge ctrl_vif.clk_core);
    checks++;
    if (!env.ctrl_irq()) tb_error("irq_o low after TBL_DONE was enabled");
    env.bus.write(RegIrqEnable, 32'h0);
    repeat (2) @(posedge ctrl_vif.clk_core);
    checks++;
    if (env.ctrl_irq()) tb_error("irq_o high after every enable bit was cleared");
    env.bus.write(RegIrqStatus, 32'hffff_ffff);
  endtask

  // a row out of range is refused and the last copy stays
  task check_counter_select(int frames);
    expect_write(RegCntSelect, 32'h0002_0020, 2'b00, "CNT_SELECT stream 32");
    expect_read(RegCntFramesLo, 32'h0, "frames of stream 32");
    expect_write(RegCntSelect, 32'h0002_0020, 2'b00, "CNT_SELECT with byte 0 only", 4'b0001);
    expect_read(RegCntSelect, 32'h0000_0020, "CNT_SELECT after a write of byte 0", 32'h0003_0fff);
    expect_read(RegCntFramesLo, 32'(frames), "FORWARDED frames of port 2, selected in byte 0");
    expect_write(RegCntSelect, 32'h0000_0090, 2'b10, "CNT_SELECT ingress row 144");
    expect_write(RegCntSelect, 32'h0001_0090, 2'b10, "CNT_SELECT egress row 144");
    expect_write(RegCntSelect, 32'h0003_0000, 2'b10, "CNT_SELECT block 3");
    expect_read(RegCntSelect, 32'h0000_0020, "CNT_SELECT after refused rows", 32'h0003_0fff);
    expect_read(RegCntFramesLo, 32'(frames), "snapshot after refused rows");
    expect_write(RegCntSelect, 32'h0001_0010, 2'b00, "CNT_SELECT SENT of port 1");
    expect_read(RegCntFramesLo, 32'(frames), "SENT frames of port 1");
    expect_write(RegCntSelect, 32'h0000_008f, 2'b00, "CNT_SELECT ingress row 143");
    expect_read(RegCntFramesLo, 32'h0, "RX_DROPPED frames of the host port");
    expect_write(RegCntSelect, 32'h0001_008f, 2'b00, "CNT_SELECT egress row 143");
    expect_read(RegCntFramesLo, 32'h0, "egress row 143");
    expect_write(RegCntSelect, 32'h0002_0fff, 2'b00, "CNT_SELECT stream 4095");
    expect_read(RegCntFramesLo, 32'h0, "frames of stream 4095");
  endtask

  // one unicast frame reads its injected beat or queue link once, one event
  task inject_single(string when, int ram = 0);
    env.bus.write(RegEccInject, 32'(1 << ram));
    expect_read(RegEccInject, 32'(1 << ram), {"ECC_INJECT armed ", when});
    env.drivers[2].send(env.make_frame(stream_mac(300), 2, 100));
    env.drain(20000000.0);
    expect_read(RegEccInject, 32'h0, {"ECC_INJECT after the write ", when});
  endtask

  // counts, first and last entries and interrupt bits of a buffer data log, and its clear
  task check_ecc_log();
    bit [31:0] first;
    bit [31:0] last;
    env.bus.write(RegIrqStatus, 32'hffff_ffff);
    inject_single("of the first frame");
    expect_read(RegIrqStatus, 32'h0000_1010, "IRQ_STATUS after a corrected error");
    expect_read(reg_ecc(0, 0), 32'd1, "ECC_CORR_COUNT of the buffer data after one error");
    expect_read(reg_ecc(0, 1), 32'd0, "ECC_UNCORR_COUNT of the buffer data after one error");
    env.bus.read(reg_ecc(0, 2), first);
    env.bus.read(reg_ecc(0, 3), last);
    checks++;
    if (first[31:30] != 2'b10 || last != first)
      tb_error($sformatf(
               "ECC_FIRST 0x%08x and ECC_LAST 0x%08x after one corrected error", first, last));
    for (int ram = 1; ram < 4; ram++)
      for (int word = 0; word < 4; word++)
        expect_read(reg_ecc(ram, word), 32'h0, $sformatf("ECC log %0d word %0d", ram, word));

    // a second error keeps the first entry
    inject_single("of the second frame");
    expect_read(reg_ecc(0, 0), 32'd2, "ECC_CORR_COUNT of the buffer data after two errors");
    expect_read(reg_ecc(0, 2), first, "ECC_FIRST after a second error");
    env.bus.read(reg_ecc(0, 3), last);
    checks++;
    if (last[31:30] != 2'b10) tb_error($sformatf("ECC_LAST 0x%08x after two errors", last));

    // a clear of RAM 1 leaves RAM 0, and a clear of RAM 0 empties its log
    expect_write(RegEccClear, 32'h0000_0002, 2'b00, "ECC_CLEAR of RAM 1");
    expect_read(reg_ecc(0, 0), 32'd2, "ECC_CORR_COUNT of the buffer data after a clear of RAM 1");
    expect_write(RegEccClear, 32'h0000_0001, 2'b00, "ECC_CLEAR of RAM 0");
    for (int word = 0; word < 4; word++)
      expect_read(reg_ecc(0, word), 32'h0, $sformatf("ECC log 0 word %0d after its clear", word));
    inject_single("after the clear");
    expect_read(reg_ecc(0, 0), 32'd1, "ECC_CORR_COUNT of the buffer data after the clear");
    env.bus.read(reg_ecc(0, 2), first);
    checks++;
    if (first[31:30] != 2'b10)
      tb_error($sformatf("ECC_FIRST 0x%08x after an error that follows the clear", first));

    // A frame queued behind another writes a queue link, so three frames wait
    // for the stalled host output, which takes the first out of its queue. The
    // link is logged under 8,192 times the egress port plus the cell when the
    // second frame leaves.
    env.api.add_stream(stream_mac(303), 12'd1, 303, 0, 9'h100);
    env.bus.write(RegIrqStatus, 32'hffff_ffff);
    env.host_monitor.ready_percent = 0;
    env.bus.write(RegEccInject, 32'h0000_0008);
    expect_read(RegEccInject, 32'h0000_0008, "ECC_INJECT armed for a queue link");
    env.drivers[2].send(env.make_frame(stream_mac(303), 2, 600));
    env.drivers[2].send(env.make_frame(stream_mac(303), 2, 100));
    env.drivers[2].send(env.make_frame(stream_mac(303), 2, 100));
    while (!env.drivers_idle()) #(100000.0);
    #(5000000.0);
    expect_read(RegEccInject, 32'h0, "ECC_INJECT after the write of a queue link");
    env.host_monitor.ready_percent = 100;
    env.drain(20000000.0);
    expect_read(RegIrqStatus, 32'h0000_1080, "IRQ_STATUS after a corrected queue link error");
    expect_read(reg_ecc(3, 0), 32'd1, "ECC_CORR_COUNT of the queue links after one error");
    expect_read(reg_ecc(3, 1), 32'd0, "ECC_UNCORR_COUNT of the queue links after one error");
    env.bus.read(reg_ecc(3, 2), first);
    env.bus.read(reg_ecc(3, 3), last);
    checks++;
    if (first[31:30] != 2'b10 || last != first || first[17:13] != 5'd8)
      tb_error($sformatf(
               "queue link ECC_FIRST 0x%08x, ECC_LAST 0x%08x after one error on port 8", first, last
               ));
    expect_write(RegEccClear, 32'h0000_0008, 2'b00, "ECC_CLEAR of RAM 3");
    for (int word = 0; word < 4; word++)
      expect_read(reg_ecc(3, word), 32'h0, $sformatf("ECC log 3 word %0d after its clear", word));
    env.bus.write(RegIrqStatus, 32'hffff_ffff);
  endtask

  // refusals of the bank lock, each with its own WRITE_REFUSED
  task check_bank_lock();
    hg_stream_rec_t record = '{default: 0};
    hg_stream_rec_t readback;
    bit [31:0] value;
    int code;
    int stream;

    record.valid = 1'b1;
    record.class_code = 2;
    record.port_mask = 9'h041;
    record.max_len = 9216;
    env.api.write_stream(0, 4001, record, code);
    env.bus.write(RegSchedCommand, 32'(SchedValidate));
    for (int poll = 0; poll < 20000; poll++) begin
      env.bus.read(RegSchedStatus, value);
      if (!value[0]) break;
    end
    env.bus.write(RegControl, 32'h4);
    expect_read(RegSchedResult, 32'(SchedResultStarted), "SCHED_RESULT after the start",
                32'h0000_000f);
    env.bus.write(RegIrqStatus, 32'hffff_ffff);

    env.bus.write(RegTblStream, 32'd4001);
    env.bus.write(RegTblRecCtrl, 32'h0002_0071);
    env.api.table_command(TblStreamWrite, 0, code, stream);
    checks++;
    if (code != TblLocked || stream != 4001)
      tb_error($sformatf(
               "STREAM_WRITE to the active bank: status %0d stream %0d, expected %0d and 4001",
               code,
               stream,
               TblLocked
               ));
    expect_read(RegIrqStatus, 32'h0000_0c00, "IRQ_STATUS after a refused STREAM_WRITE");
    expect_read(RegTblResCtrl, 32'h000c_0031, "TBL_RES_CTRL after a refused STREAM_WRITE");
    env.api.read_stream(0, 4001, readback, code);
    checks++;
    if (code != TblOk || readback != record)
      tb_error($sformatf(
               "stream 4001 after a refused STREAM_WRITE: status %0d class %0d mask 0x%03x",
               code,
               readback.class_code,
               readback.port_mask
               ));

    env.bus.write(RegIrqStatus, 32'hffff_ffff);
    expect_write(reg_be_burst(0, 4), 32'd5000, 2'b10, "BE_BURST of the active bank");
    expect_read(RegIrqStatus, 32'h0000_0800, "IRQ_STATUS after a refused BE_BURST write");
    expect_read(reg_be_burst(0, 4), 32'h4000, "BE_BURST after a refused write");
    env.bus.write(RegIrqStatus, 32'hffff_ffff);
    expect_write(reg_be_rate(0, 4), 32'h8000_0100, 2'b10, "BE_RATE of the active bank");
    expect_read(RegIrqStatus, 32'h0000_0800, "IRQ_STATUS after a refused BE_RATE write");
    expect_read(reg_be_rate(0, 4), 32'h0, "BE_RATE after a refused write");
    env.bus.write(RegIrqStatus, 32'hffff_ffff);
    expect_write(reg_be_burst(1, 4), 32'd5000, 2'b00, "BE_BURST of the shadow bank");
    expect_read(reg_be_burst(1, 4), 32'd5000, "BE_BURST of the shadow bank");
    expect_read(RegIrqStatus, 32'h0, "IRQ_STATUS after a shadow bank write");
    env.bus.write(reg_be_burst(1, 4), 32'h4000);
    env.bus.write(RegControl, 32'h0);
  endtask

  // A quantum of zero counts as 1,518 bytes, so BE1 at 3,036 bytes gets twice
  // the share of BE0. A jumbo BE5 frame holds port 7 while the others arrive,
  // so that both queues have a backlog from the first visit. The later runs
  // arm a single-bit error for a queue link, which must change nothing but the
  // log.
  task check_zero_quantum(bit inject, string when, realtime inject_after = 0.0);
    int quantum[2] = '{1518, 3036};
    int visits[2];
    longint unsigned bytes[2];
    bit [31:0] value;
    bit [31:0] last;
    realtime start;
    expect_write(reg_drr_quantum(7), 32'h0bdc_0000, 2'b00,
                 "DRR_QUANTUM with a BE0 quantum of zero");
    env.model.record_departures = 1'b1;
    env.model.departures[7].delete();
    env.model.departure_starts[7].delete();
    if (inject) begin
      env.bus.write(RegIrqStatus, 32'hffff_ffff);
      if (inject_after == 0.0) env.bus.write(RegEccInject, 32'h0000_0008);
    end
    env.drivers[6].send(env.make_frame(stream_mac(304), 6, 9000));
    start = $realtime;
    for (int port = 0; port < 6; port++)
      for (int i = 0; i < 40; i++) begin
        hg_frame frame = env.make_frame(
            stream_mac(port < 3 ? 302 : 301), port, 60 + $urandom_range(940)
        );
        frame.not_before = start + 8000000.0;
        env.drivers[port].send(frame);
      end
    if (inject && inject_after > 0.0) begin
      #(inject_after);
      env.bus.write(RegEccInject, 32'h0000_0008);
    end
    env.drain(400000000.0);
    begin
      hg_expect shared[$];
      realtime  shared_starts[$];
      foreach (env.model.departures[7][j])
      if (env.model.departures[7][j].queue <= 1) begin
        shared.push_back(env.model.departures[7][j]);
        shared_starts.push_back(env.model.departure_starts[7][j]);
      end
      env.model.departures[7] = shared;
      env.model.departure_starts[7] = shared_starts;
    end
    tests.check_drr(7, quantum, 1000, 400000.0, visits, bytes);
    tb_info($sformatf(
            "deficit round robin %s: %0d and %0d visits, %0d and %0d bytes",
            when,
            visits[0],
            visits[1],
            bytes[0],
            bytes[1]
            ));
    env.model.record_departures = 1'b0;
    env.bus.write(reg_drr_quantum(7), 32'h05ee_05ee);
    if (inject) begin
      expect_read(RegEccInject, 32'h0, "ECC_INJECT after the backlog");
      expect_read(reg_ecc(3, 0), 32'd1, "ECC_CORR_COUNT of the queue links after the backlog");
      env.bus.read(reg_ecc(3, 2), value);
      env.bus.read(reg_ecc(3, 3), last);
      checks++;
      if (value[31:30] != 2'b10 || value[17:13] != 5'd7)
        tb_error($sformatf(
                 "queue link ECC_FIRST 0x%08x after an error in the backlog of port 7", value));
      tb_info($sformatf("queue link log %s: first 0x%08x, last 0x%08x", when, value, last));
      env.bus.write(RegEccClear, 32'h0000_0008);
      env.bus.write(RegIrqStatus, 32'hffff_ffff);
    end
  endtask

  task run_register_access();
    int frames = 3;
    int busy_refusals;
    build_map();
    sweep_reset_values("at reset");
    check_unmapped();
    check_read_only();
    sweep_reset_values("after refused writes");
    check_fields();
    check_strobes();
    sweep_reset_values("after the field and strobe writes");
    check_command_strobes();
    check_irq_enable();
    check_table_busy(busy_refusals);
    check_timed_access();
    check_block_order();

    env.api.add_stream(stream_mac(300), 12'd1, 300, 0, 9'h002);
    for (int i = 0; i < frames; i++)
      env.drivers[2].send(env.make_frame(stream_mac(300), 2, 100 + 10 * i));
    env.drain(20000000.0);
    check_counter_select(frames);
    check_ecc_log();
    check_bank_lock();
    env.api.add_stream(stream_mac(301), 12'd1, 301, 0, 9'h080);
    env.api.add_stream(stream_mac(302), 12'd1, 302, 1, 9'h080);
    env.api.add_stream(stream_mac(304), 12'd1, 304, 5, 9'h080);
    check_zero_quantum(1'b0, "alone");
    check_zero_quantum(1'b1, "with a corrected queue link error from the start");
    check_zero_quantum(1'b1, "with a corrected queue link error in the backlog", 12000000.0);
    tests.finish_and_check('{300, 301, 302, 303, 304, 4000, 4001, 4002});
    tests.results = $sformatf(
        "%0d register checks over %0d registers, %0d table commands refused as busy",
        checks,
        registers.size(),
        busy_refusals
    );
  endtask

  // frames of one port each, far enough apart that every refused frame has
  // returned its cells before the next one arrives
  task send_spaced(int port, int stream, int lengths[$], realtime start);
    foreach (lengths[i]) begin
      hg_frame frame = env.make_frame(stream_mac(stream), port, lengths[i]);
      frame.not_before = start + real'(i) * 3000000.0;
      tests.send(port, frame);
    end
  endtask

  task expect_held_cells(string when);
    int held = 0;
    bit [31:0] value;
    while (!env.drivers_idle()) #(100000.0);
    #(20000000.0);
    foreach (env.model.follow_charge[pair]) held += env.model.follow_charge[pair];
    env.bus.read(RegFreeCells, value);
    checks++;
    if (value != 32'(BufferCells - held))
      tb_error($sformatf(
               "FREE_CELLS %0d %s, expected %0d with %0d cells held",
               value,
               when,
               BufferCells - held,
               held
               ));
  endtask

  // tags that are not tags, priority tags with either TPID, PCP rewrite of the
  // outer tag alone and tuser bits that only mark a frame bad on its last beat
  task check_classification();
    hg_frame frame;
    env.api.add_stream(stream_mac(320), 12'd1, 320, 2, 9'h001, 1'b1, 3'd5);
    env.api.add_stream(stream_mac(321), 12'h123, 321, 2, 9'h001, 1'b1, 3'd3);
    env.api.add_stream(stream_mac(322), 12'd1, 322, 2, 9'h001);
    tests.send(4, env.make_frame(stream_mac(320), 4, 100));
    tests.send(4, env.make_frame(stream_mac(320), 4, 100, 0, -1, 16'h88a8, 3'd2));
    tests.send(4, env.make_frame(stream_mac(321), 4, 100, 12'h123, -1, 16'h9100, 3'd6));
    tests.send(4, env.make_frame(stream_mac(321), 4, 100, 12'h123, 12'h456, 16'h88a8, 3'd7));
    tests.send(4, env.make_frame(stream_mac(322), 4, 100, 12'h123, -1, 16'h8100, 3'd1));
    tests.send(HostPort, env.make_frame(stream_mac(320), HostPort, 100));
    frame = env.make_frame(stream_mac(322), HostPort, 200);
    frame.host_user = 16'hffff;
    tests.send(HostPort, frame);
    frame = env.make_frame(stream_mac(322), HostPort, 200);
    frame.host_user = 16'hfffe;
    frame.host_bad = 1'b1;
    tests.send(HostPort, frame);
    env.drain(50000000.0);

    // the default VID stands in for an outer VID of zero
    env.api.set_default_vid(4, 12'h123);
    tests.send(4, env.make_frame(stream_mac(321), 4, 100, 0, 12'h456, 16'h8100, 3'd4));
    tests.send(4, env.make_frame(stream_mac(321), 4, 100));
    tests.send(4, env.make_frame(stream_mac(320), 4, 100));
    env.drain(50000000.0);
    env.api.set_default_vid(4, 1);
  endtask

  // An RC frame inside the jitter allowance moves next from next itself, not
  // from its arrival, and a refused frame moves nothing. Each frame is at least
  // 100 ns from the verdict's edge.
  task check_rc_spacing();
    real offsets[$] = '{0.0, 3700.0, 7300.0, 7800.0, 11400.0, 11700.0};
    realtime base = $realtime + 1000000.0;
    env.api.add_stream(stream_mac(330), 12'd1, 330, ClassRc0, 9'h040, 1'b0, 3'd0, 4000, 500);
    foreach (offsets[i]) begin
      hg_frame frame = env.make_frame(stream_mac(330), 5, 100);
      frame.not_before = base + offsets[i] * 1000.0;
      tests.send(5, frame);
    end
    env.drain(50000000.0);
  endtask

  task select_bank(int bank);
    env.bus.write(RegControl, 32'(bank << 1));
    env.model.active_bank = bank;
    expect_read(RegControl, 32'(bank << 1), "CONTROL after a bank change while stopped");
  endtask

  task send_in_bank(int bank, int lengths[$]);
    select_bank(bank);
    send_spaced(6, 315, lengths, $realtime + 1000000.0);
    env.drain(50000000.0);
  endtask

  task check_bank_buckets();
    hg_stream_rec_t record = '{default: 0};
    int code;
    env.api.add_stream(stream_mac(315), 12'd1, 315, 0, 9'h080);
    record = env.model.streams[0][315];
    env.api.write_stream(1, 315, record, code);
    env.api.set_be_rate(0, 6, 1'b1, 0, 200);
    env.api.set_be_rate(1, 6, 1'b1, 0, 1000);
    send_in_bank(0, '{150});
    send_in_bank(1, '{100});
    send_in_bank(0, '{60});
    send_in_bank(1, '{800, 101, 100});
    select_bank(0);
    env.api.set_be_rate(0, 6, 1'b0, 0, 16384);
    env.api.set_be_rate(1, 6, 1'b0, 0, 16384);
  endtask

  // The host output is stalled behind a 600-byte frame, longer than its
  // 512-byte window, so no frame to the host leaves or frees a cell.
  task run_admission_limits();
    bit [31:0] value;
    int refused_buffer;
    int refused_rate;
    env.api.add_stream(stream_mac(310), 12'd1, 310, 0, 9'h100);
    env.api.add_stream(stream_mac(311), 12'd1, 311, 0, 9'h100);
    env.api.add_stream(stream_mac(312), 12'd1, 312, 0, 9'h010);
    env.api.add_stream(stream_mac(313), 12'd1, 313, 0, 9'h020);
    env.api.set_share(1, 0, 2, 12);
    env.api.set_share(2, 0, 3, 0);
    env.model.follow_share(1, 0, 2, 12);
    env.model.follow_share(2, 0, 3, 0);
    env.api.set_be_rate(0, 1, 1'b1, 0, 1060);
    env.api.set_be_rate(0, 3, 1'b1, 0, 199);

    // shares and buckets at their limits
    env.host_monitor.ready_percent = 0;
    send_spaced(1, 310, '{600, 60, 60, 60, 100, 60, 60, 60, 60, 61}, $realtime + 1000000.0);
    send_spaced(2, 311, '{60, 100, 60, 130}, $realtime + 5500000.0);
    send_spaced(3, 312, '{200, 199, 60}, $realtime + 1000000.0);
    send_spaced(HostPort, 313, '{9213, 9212, 59, 18}, $realtime + 1000000.0);
    expect_held_cells("with the host output stalled");
    env.host_monitor.ready_percent = 100;
    env.drain(50000000.0);
    env.model.release_shares();
    expect_held_cells("after the host output took its frames");

    // the low-water mark clears on a write without strobes
    env.bus.read(RegFreeCellsMin, value);
    checks++;
    if (value >= BufferCells) tb_error($sformatf("FREE_CELLS_MIN %0d after the stall", value));
    expect_write(RegFreeCellsMin, 32'h0, 2'b00, "FREE_CELLS_MIN without strobes", 4'b0000);
    expect_read(RegFreeCellsMin, BufferCells, "FREE_CELLS_MIN after a write without strobes");

    // the charges came back with the frames
    env.api.set_be_rate(0, 1, 1'b0, 0, 16384);
    env.host_monitor.ready_percent = 0;
    send_spaced(1, 310, '{600, 60, 60, 60, 60, 60}, $realtime + 1000000.0);
    send_spaced(2, 311, '{60, 100, 60}, $realtime + 2500000.0);
    expect_held_cells("with the host output stalled again");
    env.host_monitor.ready_percent = 100;
    env.drain(50000000.0);
    env.model.release_shares();

    // With 7,858 cells reserved for the TT class of the host port, 2 and 0 for
    // the BE0 class of ports 1 and 2 and 4 for every other pair, the shared pool
    // holds 20 cells, which ports 1 and 2 empty. Port 3 then still gets its own
    // 4 reserved cells.
    env.api.add_stream(stream_mac(314), 12'd1, 314, 0, 9'h100);
    env.api.set_be_rate(0, 3, 1'b0, 0, 16384);
    env.api.set_share(HostPort, ClassTt, 7858, 512);
    env.api.set_share(1, 0, 2, 512);
    env.api.set_share(2, 0, 0, 512);
    env.model.follow_share(1, 0, 2, 512);
    env.model.follow_share(2, 0, 0, 512);
    env.model.follow_share(3, 0, 4, 512);
    env.model.follow_pool = BufferCells - 78 * 4 - 2 - 0 - 7858;
    env.host_monitor.ready_percent = 0;
    send_spaced(1, 310, '{600, 100, 60}, $realtime + 1000000.0);
    send_spaced(2, 311, '{600, 60}, $realtime + 2500000.0);
    send_spaced(3, 314, '{60, 60, 60, 60, 60}, $realtime + 8500000.0);
    expect_held_cells("with the shared pool empty");
    env.host_monitor.ready_percent = 100;
    env.drain(50000000.0);
    env.model.release_shares();
    env.model.follow_pool = -1;
    env.api.set_share(HostPort, ClassTt, 4, 512);
    expect_held_cells("after the pool came back");

    // each bank keeps its own bucket across changes of the active bank
    check_bank_buckets();
    check_classification();
    check_rc_spacing();

    tests.finish_and_check('{310, 311, 312, 313, 314, 315, 320, 321, 322, 330});
    refused_buffer = env.model.count_final(ReasonBuffer);
    refused_rate = env.model.count_final(ReasonBeRate);
    tests.results = $sformatf(
        {
          "%0d frames refused by buffer admission, %0d by the BE rate limit, %0d policed, ",
          "%0d oversize, %0d misses, %0d forwarded"
        },
        refused_buffer,
        refused_rate,
        env.model.count_final(
            ReasonRcPoliced
        ),
        env.model.count_final(
            ReasonOversize
        ),
        env.model.count_final(
            ReasonMiss
        ),
        env.model.count_final(
            ReasonForwarded
        )
    );
    if (refused_buffer != 10 || refused_rate != 6 || env.model.count_final(
            ReasonMiss
        ) != 3 || env.model.count_final(
            ReasonCode
        ) != 1 || env.model.count_final(
            ReasonRcPoliced
        ) != 2)
      tb_error($sformatf(
               {
                 "the model refused %0d, %0d, %0d, %0d and %0d frames, ",
                 "the stimulus is built for 10, 6, 3, 1 and 2"
               },
               refused_buffer,
               refused_rate,
               env.model.count_final(
                   ReasonMiss
               ),
               env.model.count_final(
                   ReasonCode
               ),
               env.model.count_final(
                   ReasonRcPoliced
               )
               ));
  endtask
endclass
