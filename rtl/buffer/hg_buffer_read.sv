module hg_buffer_read
  import hg_pkg::*;
#(
    parameter  int unsigned CELLS   = HG_CELLS,
    localparam int unsigned BEAT_AW = $clog2(2 * CELLS)
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic     init_wr_i,
    input hg_cell_t init_cell_i,
    input logic     desc_wr_valid_i,
    input hg_cell_t desc_wr_handle_i,
    input hg_desc_t desc_wr_i,

    input  logic     [HG_PORTS-1:0] desc_rd_valid_i,
    output logic     [HG_PORTS-1:0] desc_rd_ready_o,
    input  hg_cell_t [HG_PORTS-1:0] desc_rd_handle_i,
    output logic     [HG_PORTS-1:0] desc_rd_rsp_valid_o,
    output hg_desc_t                desc_rd_rsp_o,

    input  logic          [ HG_PORTS-1:0] data_rd_valid_i,
    output logic          [ HG_PORTS-1:0] data_rd_ready_o,
    input  hg_beat_addr_t [ HG_PORTS-1:0] data_rd_addr_i,
    output logic          [ HG_PORTS-1:0] data_rd_rsp_valid_o,
    output logic          [HG_BEAT_W-1:0] data_rd_data_o,
    output logic                          data_rd_error_o,

    output logic                     ram_rd_o,
    output logic [      BEAT_AW-1:0] ram_rd_addr_o,
    input  logic [HG_ECC_BEAT_W-1:0] ram_rd_word_i,

    output logic          ecc_valid_o,
    output hg_ecc_event_t ecc_event_o
);

  `include "hg_assert.svh"

  localparam int unsigned CELL_AW = $clog2(CELLS);
  localparam int unsigned LANES = HG_BEAT_W / 64;
  localparam int unsigned LANE_CODE_W = HG_ECC_BEAT_W / LANES;
  localparam int unsigned DESC_W = $bits(hg_desc_t);

  // descriptors
  logic     [HG_PORTS-1:0] desc_grant;
  hg_port_t                desc_grant_port;
  hg_cell_t                desc_grant_handle;
  logic                    desc_grant_any;
  logic                    desc_read_q;
  hg_port_t                desc_port_q;
  hg_cell_t                desc_handle_q;
  logic                    desc_data_q;
  hg_port_t                desc_data_port_q;
  hg_desc_t                desc_fetched;

  hg_buffer_arbiter #(
      .REQUESTS(HG_PORTS)
  ) u_desc_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (desc_rd_valid_i),
      .grant_o      (desc_grant),
      .grant_index_o(desc_grant_port),
      .grant_any_o  (desc_grant_any)
  );

  assign desc_rd_ready_o = desc_grant;

  // the granted port's handle and address are taken through the one-hot
  // grant, which is ready before the grant index
  always_comb begin
    desc_grant_handle = '0;
    for (int unsigned port = 0; port < HG_PORTS; port++) begin
      desc_grant_handle |= desc_grant[port] ? desc_rd_handle_i[port] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_read_q         <= 1'b0;
      desc_port_q         <= '0;
      desc_handle_q       <= '0;
      desc_data_q         <= 1'b0;
      desc_data_port_q    <= '0;
      desc_rd_rsp_valid_o <= '0;
      desc_rd_rsp_o       <= '0;
    end else begin
      desc_read_q         <= desc_grant_any;
      desc_port_q         <= desc_grant_port;
      desc_handle_q       <= desc_grant_handle;
      desc_data_q         <= desc_read_q;
      desc_data_port_q    <= desc_port_q;
      desc_rd_rsp_valid_o <= '0;
      if (desc_data_q) desc_rd_rsp_valid_o[desc_data_port_q] <= 1'b1;
      desc_rd_rsp_o <= desc_fetched;
    end
  end

  // a read is made the cycle after the request is granted, so it sees a
  // write to the same handle in the cycle of the request
  hg_ram_1r1w #(
      .DEPTH(CELLS),
      .WIDTH(DESC_W)
  ) u_desc_ram (
      .clk_i    (clk_i),
      .wr_en_i  (init_wr_i || desc_wr_valid_i),
      .wr_addr_i(init_wr_i ? init_cell_i[CELL_AW-1:0] : desc_wr_handle_i[CELL_AW-1:0]),
      .wr_data_i(init_wr_i ? '0 : desc_wr_i),
      .rd_en_i  (desc_read_q),
      .rd_addr_i(desc_handle_q[CELL_AW-1:0]),
      .rd_data_o(desc_fetched)
  );

  // beats
  logic          [HG_PORTS-1:0] data_grant;
  hg_port_t                     data_grant_port;
  hg_beat_addr_t                data_grant_addr;
  logic                         data_grant_any;

  hg_buffer_arbiter #(
      .REQUESTS(HG_PORTS)
  ) u_data_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (data_rd_valid_i),
      .grant_o      (data_grant),
      .grant_index_o(data_grant_port),
      .grant_any_o  (data_grant_any)
  );

  assign data_rd_ready_o = data_grant;

  always_comb begin
    data_grant_addr = '0;
    for (int unsigned port = 0; port < HG_PORTS; port++) begin
      data_grant_addr |= data_grant[port] ? data_rd_addr_i[port] : '0;
    end
  end

  typedef struct packed {
    logic          valid;
    hg_port_t      port;
    hg_beat_addr_t addr;
  } data_tag_t;

  data_tag_t read_q;
  data_tag_t fetched_q;
  data_tag_t decoded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q    <= '0;
      fetched_q <= '0;
      decoded_q <= '0;
    end else begin
      read_q.valid <= data_grant_any;
      read_q.port  <= data_grant_port;
      read_q.addr  <= data_grant_addr;
      fetched_q    <= read_q;
      decoded_q    <= fetched_q;
    end
  end

  assign ram_rd_o      = read_q.valid;
  assign ram_rd_addr_o = read_q.addr[BEAT_AW-1:0];

  logic [HG_BEAT_W-1:0]      lane_data;
  logic [    LANES-1:0][7:0] lane_syndrome;
  logic [    LANES-1:0]      lane_corrected;
  logic [    LANES-1:0]      lane_uncorrectable;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic decoded_valid;

    hg_secded_dec #(
        .DATA_W(64)
    ) u_decoder (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .valid_i        (fetched_q.valid),
        .code_i         (ram_rd_word_i[LANE_CODE_W*lane+:LANE_CODE_W]),
        .valid_o        (decoded_valid),
        .data_o         (lane_data[64*lane+:64]),
        .syndrome_o     (lane_syndrome[lane]),
        .corrected_o    (lane_corrected[lane]),
        .uncorrectable_o(lane_uncorrectable[lane])
    );

    `HG_INVARIANT(a_decoder_aligned, clk_i, rst_ni, decoded_valid == decoded_q.valid)
  end

  // response and error report, the first lane in error gives the syndrome
  logic [7:0] first_syndrome;

  always_comb begin
    first_syndrome = '0;
    for (int unsigned lane = LANES; lane >= 1; lane--) begin
      if (lane_corrected[lane-1] || lane_uncorrectable[lane-1])
        first_syndrome = lane_syndrome[lane-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_rd_rsp_valid_o <= '0;
      data_rd_data_o      <= '0;
      data_rd_error_o     <= 1'b0;
      ecc_valid_o         <= 1'b0;
      ecc_event_o         <= '0;
    end else begin
      data_rd_rsp_valid_o <= '0;
      if (decoded_q.valid) data_rd_rsp_valid_o[decoded_q.port] <= 1'b1;
      data_rd_data_o            <= lane_data;
      data_rd_error_o           <= |lane_uncorrectable;
      ecc_valid_o               <= |(lane_corrected | lane_uncorrectable);
      ecc_event_o.ram           <= HG_RAM_DATA;
      ecc_event_o.uncorrectable <= |lane_uncorrectable;
      ecc_event_o.address       <= 18'(decoded_q.addr);
      ecc_event_o.syndrome      <= first_syndrome;
    end
  end

  `HG_ASSERT(a_desc_write_alone, clk_i, rst_ni, !(init_wr_i && desc_wr_valid_i))

endmodule
