module hg_axil_slave (
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic enable_i,

    input  logic [15:0] s_axil_awaddr_i,
    input  logic        s_axil_awvalid_i,
    output logic        s_axil_awready_o,
    input  logic [31:0] s_axil_wdata_i,
    input  logic [ 3:0] s_axil_wstrb_i,
    input  logic        s_axil_wvalid_i,
    output logic        s_axil_wready_o,
    output logic [ 1:0] s_axil_bresp_o,
    output logic        s_axil_bvalid_o,
    input  logic        s_axil_bready_i,
    input  logic [15:0] s_axil_araddr_i,
    input  logic        s_axil_arvalid_i,
    output logic        s_axil_arready_o,
    output logic [31:0] s_axil_rdata_o,
    output logic [ 1:0] s_axil_rresp_o,
    output logic        s_axil_rvalid_o,
    input  logic        s_axil_rready_i,

    output logic        write_valid_o,
    input  logic        write_ready_i,
    output logic [15:0] write_addr_o,
    output logic [31:0] write_data_o,
    output logic [ 3:0] write_strb_o,
    input  logic        write_error_i,

    output logic        read_valid_o,
    input  logic        read_ready_i,
    output logic [15:0] read_addr_o,
    input  logic [31:0] read_data_i,
    input  logic        read_error_i
);

  `include "hg_assert.svh"

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic        aw_held_q;
  logic [15:0] aw_addr_q;
  logic        w_held_q;
  logic [31:0] w_data_q;
  logic [ 3:0] w_strb_q;
  logic        b_valid_q;
  logic [ 1:0] b_resp_q;
  logic        ar_held_q;
  logic [15:0] ar_addr_q;
  logic        r_valid_q;
  logic [31:0] r_data_q;
  logic [ 1:0] r_resp_q;

  // channel handshakes
  logic        aw_take;
  logic        w_take;
  logic        ar_take;
  logic        write_done;
  logic        read_done;

  assign s_axil_awready_o = enable_i && !aw_held_q;
  assign s_axil_wready_o  = enable_i && !w_held_q;
  assign s_axil_arready_o = enable_i && !ar_held_q && !r_valid_q;

  assign aw_take          = s_axil_awvalid_i && s_axil_awready_o;
  assign w_take           = s_axil_wvalid_i && s_axil_wready_o;
  assign ar_take          = s_axil_arvalid_i && s_axil_arready_o;

  assign write_valid_o    = aw_held_q && w_held_q && !b_valid_q;
  assign write_addr_o     = aw_addr_q;
  assign write_data_o     = w_data_q;
  assign write_strb_o     = w_strb_q;
  assign write_done       = write_valid_o && write_ready_i;

  assign read_valid_o     = ar_held_q;
  assign read_addr_o      = ar_addr_q;
  assign read_done        = read_valid_o && read_ready_i;

  // write channels
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_held_q <= 1'b0;
      aw_addr_q <= '0;
      w_held_q  <= 1'b0;
      w_data_q  <= '0;
      w_strb_q  <= '0;
      b_valid_q <= 1'b0;
      b_resp_q  <= RESP_OKAY;
    end else begin
      if (aw_take) begin
        aw_held_q <= 1'b1;
        aw_addr_q <= s_axil_awaddr_i;
      end else if (write_done) begin
        aw_held_q <= 1'b0;
      end
      if (w_take) begin
        w_held_q <= 1'b1;
        w_data_q <= s_axil_wdata_i;
        w_strb_q <= s_axil_wstrb_i;
      end else if (write_done) begin
        w_held_q <= 1'b0;
      end
      if (write_done) begin
        b_valid_q <= 1'b1;
        b_resp_q  <= write_error_i ? RESP_SLVERR : RESP_OKAY;
      end else if (s_axil_bready_i) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  // read channels
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_held_q <= 1'b0;
      ar_addr_q <= '0;
      r_valid_q <= 1'b0;
      r_data_q  <= '0;
      r_resp_q  <= RESP_OKAY;
    end else begin
      if (ar_take) begin
        ar_held_q <= 1'b1;
        ar_addr_q <= s_axil_araddr_i;
      end else if (read_done) begin
        ar_held_q <= 1'b0;
      end
      if (read_done) begin
        r_valid_q <= 1'b1;
        r_data_q  <= read_error_i ? '0 : read_data_i;
        r_resp_q  <= read_error_i ? RESP_SLVERR : RESP_OKAY;
      end else if (s_axil_rready_i) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  assign s_axil_bvalid_o = b_valid_q;
  assign s_axil_bresp_o  = b_resp_q;
  assign s_axil_rvalid_o = r_valid_q;
  assign s_axil_rdata_o  = r_data_q;
  assign s_axil_rresp_o  = r_resp_q;

  `HG_INVARIANT(a_axil_aw_take_free, clk_i, rst_ni, !(aw_take && aw_held_q))
  `HG_INVARIANT(a_axil_w_take_free, clk_i, rst_ni, !(w_take && w_held_q))
  `HG_INVARIANT(a_axil_ar_after_r, clk_i, rst_ni, !(ar_held_q && r_valid_q))
  `HG_ASSERT(a_axil_b_held, clk_i, rst_ni,
             s_axil_bvalid_o && !s_axil_bready_i |=> s_axil_bvalid_o && $stable(s_axil_bresp_o))
  `HG_ASSERT(a_axil_r_held, clk_i, rst_ni,
             s_axil_rvalid_o && !s_axil_rready_i |=> s_axil_rvalid_o && $stable(s_axil_rdata_o)
             && $stable(s_axil_rresp_o))
  `HG_ASSERT(a_axil_aw_stable, clk_i, rst_ni,
             s_axil_awvalid_i && !s_axil_awready_o |=> s_axil_awvalid_i && $stable(s_axil_awaddr_i))
  `HG_ASSERT(a_axil_w_stable, clk_i, rst_ni,
             s_axil_wvalid_i && !s_axil_wready_o |=> s_axil_wvalid_i && $stable(s_axil_wdata_i))
  `HG_ASSERT(a_axil_ar_stable, clk_i, rst_ni,
             s_axil_arvalid_i && !s_axil_arready_o |=> s_axil_arvalid_i && $stable(s_axil_araddr_i))

endmodule
