`timescale 1ns / 1ps

module hg_bank_write_tb
  import hg_pkg::*;
#(
    parameter int unsigned SEED = 1
);

  localparam real PERIOD_NS = 1.739;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #(PERIOD_NS / 2.0) clk = ~clk;

  logic          [1:0] writable = 2'b11;

  // stream table commands
  logic                table_start = 1'b0;
  hg_table_req_t       table_command = '0;
  logic          [1:0] table_written;
  logic          [1:0] table_writing;
  logic                table_busy;
  logic                table_done;
  logic                table_refused;
  logic                table_req_valid;
  logic                table_req_ready = 1'b0;
  hg_table_req_t       table_req;
  logic                table_rsp_valid = 1'b0;
  hg_table_rsp_t       table_rsp = '0;

  hg_table_cmd u_table_cmd (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .start_i          (table_start),
      .command_i        (table_command),
      .bank_writable_i  (writable),
      .bank_written_o   (table_written),
      .bank_writing_o   (table_writing),
      .busy_o           (table_busy),
      .done_o           (table_done),
      .refused_o        (table_refused),
      .status_o         (),
      .stream_o         (),
      .result_o         (),
      .table_req_valid_o(table_req_valid),
      .table_req_ready_i(table_req_ready),
      .table_req_o      (table_req),
      .table_rsp_valid_i(table_rsp_valid),
      .table_rsp_i      (table_rsp)
  );

  // BE rate registers
  logic        config_write = 1'b0;
  logic [11:2] config_address = '0;
  logic [ 1:0] rate_written;
  logic        config_error;
  logic        config_refused;

  hg_regs_config u_config (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .write_i        (config_write),
      .write_addr_i   (config_address),
      .write_data_i   (32'h8000_1000),
      .write_strb_i   (4'hF),
      .write_hit_o    (),
      .write_error_o  (config_error),
      .read_i         (1'b0),
      .read_addr_i    ('0),
      .read_hit_o     (),
      .read_data_o    (),
      .arrival_i      ('0),
      .bank_writable_i(writable),
      .bank_written_o (rate_written),
      .refused_o      (config_refused),
      .default_vid_o  (),
      .drr_quantum_o  (),
      .be_rate_o      (),
      .share_o        ()
  );

  // the management block reports both sources to the controller as one vector
  logic [1:0] bank_written;

  assign bank_written = rate_written | table_written;

  // pulses per bank since the last check, and cycles with a stream write
  // in progress
  int written_count[2];
  int writing_count[2];
  int busy_count = 0;
  int refused_count = 0;

  always @(posedge clk) begin
    for (int bank = 0; bank < 2; bank++) begin
      if (bank_written[bank]) written_count[bank]++;
      if (table_writing[bank]) writing_count[bank]++;
    end
    if (table_busy) busy_count++;
    if (table_refused || config_refused) refused_count++;
  end

  int passed = 0;
  int failed = 0;

  task automatic expect_value(string what, int got, int expected);
    if (got == expected) begin
      passed++;
      $display("PASS %s", what);
    end else begin
      failed++;
      $display("FAIL %s: %0d, expected %0d", what, got, expected);
    end
  endtask

  task automatic expect_counts(string what, int bank0, int bank1, int refused);
    expect_value({what, ", bank 0 writes"}, written_count[0], bank0);
    expect_value({what, ", bank 1 writes"}, written_count[1], bank1);
    expect_value({what, ", refusals"}, refused_count, refused);
    written_count = '{0, 0};
    refused_count = 0;
  endtask

  task automatic expect_writing(string what, int bank0, int bank1);
    expect_value({what, ", bank 0 cycles in progress"}, writing_count[0], bank0);
    expect_value({what, ", bank 1 cycles in progress"}, writing_count[1], bank1);
    writing_count = '{0, 0};
    busy_count = 0;
  endtask

  // drive between clock edges so that each request is seen in exactly one cycle
  task automatic start_command(hg_table_op_e op, logic bank);
    table_start = 1'b1;
    table_command = '0;
    table_command.op = op;
    table_command.bank = bank;
    table_command.stream = 12'd7;
    @(negedge clk);
    table_start = 1'b0;
  endtask

  task automatic rate_write(logic bank, logic burst);
    config_write   = 1'b1;
    config_address = 10'((12'h200 + 12'(bank) * 12'h100 + 12'h018 + (burst ? 12'h4 : 12'h0)) >> 2);
    @(negedge clk);
    config_write = 1'b0;
  endtask

  // table side that takes a request after a few cycles and answers later
  task automatic serve_table(int wait_cycles, int answer_cycles);
    while (!table_req_valid) @(negedge clk);
    repeat (wait_cycles) @(negedge clk);
    table_req_ready = 1'b1;
    @(negedge clk);
    table_req_ready = 1'b0;
    repeat (answer_cycles) @(negedge clk);
    table_rsp_valid = 1'b1;
    table_rsp = '{status: HG_TBL_OK, stream: table_req.stream, rec: '0};
    @(negedge clk);
    table_rsp_valid = 1'b0;
  endtask

  initial begin
    void'($urandom(SEED));
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    written_count = '{0, 0};
    writing_count = '{0, 0};
    busy_count = 0;
    refused_count = 0;

    // a stream write is reported when it starts and again when it completes
    fork
      start_command(HG_TBL_STREAM_WRITE, 1'b1);
      serve_table(3, 4);
    join
    repeat (3) @(negedge clk);
    expect_counts("stream write", 0, 2, 0);
    expect_value("stream write busy for its request and answer", int'(busy_count >= 8), 1);
    expect_writing("stream write", 0, busy_count);

    fork
      start_command(HG_TBL_STREAM_WRITE, 1'b0);
      serve_table(2, 0);
    join
    repeat (3) @(negedge clk);
    expect_counts("stream write answered in the next cycle", 2, 0, 0);
    expect_writing("stream write answered in the next cycle", busy_count, 0);

    // reads, inserts and deletes write no bank
    fork
      start_command(HG_TBL_STREAM_READ, 1'b1);
      serve_table(1, 2);
    join
    fork
      start_command(HG_TBL_INSERT, 1'b1);
      serve_table(1, 2);
    join
    repeat (3) @(negedge clk);
    expect_counts("stream read and insert", 0, 0, 0);
    expect_writing("stream read and insert", 0, 0);

    // a locked bank refuses the write and reports no bank write
    writable = 2'b10;
    start_command(HG_TBL_STREAM_WRITE, 1'b0);
    repeat (3) @(negedge clk);
    rate_write(1'b0, 1'b0);
    rate_write(1'b0, 1'b1);
    repeat (3) @(negedge clk);
    expect_counts("locked bank", 0, 0, 3);
    expect_writing("locked bank", 0, 0);
    expect_value("stream table untouched", int'(table_req_valid), 0);

    // BE_RATE and BE_BURST writes of a writable bank
    rate_write(1'b1, 1'b0);
    rate_write(1'b1, 1'b1);
    repeat (3) @(negedge clk);
    expect_counts("rate writes", 0, 2, 0);
    writable = 2'b11;

    // a completion answered with its request, in the cycle of a rate write
    for (int rate_bank = 0; rate_bank < 2; rate_bank++) begin
      fork
        start_command(HG_TBL_STREAM_WRITE, 1'b0);
        begin
          while (!table_req_valid) @(negedge clk);
          table_req_ready = 1'b1;
          table_rsp_valid = 1'b1;
          table_rsp = '{status: HG_TBL_OK, stream: table_req.stream, rec: '0};
          rate_write(1'(rate_bank), 1'b0);
          table_req_ready = 1'b0;
          table_rsp_valid = 1'b0;
        end
      join
      repeat (3) @(negedge clk);
      if (rate_bank == 0) begin
        expect_counts("completion with a rate write to the same bank", 2, 0, 0);
      end else begin
        expect_counts("completion with a rate write to the other bank", 2, 1, 0);
      end
    end

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #1ms;
    $display("FAIL timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
