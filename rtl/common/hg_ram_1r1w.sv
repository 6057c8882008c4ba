module hg_ram_1r1w #(
    parameter  int unsigned DEPTH  = 1024,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              wr_en_i,
    input  logic [ADDR_W-1:0] wr_addr_i,
    input  logic [ WIDTH-1:0] wr_data_i,
    input  logic              rd_en_i,
    input  logic [ADDR_W-1:0] rd_addr_i,
    output logic [ WIDTH-1:0] rd_data_o
);

  `include "hg_assert.svh"

  // registered read data, a read of the address being written returns the
  // old word
  //
  // The array stays at module level, where testbenches and proofs reach it
  // by hierarchical path. Under HG_RAM_MACROS it is unused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WIDTH-1:0] mem[DEPTH];
  /* verilator lint_on UNUSEDSIGNAL */

  // HG_RAM_MACROS selects the register file macros, as in the layout flow.
  // The proofs have no macro views and keep the flop array.
`ifdef HG_RAM_MACROS
  // ASAP7 register file macros, 1R1W with a bit write mask
  localparam int unsigned MACRO_KINDS = 3;
  localparam int unsigned MAX_FLOP_BITS = 4096;

  function automatic int unsigned macro_depth(int unsigned kind);
    case (kind)
      0: return 128;
      1: return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned kind);
    return (kind == 2) ? 46 : 64;
  endfunction

  // cell area in units of 0.001 um2
  function automatic int unsigned macro_area(int unsigned kind);
    case (kind)
      0: return 275188;
      1: return 229324;
      default: return 82413;
    endcase
  endfunction

  // Narrow words are packed several to a macro line and written through the
  // bit mask, which saves most of the macros of a deep narrow RAM.
  function automatic int unsigned fold(int unsigned kind);
    int unsigned line_width = macro_width(kind);
    int unsigned words = 1;
    while (2 * words * WIDTH <= line_width && words < DEPTH) begin
      words = 2 * words;
    end
    return words;
  endfunction

  function automatic int unsigned tile_rows(int unsigned kind);
    int unsigned lines = (DEPTH + fold(kind) - 1) / fold(kind);
    return (lines + macro_depth(kind) - 1) / macro_depth(kind);
  endfunction

  function automatic int unsigned tile_columns(int unsigned kind);
    return (fold(kind) * WIDTH + macro_width(kind) - 1) / macro_width(kind);
  endfunction

  function automatic int unsigned macro_cost(int unsigned kind);
    return tile_rows(kind) * tile_columns(kind) * macro_area(kind);
  endfunction

  function automatic int unsigned cheapest_kind();
    int unsigned best = 0;
    for (int unsigned kind = 1; kind < MACRO_KINDS; kind++) begin
      if (macro_cost(kind) < macro_cost(best)) begin
        best = kind;
      end
    end
    return best;
  endfunction

  localparam bit USE_MACROS = (DEPTH * WIDTH > MAX_FLOP_BITS);
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (!USE_MACROS) begin : g_flops
    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem[wr_addr_i] <= wr_data_i;
      end
      if (rd_en_i) begin
        rd_data_o <= mem[rd_addr_i];
      end
    end
  end

