module hg_counter_ram #(
    parameter  int unsigned ROWS   = 144,
    parameter  int unsigned FIELDS = 2,
    localparam int unsigned ROW_W  = (ROWS > 1) ? $clog2(ROWS) : 1
) (
    input  logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input  logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    output logic sweep_done_o,

    input logic                    op_valid_i,
    input logic [ ROW_W-1:0]       op_row_i,
    input logic [FIELDS-1:0][31:0] op_add_i,
    input logic                    op_capture_i,

    output logic                    capture_valid_o,
    output logic [FIELDS-1:0][63:0] capture_value_o
);

  `include "hg_assert.svh"

  localparam int unsigned WIDTH = FIELDS * 64;

  // clear sweep
  logic             sweeping_q;
  logic [ROW_W-1:0] sweep_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweeping_q  <= 1'b1;
      sweep_row_q <= '0;
    end else if (sweeping_q) begin
      sweep_row_q <= sweep_row_q + 1'b1;
      if (sweep_row_q == ROW_W'(ROWS - 1)) begin
        sweeping_q <= 1'b0;
      end
    end
  end

  assign sweep_done_o = !sweeping_q;

  // stage 0, op registered and ram read issued
  logic                    op_valid_q;
  logic [ ROW_W-1:0]       op_row_q;
  logic [FIELDS-1:0][31:0] op_add_q;
  logic                    op_capture_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q   <= 1'b0;
      op_row_q     <= '0;
      op_add_q     <= '0;
      op_capture_q <= 1'b0;
    end else begin
      op_valid_q   <= op_valid_i;
      op_row_q     <= op_row_i;
      op_add_q     <= op_add_i;
      op_capture_q <= op_capture_i;
    end
  end

  // stage 1, merge with the writes in flight and add the low halves. The forward
  // selects are compared a stage early to keep the row compare off the adder path.
  logic                    read_valid_q;
  logic [ ROW_W-1:0]       read_row_q;
  logic [FIELDS-1:0][31:0] read_add_q;
  logic                    read_capture_q;
  logic                    forward_low_q;
  logic                    forward_written_q;
  logic [ WIDTH-1:0]       ram_data;
  logic                    low_valid_q;
  logic [ ROW_W-1:0]       low_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q      <= 1'b0;
      read_row_q        <= '0;
      read_add_q        <= '0;
      read_capture_q    <= 1'b0;
      forward_low_q     <= 1'b0;
      forward_written_q <= 1'b0;
    end else begin
      read_valid_q      <= op_valid_q;
      read_row_q        <= op_row_q;
      read_add_q        <= op_add_q;
      read_capture_q    <= op_capture_q;
      forward_low_q     <= read_valid_q && (read_row_q == op_row_q);
      forward_written_q <= low_valid_q && (low_row_q == op_row_q);
    end
  end

  logic [FIELDS-1:0][31:0] low_sum_q;
  logic [FIELDS-1:0]       low_carry_q;
  logic [FIELDS-1:0][31:0] high_base_q;
  logic                    low_capture_q;
  logic [FIELDS-1:0][63:0] low_value;

  logic                    written_valid_q;
  logic [ ROW_W-1:0]       written_row_q;
  logic [FIELDS-1:0][63:0] written_value_q;
  logic                    written_capture_q;

  logic [FIELDS-1:0][63:0] base;
  logic [FIELDS-1:0][32:0] low_sum;

  always_comb begin
    for (int field = 0; field < FIELDS; field++) begin
      if (forward_low_q) begin
        base[field] = low_value[field];
      end else if (forward_written_q) begin
        base[field] = written_value_q[field];
      end else begin
        base[field] = ram_data[field*64+:64];
      end
      low_sum[field] = {1'b0, base[field][31:0]} + {1'b0, read_add_q[field]};
    end
  end

  // stage 2, carry into the high halves and write back
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_valid_q   <= 1'b0;
      low_row_q     <= '0;
      low_sum_q     <= '0;
      low_carry_q   <= '0;
      high_base_q   <= '0;
      low_capture_q <= 1'b0;
    end else begin
      low_valid_q   <= read_valid_q;
      low_row_q     <= read_row_q;
      low_capture_q <= read_capture_q;
      for (int field = 0; field < FIELDS; field++) begin
        low_sum_q[field]   <= low_sum[field][31:0];
        low_carry_q[field] <= low_sum[field][32];
        high_base_q[field] <= base[field][63:32];
      end
    end
  end

  always_comb begin
    for (int field = 0; field < FIELDS; field++) begin
      low_value[field] = {high_base_q[field] + 32'(low_carry_q[field]), low_sum_q[field]};
    end
  end

  // stage 3, last written row kept for the read issued during its write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_valid_q   <= 1'b0;
      written_row_q     <= '0;
      written_value_q   <= '0;
      written_capture_q <= 1'b0;
    end else begin
      written_valid_q   <= low_valid_q;
      written_row_q     <= low_row_q;
      written_value_q   <= low_value;
      written_capture_q <= low_capture_q;
    end
  end

  assign capture_valid_o = written_valid_q && written_capture_q;
  assign capture_value_o = written_value_q;

  // counter storage
  logic             ram_write;
  logic [ROW_W-1:0] ram_write_row;
  logic [WIDTH-1:0] ram_write_data;

  assign ram_write      = sweeping_q || low_valid_q;
  assign ram_write_row  = sweeping_q ? sweep_row_q : low_row_q;
  assign ram_write_data = sweeping_q ? '0 : WIDTH'(low_value);

  hg_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i    (clk_i),
      .wr_en_i  (ram_write),
      .wr_addr_i(ram_write_row),
      .wr_data_i(ram_write_data),
      .rd_en_i  (op_valid_q),
      .rd_addr_i(op_row_q),
      .rd_data_o(ram_data)
  );

  `HG_INVARIANT(a_counter_forward_low, clk_i, rst_ni,
                !read_valid_q || forward_low_q == (low_valid_q && low_row_q == read_row_q))
  `HG_INVARIANT(
      a_counter_forward_written, clk_i, rst_ni,
      !read_valid_q || forward_written_q == (written_valid_q && written_row_q == read_row_q))
  `HG_INVARIANT(a_counter_no_op_in_sweep, clk_i, rst_ni, !(sweeping_q && op_valid_i))
  `HG_INVARIANT(a_counter_row_range, clk_i, rst_ni, !op_valid_i || 32'(op_row_i) < ROWS)

endmodule
