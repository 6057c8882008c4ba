module hg_sync_arbiter
  import hg_pkg::*;
(
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic           [HG_PORTS-1:0] valid_i,
    output logic           [HG_PORTS-1:0] ready_o,
    input  hg_sync_frame_t [HG_PORTS-1:0] frame_i,

    output logic           valid_o,
    output hg_sync_frame_t frame_o
);

  `include "hg_assert.svh"

  // round robin starting after the last port served
  logic           [HG_PORTS-1:0] grant;
  hg_port_t                      last_q;
  logic                          valid_q;
  hg_sync_frame_t                frame_q;

  always_comb begin
    grant = '0;
    for (int distance = HG_PORTS; distance >= 1; distance--) begin
      int unsigned port;
      port = 32'(last_q) + 32'(distance);
      if (port >= HG_PORTS) begin
        port = port - HG_PORTS;
      end
      if (valid_i[port]) begin
        grant = '0;
        grant[port] = 1'b1;
      end
    end
  end

  assign ready_o = grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q  <= hg_port_t'(HG_PORTS - 1);
      valid_q <= 1'b0;
    end else begin
      valid_q <= grant != '0;
      for (int port = 0; port < HG_PORTS; port++) begin
        if (grant[port]) begin
          last_q <= hg_port_t'(port);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int port = 0; port < HG_PORTS; port++) begin
      if (grant[port]) begin
        frame_q <= frame_i[port];
      end
    end
  end

  assign valid_o = valid_q;
  assign frame_o = frame_q;

  `HG_INVARIANT(a_one_grant, clk_i, rst_ni, $onehot0(grant))
  `HG_ASSERT(a_grant_valid, clk_i, rst_ni, (grant & ~valid_i) == '0)
  `HG_INVARIANT(a_last_in_range, clk_i, rst_ni, 32'(last_q) < HG_PORTS)

endmodule
