module hg_stream_table
  import hg_pkg::*;
#(
    parameter  int unsigned STREAMS = HG_STREAMS,
    localparam int unsigned ADDR_W  = (STREAMS > 1) ? $clog2(STREAMS) : 1
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic                        rd_en_i,
    input  logic                        rd_bank_i,
    input  logic           [ADDR_W-1:0] rd_addr_i,
    output hg_stream_rec_t              rd_data_o,

    input  logic                        aux_rd_en_i,
    input  logic                        aux_rd_bank_i,
    input  logic           [ADDR_W-1:0] aux_rd_addr_i,
    output hg_stream_rec_t              aux_rd_data_o,

    input logic           [       1:0] wr_en_i,
    input logic           [ADDR_W-1:0] wr_addr_i,
    input hg_stream_rec_t              wr_data_i
);

  `include "hg_assert.svh"

  localparam int unsigned REC_W = $bits(hg_stream_rec_t);

  logic [1:0][REC_W-1:0] bank_data;
  logic [1:0]            main_rd;
  logic [1:0]            aux_rd;
  logic                  rd_bank_q;
  logic                  aux_bank_q;

  assign main_rd = {rd_en_i && rd_bank_i, rd_en_i && !rd_bank_i};
  assign aux_rd  = {aux_rd_en_i && aux_rd_bank_i, aux_rd_en_i && !aux_rd_bank_i};

  // the auxiliary read only takes a bank that the main read leaves idle
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic [ADDR_W-1:0] bank_rd_addr;

    assign bank_rd_addr = main_rd[bank] ? rd_addr_i : aux_rd_addr_i;

    hg_ram_1r1w #(
        .DEPTH(STREAMS),
        .WIDTH(REC_W)
    ) u_ram (
        .clk_i    (clk_i),
        .wr_en_i  (wr_en_i[bank]),
        .wr_addr_i(wr_addr_i),
        .wr_data_i(wr_data_i),
        .rd_en_i  (main_rd[bank] || aux_rd[bank]),
        .rd_addr_i(bank_rd_addr),
        .rd_data_o(bank_data[bank])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_bank_q  <= 1'b0;
      aux_bank_q <= 1'b0;
    end else begin
      if (rd_en_i) begin
        rd_bank_q <= rd_bank_i;
      end
      if (aux_rd_en_i) begin
        aux_bank_q <= aux_rd_bank_i;
      end
    end
  end

  assign rd_data_o     = hg_stream_rec_t'(bank_data[rd_bank_q]);
  assign aux_rd_data_o = hg_stream_rec_t'(bank_data[aux_bank_q]);

  `HG_INVARIANT(a_stream_aux_own_bank, clk_i, rst_ni, (main_rd & aux_rd) == 2'b00)

endmodule
