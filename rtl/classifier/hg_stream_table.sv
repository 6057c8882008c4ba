module hg_stream_table
  import hg_pkg::*;
#(
    parameter  int unsigned STREAMS = HG_STREAMS,
    localparam int unsigned ADDR_W  = (STREAMS > 1) ? $clog2(STREAMS) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                        rd_en_i,
    input  logic                        rd_bank_i,
    input  logic           [ADDR_W-1:0] rd_addr_i,
    output hg_stream_rec_t              rd_data_o,

    input logic           [       1:0] wr_en_i,
    input logic           [ADDR_W-1:0] wr_addr_i,
    input hg_stream_rec_t              wr_data_i
);

  `include "hg_assert.svh"

  localparam int unsigned REC_W = $bits(hg_stream_rec_t);

  logic [1:0][REC_W-1:0] bank_data;
  logic [1:0]            bank_rd_en;
  logic                  rd_bank_q;

  assign bank_rd_en = {rd_en_i && rd_bank_i, rd_en_i && !rd_bank_i};

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    hg_ram_1r1w #(
        .DEPTH(STREAMS),
        .WIDTH(REC_W)
    ) u_ram (
        .clk_i    (clk_i),
        .wr_en_i  (wr_en_i[bank]),
        .wr_addr_i(wr_addr_i),
        .wr_data_i(wr_data_i),
        .rd_en_i  (bank_rd_en[bank]),
        .rd_addr_i(rd_addr_i),
        .rd_data_o(bank_data[bank])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_bank_q <= 1'b0;
    end else if (rd_en_i) begin
      rd_bank_q <= rd_bank_i;
    end
  end

  assign rd_data_o = hg_stream_rec_t'(bank_data[rd_bank_q]);

endmodule
