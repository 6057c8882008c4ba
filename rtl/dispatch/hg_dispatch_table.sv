module hg_dispatch_table
  import hg_pkg::*;
#(
    parameter int unsigned DISPATCH_ENTRIES = HG_DISPATCH_ENTRIES
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic          walk_read_i,
    input  logic          walk_bank_i,
    input  hg_entry_idx_t walk_index_i,
    output logic          walk_data_valid_o,
    output hg_entry_t     walk_data_o,

    input  logic          access_valid_i,
    output logic          access_ready_o,
    input  hg_entry_req_t access_i,
    output logic          access_rsp_valid_o,
    output hg_entry_t     access_rsp_o
);

  `include "hg_assert.svh"

  localparam int unsigned INDEX_W = (DISPATCH_ENTRIES > 1) ? $clog2(DISPATCH_ENTRIES) : 1;
  localparam int unsigned ADDRESS_W = INDEX_W + 1;

  typedef logic [ADDRESS_W-1:0] address_t;

  logic      access_read;
  logic      access_write;
  logic      ram_read;
  address_t  ram_read_address;
  hg_entry_t ram_read_data;
  logic      walk_pending_q;
  logic      access_pending_q;

  // writes never meet the walker, reads give way to it
  assign access_ready_o = access_i.write || !walk_read_i;
  assign access_read = access_valid_i && !access_i.write && !walk_read_i;
  assign access_write = access_valid_i && access_i.write;

  assign ram_read = walk_read_i || access_read;
  assign ram_read_address = walk_read_i ? {walk_bank_i, INDEX_W'(walk_index_i)}
                                        : {access_i.bank, INDEX_W'(access_i.index)};

  hg_ram_1r1w #(
      .DEPTH(2 * DISPATCH_ENTRIES),
      .WIDTH($bits(hg_entry_t))
  ) u_entries (
      .clk_i    (clk_i),
      .wr_en_i  (access_write),
      .wr_addr_i({access_i.bank, INDEX_W'(access_i.index)}),
      .wr_data_i(access_i.entry),
      .rd_en_i  (ram_read),
      .rd_addr_i(ram_read_address),
      .rd_data_o(ram_read_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_pending_q   <= 1'b0;
      access_pending_q <= 1'b0;
    end else begin
      walk_pending_q   <= walk_read_i;
      access_pending_q <= access_read;
    end
  end

  assign walk_data_valid_o  = walk_pending_q;
  assign walk_data_o        = ram_read_data;
  assign access_rsp_valid_o = access_pending_q;
  assign access_rsp_o       = ram_read_data;

  `HG_INVARIANT(a_walk_index_range, clk_i, rst_ni,
                !walk_read_i || 32'(walk_index_i) < DISPATCH_ENTRIES)
  `HG_INVARIANT(a_access_index_range, clk_i, rst_ni,
                !access_valid_i || 32'(access_i.index) < DISPATCH_ENTRIES)
  `HG_INVARIANT(a_one_reader, clk_i, rst_ni, !(walk_pending_q && access_pending_q))
  `HG_ASSERT_NEXT(a_access_held, clk_i, rst_ni, access_valid_i && !access_ready_o,
                  access_valid_i && access_i == $past(access_i))

endmodule
