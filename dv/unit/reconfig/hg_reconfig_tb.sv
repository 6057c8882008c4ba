`timescale 1ns / 1ps

module hg_reconfig_tb
  import hg_pkg::*;
#(
    parameter int unsigned STREAMS = 64,
    parameter int unsigned DISPATCH_ENTRIES = 16,
    parameter int unsigned SEED = 1
);

  localparam real PERIOD_NS = 1.739;
  localparam longint unsigned CYCLE_LEN = 100000;

  // register offsets and codes, from the register map
  localparam logic [11:0] SchedCommand = 12'hA00;
  localparam logic [11:0] SchedStatus = 12'hA04;
  localparam logic [11:0] CommitCycle = 12'hA08;
  localparam logic [11:0] SchedResult = 12'hA0C;
  localparam logic [11:0] ValidateResult = 12'hA10;
  localparam logic [11:0] ActivatedCycle = 12'hA14;
  localparam logic [11:0] EntrySelect = 12'hA20;
  localparam logic [11:0] EntryOffset = 12'hA24;
  localparam logic [11:0] EntryStream = 12'hA28;
  localparam logic [11:0] EntryCommand = 12'hA2C;
  localparam logic [11:0] EntryStatus = 12'hA30;
  localparam logic [11:0] EntryResOffset = 12'hA34;
  localparam logic [11:0] EntryResStream = 12'hA38;

  localparam int Started = 1;
  localparam int Armed = 2;
  localparam int Activated = 4;
  localparam int Aborted = 5;
  localparam int WritePending = 6;
  localparam int NotStarted = 8;
  localparam int Busy = 9;
  localparam int NotValidated = 10;
  localparam int ShortCycle = 11;
  localparam int Stepped = 12;
  localparam int Unsync = 13;
  localparam int Late = 14;
  localparam int SyncLost = 15;

  localparam int CheckOk = 0;
  localparam int CheckOffset = 1;
  localparam int CheckOrder = 2;
  localparam int CheckSpacing = 3;
  localparam int CheckBoundary = 4;
  localparam int CheckStreamInvalid = 5;
  localparam int CheckNotTt = 6;
  localparam int CheckNotRouted = 7;
  localparam int CheckWindow = 8;
  localparam int CheckDuplicate = 9;
  localparam int CheckInterval = 10;
  localparam int CheckWrap = 11;
  localparam int CheckHostRouted = 12;
  localparam int CheckMissing = 13;
  localparam int CheckTransition = 14;
  localparam int CheckInterrupted = 15;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #(PERIOD_NS / 2.0) clk = ~clk;

  // time base: free running, with steps and loss of sync on request
  real             now_ns = 0.0;
  longint unsigned cycle_len = CYCLE_LEN;
  logic            synced = 1'b1;
  logic            step_request = 1'b0;
  real             step_ns = 0.0;
  int              invalid_cycles = 0;
  hg_timebus_t     timebus;
  logic            step_hold;

  logic            stepped = 1'b0;

  always @(posedge clk) begin
    stepped <= 1'b0;
    if (step_request && !step_hold) begin
      now_ns         <= now_ns + step_ns;
      step_request   <= 1'b0;
      stepped        <= 1'b1;
      invalid_cycles <= 40;
    end else begin
      now_ns <= now_ns + PERIOD_NS;
      if (invalid_cycles > 0) invalid_cycles <= invalid_cycles - 1;
    end
  end

  always_comb begin
    longint unsigned whole_ns;
    whole_ns = longint'($floor(now_ns));
    timebus = '0;
    timebus.now.ns = whole_ns;
    timebus.continuous_ns = whole_ns;
    timebus.cycle_num = hg_cycle_num_t'(whole_ns / cycle_len);
    timebus.cycle_ns = hg_cycle_ns_t'(whole_ns % cycle_len);
    timebus.cycle_len_ns = hg_cycle_ns_t'(cycle_len);
    timebus.cycle_valid = invalid_cycles == 0;
    timebus.synced = synced;
    timebus.stepped = stepped;
  end

  // device under test
  logic                                                control_valid = 1'b0;
  logic                                                control_bank = 1'b0;
  logic                                                control_started = 1'b0;
  logic                                                active_bank;
  logic                                                schedule_started;
  logic           [             1:0]                   bank_writable;
  logic           [             1:0]                   bank_written = '0;
  logic           [             1:0]                   bank_writing = '0;
  logic                                                write_refused;
  logic                                                req_valid = 1'b0;
  logic                                                req_ready;
  hg_reg_req_t                                         req;
  logic                                                rsp_valid;
  hg_reg_rsp_t                                         rsp;
  logic                                                validate_done;
  logic                                                commit_activated;
  logic                                                commit_refused;
  logic                                                init_done;
  hg_epoch_t      [    HG_PORTS-1:0]                   epoch;
  hg_table_info_t [             1:0][HG_MAC_PORTS-1:0] table_info;
  logic           [HG_MAC_PORTS-1:0]                   entry_valid;
  logic           [HG_MAC_PORTS-1:0]                   entry_ready;
  hg_entry_req_t  [HG_MAC_PORTS-1:0]                   entry_req;
  logic           [HG_MAC_PORTS-1:0]                   entry_rsp_valid;
  hg_entry_t      [HG_MAC_PORTS-1:0]                   entry_rsp;
  logic                                                stream_valid;
  logic                                                stream_grant;
  hg_stream_rd_t                                       stream_read;
  logic                                                stream_rsp_valid;
  hg_stream_rec_t                                      stream_rsp;

  hg_reconfig #(
      .STREAMS         (STREAMS),
      .DISPATCH_ENTRIES(DISPATCH_ENTRIES),
      .EPOCH_COPIES    (HG_PORTS)
  ) u_dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .init_done_o          (init_done),
      .timebus_i            (timebus),
      .step_hold_o          (step_hold),
      .control_valid_i      (control_valid),
      .control_active_bank_i(control_bank),
      .control_started_i    (control_started),
      .active_bank_o        (active_bank),
      .schedule_started_o   (schedule_started),
      .bank_writable_o      (bank_writable),
      .bank_written_i       (bank_written),
      .bank_writing_i       (bank_writing),
      .write_refused_o      (write_refused),
      .req_valid_i          (req_valid),
      .req_ready_o          (req_ready),
      .req_i                (req),
      .rsp_valid_o          (rsp_valid),
      .rsp_o                (rsp),
      .validate_done_o      (validate_done),
      .commit_activated_o   (commit_activated),
      .commit_refused_o     (commit_refused),
      .epoch_o              (epoch),
      .table_info_o         (table_info),
      .entry_req_valid_o    (entry_valid),
      .entry_req_ready_i    (entry_ready),
      .entry_req_o          (entry_req),
      .entry_rsp_valid_i    (entry_rsp_valid),
      .entry_rsp_i          (entry_rsp),
      .stream_rd_valid_o    (stream_valid),
      .stream_rd_grant_i    (stream_grant),
      .stream_rd_o          (stream_read),
      .stream_rd_rsp_valid_i(stream_rsp_valid),
      .stream_rd_rsp_i      (stream_rsp)
  );

  // dispatch tables, whose walker takes a read now and then
  for (genvar port = 0; port < HG_MAC_PORTS; port++) begin : g_table
    logic walk;

    always @(posedge clk) walk <= ($urandom % 4) == 0;

    hg_dispatch_table #(
        .DISPATCH_ENTRIES(DISPATCH_ENTRIES)
    ) u_table (
        .clk_i             (clk),
        .rst_ni            (rst_n),
        .walk_read_i       (walk),
        .walk_bank_i       (1'b0),
        .walk_index_i      ('0),
        .walk_data_valid_o (),
        .walk_data_o       (),
        .access_valid_i    (entry_valid[port]),
        .access_ready_o    (entry_ready[port]),
        .access_i          (entry_req[port]),
        .access_rsp_valid_o(entry_rsp_valid[port]),
        .access_rsp_o      (entry_rsp[port])
    );
  end

  // stream table, granted in two cycles of three, answered two cycles later
  hg_stream_rec_t records[2][STREAMS];
  logic [1:0] grant_q;
  hg_stream_rec_t read1_q;
  hg_stream_rec_t read2_q;

  // no grant while held, which keeps a validation running
  logic stream_hold = 1'b0;

  assign stream_grant = stream_valid && !stream_hold && ($urandom % 3 != 0);

  always @(posedge clk) begin
    grant_q <= {grant_q[0], stream_valid && stream_grant};
    read1_q <= records[stream_read.bank][stream_read.stream];
    read2_q <= read1_q;
  end

  assign stream_rsp_valid = grant_q[1];
  assign stream_rsp = read2_q;

  // interrupt pulses seen since the last clear
  int refused_count = 0;
  int activated_count = 0;
  int locked_count = 0;

  always @(posedge clk) begin
    if (commit_refused) refused_count++;
    if (commit_activated) activated_count++;
    if (write_refused) locked_count++;
  end

  // results
  int passed = 0;
  int failed = 0;

  task automatic expect_value(string what, logic [31:0] got, logic [31:0] expected);
    if (got === expected) begin
      passed++;
      $display("PASS %s", what);
    end else begin
      failed++;
      $display("FAIL %s: 0x%08x, expected 0x%08x", what, got, expected);
    end
  endtask

  // register access
  task automatic access (logic write, logic [11:0] address, logic [31:0] data,
                         output hg_reg_rsp_t answer);
    @(posedge clk);
    req_valid <= 1'b1;
    req <= '{write: write, address: address, wdata: data, wstrb: 4'hF};
    do @(posedge clk); while (!req_ready);
    req_valid <= 1'b0;
    while (!rsp_valid) @(posedge clk);
    answer = rsp;
  endtask

  task automatic write_reg(logic [11:0] address, logic [31:0] data, output logic error);
    hg_reg_rsp_t answer;
    access (1'b1, address, data, answer);
    error = answer.error;
  endtask

  task automatic read_reg(logic [11:0] address, output logic [31:0] data);
    hg_reg_rsp_t answer;
    access (1'b0, address, '0, answer);
    data = answer.rdata;
  endtask

  task automatic control(logic bank, logic started);
    @(posedge clk);
    control_valid <= 1'b1;
    control_bank <= bank;
    control_started <= started;
    @(posedge clk);
    control_valid <= 1'b0;
    repeat (3) @(posedge clk);
  endtask

  task automatic write_entry(int bank, int port, int index, int offset, int stream);
    logic error;
    write_reg(EntrySelect, 32'((bank << 24) | (port << 16) | index), error);
    write_reg(EntryOffset, 32'(offset), error);
    write_reg(EntryStream, 32'(stream), error);
    write_reg(EntryCommand, 32'd2, error);
    expect_value($sformatf("entry write bank %0d port %0d index %0d", bank, port, index),
                 32'(error), 0);
  endtask

  task automatic read_entry(int bank, int port, int index, output logic [31:0] offset,
                            output logic [31:0] stream);
    logic error;
    logic [31:0] status;
    write_reg(EntrySelect, 32'((bank << 24) | (port << 16) | index), error);
    write_reg(EntryCommand, 32'd1, error);
    do read_reg(EntryStatus, status); while (status[0]);
    read_reg(EntryResOffset, offset);
    read_reg(EntryResStream, stream);
  endtask

  task automatic set_length(int bank, int port, int length);
    logic error;
    write_reg(12'hA80 + 12'(bank * 32 + port * 4), 32'(length), error);
  endtask

  task automatic validate(int bank, output logic [31:0] result);
    logic error;
    logic [31:0] status;
    write_reg(SchedCommand, 32'(1 | (bank << 8)), error);
    expect_value("VALIDATE accepted", 32'(error), 0);
    do read_reg(SchedStatus, status); while (status[0]);
    read_reg(ValidateResult, result);
  endtask

  task automatic expect_validation(string what, int bank, int code, int port, int index);
    logic [31:0] result;
    validate(bank, result);
    expect_value({what, " code"}, 32'(result[3:0]), 32'(code));
    if (code != CheckOk && code != CheckInterrupted) begin
      expect_value({what, " port"}, 32'(result[15:12]), 32'(port));
      expect_value({what, " index"}, 32'(result[27:16]), 32'(index));
    end
  endtask

  task automatic commit(longint unsigned cycle, output logic [31:0] result);
    logic error;
    write_reg(CommitCycle, 32'(cycle), error);
    write_reg(SchedCommand, 32'd2, error);
    read_reg(SchedResult, result);
  endtask

  function automatic hg_stream_rec_t tt_record(int mask, int open, int close, int max_len);
    hg_stream_rec_t record = '0;
    record.valid        = 1'b1;
    record.tclass       = HG_TC_TT;
    record.port_mask    = 9'(mask);
    record.window_open  = hg_cycle_ns_t'(open);
    record.window_close = hg_cycle_ns_t'(close);
    record.max_len      = hg_len_t'(max_len);
    return record;
  endfunction

  function automatic longint unsigned current_cycle();
    return longint'($floor(now_ns)) / cycle_len;
  endfunction

  // bank writes from the register file, driven between clock edges
  task automatic pulse_written(logic [1:0] banks);
    bank_written = banks;
    @(negedge clk);
    bank_written = '0;
  endtask

  // a stream write in progress, completed in a given commit state
  task automatic completed_in_commit_state(string state, logic [1:0] banks);
    do @(negedge clk); while (u_dut.u_commit.state_q.name() != state);
    bank_writing = '0;
    pulse_written(banks);
  endtask

  task automatic written_in_validator_state(string state, logic [1:0] banks);
    do @(negedge clk); while (u_dut.u_validator.state_q.name() != state);
    pulse_written(banks);
  endtask

  // commit point and take cycles
  longint unsigned cycle_count = 0;
  longint unsigned point_ns = '1;
  longint unsigned point_cycle = 0;
  longint unsigned take_cycle = 0;
  longint unsigned pending_cycle = 0;

  always @(posedge clk) begin
    if (timebus.now.ns < point_ns) point_cycle <= cycle_count + 1;
    if (u_dut.u_regs.write) take_cycle <= cycle_count;
    if (!u_dut.pending) pending_cycle <= cycle_count + 1;
    cycle_count <= cycle_count + 1;
  end

  // abort aimed after the commit point
  task automatic abort_after_point(longint unsigned boundary, int offset, output logic error);
    point_ns = boundary * cycle_len - HG_ACTIVATION_MARGIN_NS;
    do @(posedge clk); while (timebus.now.ns < point_ns);
    repeat (offset - 1) @(posedge clk);
    req_valid <= 1'b1;
    req <= '{write: 1'b1, address: SchedCommand, wdata: 32'd3, wstrb: 4'hF};
    @(posedge clk);
    expect_value("ABORT taken at once", 32'(req_ready), 1);
    req_valid <= 1'b0;
    while (!rsp_valid) @(posedge clk);
    error = rsp.error;
    expect_value($sformatf("ABORT taken %0d cycles after the commit point", offset),
                 32'(take_cycle - point_cycle), 32'(offset));
  endtask

  task automatic wait_retire();
    logic [31:0] status;
    do read_reg(SchedStatus, status); while (status[3]);
  endtask

  initial begin
    logic [31:0] value;
    logic [31:0] offset;
    logic error;
    longint unsigned boundary;
    void'($urandom(SEED));
    foreach (records[bank, stream]) records[bank][stream] = '0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    wait (init_done);
    repeat (3) @(posedge clk);

    // stream 5 to ports 0 and 1, window 10 us to 20 us, 100-byte frames:
    // F = 87 ns, S = 99 ns, interval 10,000 to 20,855 ns
    records[0][5] = tt_record(3, 10000, 20000, 100);

    read_reg(SchedStatus, value);
    expect_value("status after reset", value, 32'h0000_0300);
    control(1'b0, 1'b1);
    read_reg(SchedResult, value);
    expect_value("start of an unvalidated bank refused", value, NotValidated);
    expect_value("start refusal interrupt", 32'(refused_count), 1);
    expect_value("still stopped", 32'(schedule_started), 0);
    commit(current_cycle() + 5, value);
    expect_value("commit while stopped", value, NotStarted);

    // bank 0, checked alone while stopped
    write_entry(0, 0, 0, 99950, 5);
    write_entry(0, 1, 0, 5000, 5);
    set_length(0, 0, 1);
    set_length(0, 1, 1);
    expect_validation("bank 0", 0, CheckOk, 0, 0);
    read_entry(0, 0, 0, offset, value);
    expect_value("entry after the interval has next_cycle 0", 32'(value[16]), 0);
    read_entry(0, 1, 0, offset, value);
    expect_value("entry before the window has next_cycle 1", 32'(value[16]), 1);
    expect_value("entry offset read back", offset, 5000);
    read_reg(12'hAC0, value);
    expect_value("largest gap port 0", value, 32'(CYCLE_LEN - 99));
    read_reg(12'hAC8, value);
    expect_value("largest gap of an empty table", value, 32'h3FFF_FFFF);
    expect_value("table info gap", 32'(table_info[0][1].largest_gap), 32'(CYCLE_LEN - 99));

    // single-entry checks on bank 1 while stopped
    records[1][9] = tt_record(1, 30000, 31000, 64);
    write_entry(1, 0, 0, 50000, 9);
    set_length(1, 0, 1);
    expect_validation("stream 9 alone", 1, CheckOk, 0, 0);
    write_entry(1, 0, 0, 100000, 9);
    expect_validation("offset", 1, CheckOffset, 0, 0);
    write_entry(1, 0, 0, 50000, 8);
    expect_validation("stream invalid", 1, CheckStreamInvalid, 0, 0);
    records[1][8] = tt_record(1, 30000, 31000, 64);
    records[1][8].tclass = HG_TC_RC0;
    expect_validation("not TT", 1, CheckNotTt, 0, 0);
    write_entry(1, 0, 0, 50000, 9);
    records[1][9].port_mask = 9'h002;
    expect_validation("not routed", 1, CheckNotRouted, 0, 0);
    records[1][9] = tt_record(1, 31000, 30000, 64);
    expect_validation("window", 1, CheckWindow, 0, 0);
    records[1][9] = tt_record(1 | 9'h100, 30000, 31000, 64);
    expect_validation("host routed", 1, CheckHostRouted, 8, 9);
    records[1][9] = '0;
    records[1][8] = '0;
    records[1][5] = tt_record(3, 10000, 20000, 100);
    set_length(1, 0, 0);

    // start on bank 0
    control(1'b0, 1'b1);
    read_reg(SchedResult, value);
    expect_value("started", value, Started);
    read_reg(SchedStatus, value);
    expect_value("running", 32'(value[4]), 1);
    expect_value("shadow unvalidated after start", 32'(value[7:6]), 1);
    expect_value("only the shadow writable", 32'(value[9:8]), 2);
    write_reg(12'hA80, 32'd1, error);
    expect_value("active table length locked", 32'(error), 1);
    expect_value("locked write reported", 32'(locked_count), 1);
    write_reg(12'hA80 + 12'h020, 32'(DISPATCH_ENTRIES + 1), error);
    expect_value("length above the table refused", 32'(error), 1);
    expect_value("length above the table is no locked write", 32'(locked_count), 1);
    write_reg(EntrySelect, 32'h0000_0003, error);
    write_reg(EntryCommand, 32'd2, error);
    expect_value("active entry write refused", 32'(error), 1);
    expect_value("locked entry write reported", 32'(locked_count), 2);
    write_reg(EntrySelect, 32'h0100_0003, error);
    write_reg(EntryCommand, 32'd1, error);
    expect_value("shadow entry read while running", 32'(error), 0);
    expect_value("entry read is no locked write", 32'(locked_count), 2);
    read_reg(EntryStatus, value);
    while (value[0]) read_reg(EntryStatus, value);
    if (DISPATCH_ENTRIES < 1024) begin
      write_reg(EntrySelect, 32'(DISPATCH_ENTRIES), error);
      write_reg(EntryCommand, 32'd1, error);
      expect_value("entry index out of range", 32'(error), 1);
    end
    write_reg(EntrySelect, 32'd0, error);
    write_reg(EntryCommand, 32'd0, error);
    expect_value("entry command 0 refused", 32'(error), 1);

    // shadow checks against the running bank 0
    write_entry(1, 0, 0, 40000, 5);
    write_entry(1, 1, 0, 30000, 5);
    set_length(1, 0, 1);
    set_length(1, 1, 1);
    expect_validation("transition", 1, CheckTransition, 1, 5);
    write_entry(1, 1, 0, 2000, 5);
    write_entry(1, 1, 1, 5000, 5);
    set_length(1, 1, 2);
    expect_validation("duplicate", 1, CheckDuplicate, 1, 1);
    records[1][6] = tt_record(2, 59000, 59500, 64);
    write_entry(1, 1, 1, 60000, 6);
    expect_validation("interval", 1, CheckInterval, 1, 1);
    records[1][6] = tt_record(2, 40000, 50000, 64);
    write_entry(1, 1, 0, 5000, 5);
    write_entry(1, 1, 1, 5050, 6);
    expect_validation("spacing", 1, CheckSpacing, 1, 1);
    write_entry(1, 1, 1, 4000, 6);
    expect_validation("order", 1, CheckOrder, 1, 1);
    set_length(1, 1, 1);
    expect_validation("missing", 1, CheckMissing, 1, 6);
    records[1][6] = '0;
    write_entry(1, 0, 0, 30, 5);
    expect_validation("boundary", 1, CheckBoundary, 0, 0);
    records[1][7] = tt_record(1, 50000, 60000, 100);
    write_entry(1, 0, 0, 60, 5);
    write_entry(1, 0, 1, 99990, 7);
    set_length(1, 0, 2);
    expect_validation("wrap", 1, CheckWrap, 0, 1);
    records[1][7] = '0;
    set_length(1, 0, 1);
    write_entry(1, 0, 0, 40000, 5);
    fork
      begin
        repeat (20) @(negedge clk);
        pulse_written(2'b10);
      end
      expect_validation("interrupted", 1, CheckInterrupted, 0, 0);
    join
    fork
      written_in_validator_state("VAL_FINISH", 2'b10);
      expect_validation("write in the last validation cycle", 1, CheckInterrupted, 0, 0);
    join
    expect_validation("shadow", 1, CheckOk, 0, 0);
    read_reg(12'hAE0, value);
    expect_value("largest gap of the shadow port 0", value, 32'(CYCLE_LEN - 99));

    // stream writes in progress at a commit or a validation, completed while
    // the commit is evaluated, and still running
    refused_count = 0;
    bank_writing  = 2'b10;
    fork
      completed_in_commit_state("COMMIT_LOAD", 2'b10);
      commit(current_cycle() + 3, value);
    join
    expect_value("write completing in the commit's load cycle", value, WritePending);
    expect_validation("shadow after a load-cycle completion", 1, CheckOk, 0, 0);
    bank_writing = 2'b10;
    fork
      completed_in_commit_state("COMMIT_EVAL", 2'b10);
      commit(current_cycle() + 3, value);
    join
    expect_value("write completing in the commit's evaluation cycle", value, WritePending);
    read_reg(SchedStatus, value);
    expect_value("no commit armed after a pending write", 32'(value[2:1]), 0);
    expect_validation("shadow after an evaluation-cycle completion", 1, CheckOk, 0, 0);
    bank_writing = 2'b10;
    commit(current_cycle() + 3, value);
    expect_value("write still in progress", value, WritePending);
    write_reg(SchedCommand, 32'h101, error);
    expect_value("validation refused during a stream write", 32'(error), 1);
    read_reg(SchedStatus, value);
    expect_value("no validation during a stream write", 32'(value[0]), 0);
    expect_value("shadow still validated", 32'(value[7]), 1);
    bank_writing = 2'b01;
    write_reg(SchedCommand, 32'h101, error);
    expect_value("validation refused during a stream write to the other bank", 32'(error), 1);
    bank_writing = 2'b00;
    expect_value("commit refusals reported", 32'(refused_count), 3);

    // an entry write held back by a validation
    stream_hold = 1'b1;
    write_reg(SchedCommand, 32'h101, error);
    write_entry(1, 0, 0, 40000, 5);
    read_reg(EntryStatus, value);
    expect_value("entry write held", 32'(value[0]), 1);
    commit(current_cycle() + 3, value);
    expect_value("commit during an entry write", value, WritePending);
    stream_hold = 1'b0;
    do read_reg(EntryStatus, value); while (value[0]);
    read_reg(SchedStatus, value);
    expect_value("validation ended with the entry write", 32'(value[0]), 0);
    read_reg(ValidateResult, value);
    expect_value("validation interrupted by the entry write", 32'(value[3:0]), CheckInterrupted);
    expect_validation("shadow after the entry write", 1, CheckOk, 0, 0);

    // commit refusals
    commit(current_cycle(), value);
    expect_value("late commit", value, Late);
    synced = 1'b0;
    commit(current_cycle() + 3, value);
    expect_value("unsynchronized commit", value, Unsync);
    synced = 1'b1;
    cycle_len = 4000;
    repeat (4) @(posedge clk);
    read_reg(SchedStatus, value);
    expect_value("length change clears both banks", 32'(value[7:6]), 0);
    commit(current_cycle() + 3, value);
    expect_value("validated state gone", value, NotValidated);
    cycle_len = CYCLE_LEN;
    repeat (4) @(posedge clk);
    expect_validation("shadow again", 1, CheckOk, 0, 0);

    // an armed commit refused by a step, then by loss of sync
    commit(current_cycle() + 3, value);
    expect_value("armed", value, Armed);
    commit(current_cycle() + 4, value);
    expect_value("second commit busy", value, Busy);
    read_reg(SchedStatus, value);
    expect_value("armed state kept", 32'(value[1]), 1);
    expect_value("shadow locked while armed", 32'(value[9:8]), 0);
    step_ns = 1000.0;
    step_request = 1'b1;
    repeat (60) @(posedge clk);
    read_reg(SchedResult, value);
    expect_value("stepped", value, Stepped);
    commit(current_cycle() + 3, value);
    expect_value("armed again", value, Armed);
    synced = 1'b0;
    repeat (8) @(posedge clk);
    synced = 1'b1;
    read_reg(SchedResult, value);
    expect_value("sync lost", value, SyncLost);

    // abort, then an activation with a step held across it
    commit(current_cycle() + 3, value);
    write_reg(SchedCommand, 32'd3, error);
    expect_value("abort accepted", 32'(error), 0);
    read_reg(SchedResult, value);
    expect_value("aborted", value, Aborted);
    write_reg(SchedCommand, 32'd3, error);
    expect_value("abort without a commit", 32'(error), 1);

    // abort around the commit point
    boundary = current_cycle() + 2;
    commit(boundary, value);
    abort_after_point(boundary, 2, error);
    expect_value("ABORT two cycles after the commit point wins", 32'(error), 0);
    read_reg(SchedResult, value);
    expect_value("aborted after the commit point", value, Aborted);
    expect_value("not pending after a winning ABORT", 32'(u_dut.pending), 0);
    activated_count = 0;
    boundary = current_cycle() + 2;
    commit(boundary, value);
    expect_value("armed for activation", value, Armed);
    abort_after_point(boundary, 3, error);
    expect_value("ABORT three cycles after the commit point refused", 32'(error), 1);
    expect_value("pending three cycles after the commit point", 32'(pending_cycle - point_cycle),
                 3);
    wait (u_dut.pending);
    step_ns = 500.0;
    step_request = 1'b1;
    repeat (20) @(posedge clk);
    expect_value("step held while pending", 32'(step_request), 1);
    wait (activated_count == 1);
    repeat (4) @(posedge clk);
    read_reg(SchedResult, value);
    expect_value("activated", value, Activated);
    read_reg(SchedStatus, value);
    expect_value("bank 1 active", 32'(value[5]), 1);
    expect_value("retiring", 32'(value[3]), 1);
    expect_value("retired bank unvalidated", 32'(value[7:6]), 2);
    expect_value("no bank writable while retiring", 32'(value[9:8]), 0);
    expect_value("held step applied after the flip", 32'(step_request), 0);
    for (int port = 1; port < HG_PORTS; port++) begin
      expect_value($sformatf("epoch copy %0d", port), 32'(epoch[port] == epoch[0]), 1);
    end
    read_reg(ActivatedCycle, value);
    expect_value("activated cycle", 32'(value == 32'(epoch[0].since_cycle)), 1);
    expect_value("since held while retiring", 32'(epoch[0].since_held), 1);
    wait_retire();
    repeat (4) @(posedge clk);
    expect_value("since released after retiring", 32'(epoch[0].since_held), 0);
    read_reg(SchedStatus, value);
    expect_value("old bank writable after retiring", 32'(value[9:8]), 1);

    // the retired bank comes back after validation against bank 1
    expect_validation("bank 0 against bank 1", 0, CheckOk, 0, 0);
    control(1'b1, 1'b0);
    read_reg(SchedStatus, value);
    expect_value("stopped with both writable", 32'(value[9:8]), 3);

    // writes to both banks in one cycle, and a write as a validation completes
    expect_validation("bank 1 while stopped", 1, CheckOk, 0, 0);
    read_reg(SchedStatus, value);
    expect_value("both banks validated", 32'(value[7:6]), 3);
    @(negedge clk);
    pulse_written(2'b11);
    read_reg(SchedStatus, value);
    expect_value("one cycle's writes clear both banks", 32'(value[7:6]), 0);
    fork
      begin
        do @(negedge clk); while (!validate_done);
        pulse_written(2'b01);
      end
      expect_validation("write as the validation completes", 0, CheckOk, 0, 0);
    join
    read_reg(SchedStatus, value);
    expect_value("write in the completion cycle clears the result", 32'(value[6]), 0);

    // full tables in both banks: 1,024 streams on every port, 97 ns apart,
    // each entry just ahead of its window; loaded through the RAM model
    if (DISPATCH_ENTRIES == 1024 && STREAMS >= 1024) begin
      realtime started_ns;
      foreach (records[bank, stream]) records[bank][stream] = '0;
      for (int i = 0; i < 1024; i++) begin
        hg_entry_t entry;
        entry = '{offset: hg_cycle_ns_t'(i * 97), stream: hg_stream_t'(i), next_cycle: 1'b0};
        for (int bank = 0; bank < 2; bank++) begin
          records[bank][i] = tt_record(9'h0FF, i * 97 + 1, i * 97 + 11, 64);
          g_table[0].u_table.u_entries.mem[bank*1024+i] = entry;
          g_table[1].u_table.u_entries.mem[bank*1024+i] = entry;
          g_table[2].u_table.u_entries.mem[bank*1024+i] = entry;
          g_table[3].u_table.u_entries.mem[bank*1024+i] = entry;
          g_table[4].u_table.u_entries.mem[bank*1024+i] = entry;
          g_table[5].u_table.u_entries.mem[bank*1024+i] = entry;
          g_table[6].u_table.u_entries.mem[bank*1024+i] = entry;
          g_table[7].u_table.u_entries.mem[bank*1024+i] = entry;
        end
      end
      for (int port = 0; port < HG_MAC_PORTS; port++) begin
        set_length(0, port, 1024);
        set_length(1, port, 1024);
      end
      started_ns = $realtime;
      expect_validation("full bank 0", 0, CheckOk, 0, 0);
      $display("validation of full tables while stopped: %0.1f us",
               ($realtime - started_ns) / 1000.0);
      read_entry(0, 7, 1023, offset, value);
      expect_value("last entry of a full table has next_cycle 1", 32'(value[16]), 1);
      read_reg(12'hADC, value);
      expect_value("largest gap of a full table", value, 32'(CYCLE_LEN - 1023 * 97 - 70));
      control(1'b0, 1'b1);
      started_ns = $realtime;
      expect_validation("full bank 1 against bank 0", 1, CheckOk, 0, 0);
      $display("validation of a full shadow bank while running: %0.1f us",
               ($realtime - started_ns) / 1000.0);
      control(1'b0, 1'b0);
    end

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #50ms;
    $display("FAIL timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