`ifdef HG_RAM_MACROS
  if (USE_MACROS) begin : g_macros
    localparam int unsigned KIND = cheapest_kind();
    localparam int unsigned MACRO_DEPTH = macro_depth(KIND);
    localparam int unsigned MACRO_WIDTH = macro_width(KIND);
    localparam int unsigned FOLD = fold(KIND);
    localparam int unsigned ROWS = tile_rows(KIND);
    localparam int unsigned COLUMNS = tile_columns(KIND);
    localparam int unsigned LANE_BITS = $clog2(FOLD);
    localparam int unsigned LANE_W = (FOLD > 1) ? LANE_BITS : 1;
    localparam int unsigned SLOT_W = $clog2(MACRO_DEPTH);
    localparam int unsigned TILE_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned LINE_W = COLUMNS * MACRO_WIDTH;

    // address split: lane within a line, slot within a macro, tile row
    logic [ADDR_W-1:0] wr_line_addr;
    logic [ADDR_W-1:0] rd_line_addr;
    logic [LANE_W-1:0] wr_lane;
    logic [LANE_W-1:0] rd_lane;
    logic [SLOT_W-1:0] wr_slot;
    logic [SLOT_W-1:0] rd_slot;
    logic [TILE_W-1:0] wr_tile;
    logic [TILE_W-1:0] rd_tile;

    assign wr_line_addr = wr_addr_i >> LANE_BITS;
    assign rd_line_addr = rd_addr_i >> LANE_BITS;
    assign wr_lane = LANE_W'(wr_addr_i) & LANE_W'(FOLD - 1);
    assign rd_lane = LANE_W'(rd_addr_i) & LANE_W'(FOLD - 1);
    assign wr_slot = SLOT_W'(wr_line_addr);
    assign rd_slot = SLOT_W'(rd_line_addr);

    // a RAM no deeper than one macro has no address bits above the slot
    if (ROWS > 1) begin : g_tiles
      assign wr_tile = TILE_W'(wr_line_addr >> SLOT_W);
      assign rd_tile = TILE_W'(rd_line_addr >> SLOT_W);
    end else begin : g_one_tile
      assign wr_tile = '0;
      assign rd_tile = '0;
    end

    // write line and mask
    logic [LINE_W-1:0] wr_line;
    logic [LINE_W-1:0] wr_mask;

    always_comb begin
      wr_line = '0;
      wr_mask = '0;
      for (int unsigned lane = 0; lane < FOLD; lane++) begin
        wr_line[lane*WIDTH+:WIDTH] = wr_data_i;
        if (32'(wr_lane) == lane) begin
          wr_mask[lane*WIDTH+:WIDTH] = '1;
        end
      end
    end

    // Each group of output bits gets its own copy of the registered one-hot
    // row select. A single select register would fan out to every multiplexer
    // input of the line, which pre-placement buffering turns into a long
    // buffer chain on wide deep RAMs.
    localparam int unsigned SELECT_GROUP_W = 32;
    localparam int unsigned SELECT_GROUPS = (LINE_W + SELECT_GROUP_W - 1) / SELECT_GROUP_W;

    logic [         ROWS-1:0]           rd_row_hot;
    logic [SELECT_GROUPS-1:0][ROWS-1:0] rd_row_hot_q;
    logic [       LANE_W-1:0]           rd_lane_q;

    always_comb begin
      for (int unsigned row = 0; row < ROWS; row++) begin
        rd_row_hot[row] = (32'(rd_tile) == row);
      end
    end

    // the read select loads only on a read, so it holds with the macros
    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_lane_q <= rd_lane;
      end
    end

    for (genvar group = 0; group < SELECT_GROUPS; group++) begin : g_hot
      hg_replica_reg #(
          .WIDTH(ROWS)
      ) u_select (
          .clk_i (clk_i),
          .en_i  (rd_en_i),
          .data_i(rd_row_hot),
          .data_o(rd_row_hot_q[group])
      );
    end

    logic [LINE_W-1:0] rd_lines[ROWS];
    logic [LINE_W-1:0] rd_line;

    // The read clock of each row is gated by the row's read enable, so a
    // macro sees a read clock edge only when it reads, and its outputs keep
    // the word read until its next read. A macro's outputs are unknown after
    // a read clock edge without a read.
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic wr_en;
      logic rd_en;
      logic rd_clk;

      assign wr_en = wr_en_i && (wr_tile == TILE_W'(row));
      assign rd_en = rd_en_i && rd_row_hot[row];

      ICGx1_ASAP7_75t_R u_read_gate (
          .CLK (clk_i),
          .ENA (rd_en),
          .SE  (1'b0),
          .GCLK(rd_clk)
      );

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (KIND == 0) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (wr_en),
              .waddr_in (wr_slot),
              .wdata_in (wr_line[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (wr_mask[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rclk     (rd_clk),
              .ren_in   (rd_en),
              .raddr_in (rd_slot),
              .rdata_out(rd_lines[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (wr_en),
              .waddr_in (wr_slot),
              .wdata_in (wr_line[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (wr_mask[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rclk     (rd_clk),
              .ren_in   (rd_en),
              .raddr_in (rd_slot),
              .rdata_out(rd_lines[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .wclk     (clk_i),
              .wen_in   (wr_en),
              .waddr_in (wr_slot),
              .wdata_in (wr_line[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (wr_mask[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rclk     (rd_clk),
              .ren_in   (rd_en),
              .raddr_in (rd_slot),
              .rdata_out(rd_lines[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    // output select, an and-or over the tile rows
    for (genvar group = 0; group < SELECT_GROUPS; group++) begin : g_select
      localparam int unsigned LOW = group * SELECT_GROUP_W;
      localparam int unsigned BITS = (LINE_W - LOW < SELECT_GROUP_W) ? LINE_W - LOW : SELECT_GROUP_W;

      logic [BITS-1:0] line;

      always_comb begin
        line = '0;
        for (int unsigned row = 0; row < ROWS; row++) begin
          line |= rd_lines[row][LOW+:BITS] & {BITS{rd_row_hot_q[group][row]}};
        end
      end

      assign rd_line[LOW+:BITS] = line;
    end

    always_comb begin
      rd_data_o = rd_line[WIDTH-1:0];
      for (int unsigned lane = 1; lane < FOLD; lane++) begin
        if (32'(rd_lane_q) == lane) begin
          rd_data_o = rd_line[lane*WIDTH+:WIDTH];
        end
      end
    end

    `HG_ASSERT(a_rd_data_held, clk_i, 1'b1, !rd_en_i |=> $stable(rd_data_o))
  end
`endif

endmodule
