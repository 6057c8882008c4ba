module hg_ram_2clk #(
    parameter  int unsigned DEPTH         = 64,
    parameter  int unsigned WIDTH         = 64,
    parameter  int unsigned MAX_FLOP_BITS = 4096,
    localparam int unsigned ADDR_W        = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk_wr_i,
    input logic              wr_en_i,
    input logic [ADDR_W-1:0] wr_addr_i,
    input logic [ WIDTH-1:0] wr_data_i,

    input  logic              clk_rd_i,
    input  logic              rd_en_i,
    input  logic [ADDR_W-1:0] rd_addr_i,
    output logic [ WIDTH-1:0] rd_data_o
);

  `include "hg_assert.svh"

  // Read data is registered on the read clock and holds while no read is
  // made. The user keeps a read and a write of one word in different cycles
  // of both clocks, because the two clocks may have no phase relation. Arrays
  // of more than MAX_FLOP_BITS bits go onto macros.
  //
  // The array stays at module level, where testbenches and proofs reach it
  // by hierarchical path. Under HG_RAM_MACROS it is unused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WIDTH-1:0] mem[DEPTH];
  /* verilator lint_on UNUSEDSIGNAL */

`ifdef HG_RAM_MACROS
  // ASAP7 register files have separate write and read clocks
  localparam int unsigned MACRO_KINDS = 3;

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

  function automatic int unsigned tile_rows(int unsigned kind);
    return (DEPTH + macro_depth(kind) - 1) / macro_depth(kind);
  endfunction

  function automatic int unsigned tile_columns(int unsigned kind);
    return (WIDTH + macro_width(kind) - 1) / macro_width(kind);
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
    always_ff @(posedge clk_wr_i) begin
      if (wr_en_i) begin
        mem[wr_addr_i] <= wr_data_i;
      end
    end

    always_ff @(posedge clk_rd_i) begin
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
    localparam int unsigned ROWS = tile_rows(KIND);
    localparam int unsigned COLUMNS = tile_columns(KIND);
    localparam int unsigned SLOT_W = $clog2(MACRO_DEPTH);
    localparam int unsigned TILE_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned LINE_W = COLUMNS * MACRO_WIDTH;

    // address split: slot within a macro, tile row
    logic [SLOT_W-1:0] wr_slot;
    logic [SLOT_W-1:0] rd_slot;
    logic [TILE_W-1:0] wr_tile;
    logic [TILE_W-1:0] rd_tile;
    logic [LINE_W-1:0] wr_line;

    assign wr_slot = SLOT_W'(wr_addr_i);
    assign rd_slot = SLOT_W'(rd_addr_i);

    // a RAM no deeper than one macro has no address bits above the slot
    if (ROWS > 1) begin : g_tiles
      assign wr_tile = TILE_W'(wr_addr_i >> SLOT_W);
      assign rd_tile = TILE_W'(rd_addr_i >> SLOT_W);
    end else begin : g_one_tile
      assign wr_tile = '0;
      assign rd_tile = '0;
    end

    assign wr_line = LINE_W'(wr_data_i);

    // the read select loads only on a read, so it holds with the macros
    logic [TILE_W-1:0] rd_tile_q;

    always_ff @(posedge clk_rd_i) begin
      if (rd_en_i) begin
        rd_tile_q <= rd_tile;
      end
    end

    logic [LINE_W-1:0] rd_lines[2**TILE_W];

    // The read clock of each row is gated by the row's read enable, so a
    // macro sees a read clock edge only when it reads, and its outputs keep
    // the word read until its next read. A macro's outputs are unknown after
    // a read clock edge without a read.
    for (genvar row = 0; row < 2 ** TILE_W; row++) begin : g_row
      if (row < ROWS) begin : g_used
        logic wr_en;
        logic rd_en;
        logic rd_clk;

        assign wr_en = wr_en_i && (wr_tile == TILE_W'(row));
        assign rd_en = rd_en_i && (rd_tile == TILE_W'(row));

        ICGx1_ASAP7_75t_R u_read_gate (
            .CLK (clk_rd_i),
            .ENA (rd_en),
            .SE  (1'b0),
            .GCLK(rd_clk)
        );

        for (genvar column = 0; column < COLUMNS; column++) begin : g_column
          if (KIND == 0) begin : g_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (clk_wr_i),
                .wen_in   (wr_en),
                .waddr_in (wr_slot),
                .wdata_in (wr_line[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rclk     (rd_clk),
                .ren_in   (rd_en),
                .raddr_in (rd_slot),
                .rdata_out(rd_lines[row][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else if (KIND == 1) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (clk_wr_i),
                .wen_in   (wr_en),
                .waddr_in (wr_slot),
                .wdata_in (wr_line[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rclk     (rd_clk),
                .ren_in   (rd_en),
                .raddr_in (rd_slot),
                .rdata_out(rd_lines[row][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else begin : g_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (clk_wr_i),
                .wen_in   (wr_en),
                .waddr_in (wr_slot),
                .wdata_in (wr_line[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rclk     (rd_clk),
                .ren_in   (rd_en),
                .raddr_in (rd_slot),
                .rdata_out(rd_lines[row][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        end
      end else begin : g_unused
        assign rd_lines[row] = '0;
      end
    end

    assign rd_data_o = rd_lines[rd_tile_q][WIDTH-1:0];

    `HG_ASSERT(a_rd_data_held, clk_rd_i, 1'b1, !rd_en_i |=> $stable(rd_data_o))
  end
`endif

  `HG_ASSERT(a_wr_addr_range, clk_wr_i, 1'b1, !wr_en_i || 32'(wr_addr_i) < DEPTH)
  `HG_ASSERT(a_rd_addr_range, clk_rd_i, 1'b1, !rd_en_i || 32'(rd_addr_i) < DEPTH)

  if (DEPTH < 2) begin : g_bad_depth
    $error("hg_ram_2clk: DEPTH must be at least 2");
  end

  // the flow refuses a memory of more than 4,096 bits
  if (MAX_FLOP_BITS > 4096) begin : g_bad_flop_bits
    $error("hg_ram_2clk: MAX_FLOP_BITS must be at most 4096");
  end

endmodule
