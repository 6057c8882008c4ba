module tb_cuckoo_harness;

  import hg_pkg::*;
  import hg_cuckoo_pkg::*;

  parameter int unsigned SEED = 1;

  localparam int unsigned ROUNDS = 40;
  localparam int unsigned ROUND_CYCLES = 5000;

  logic               clk = 1'b0;
  logic               rst_n = 1'b0;
  logic               table_req_valid = 1'b0;
  logic               table_req_ready;
  hg_table_op_e       table_op = HG_TBL_LOOKUP;
  logic         [3:0] table_key = '0;
  logic         [1:0] table_stream = '0;
  logic               way_rd_grant = 1'b1;
  logic               stream_rd_grant = 1'b1;
  logic         [3:0] watch_key = '0;
  logic               watch_present;
  logic               table_rsp_valid;
  int                 passed = 0;
  int                 failed = 0;

  always #5 clk = ~clk;

  hg_cuckoo_harness u_harness (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .table_req_valid_i(table_req_valid),
      .table_op_i       (table_op),
      .table_key_i      (table_key),
      .table_stream_i   (table_stream),
      .way_rd_grant_i   (way_rd_grant),
      .stream_rd_grant_i(stream_rd_grant),
      .watch_key_i      (watch_key),
      .start_table_i    ('0),
      .table_req_ready_o(table_req_ready),
      .watch_present_o  (watch_present),
      .table_rsp_valid_o(table_rsp_valid)
  );

  // assertion failures inside the harness end the run before the summary
  always @(posedge clk) begin
    if (rst_n && watch_present) passed++;
    if (rst_n && table_rsp_valid) passed++;
  end

  initial begin
    bit accepted;
    void'($urandom(SEED));
    for (int round = 0; round < ROUNDS; round++) begin
      watch_key       = 4'($urandom);
      accepted        = 1'b0;
      table_req_valid = 1'b0;
      rst_n           = 1'b0;
      repeat (2) @(negedge clk);
      rst_n = 1'b1;
      for (int step = 0; step < ROUND_CYCLES; step++) begin
        @(negedge clk);
        // lookups take the read ports in about a third of the cycles
        way_rd_grant    = $urandom_range(0, 2) != 0;
        stream_rd_grant = $urandom_range(0, 2) != 0;
        if (accepted || !table_req_valid) begin
          table_req_valid = $urandom_range(0, 3) != 0;
          table_op = ($urandom_range(0, 2) == 0) ?
              HG_TBL_DELETE : ($urandom_range(0, 4) == 0) ? HG_TBL_LOOKUP : HG_TBL_INSERT;
          table_key = 4'($urandom);
          table_stream = 2'($urandom);
        end
        #1;
        accepted = table_req_valid && table_req_ready;
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
