// Read data is unknown after a read clock edge with ren_in low, as in the
// PDK's own models. Verilator would turn the X into one constant for the
// whole run, so there it is random at every such edge. The write mask is
// active high, and a read of the line being written returns the old line.
// The liberty view leaves both open, and hg_ram_1r1w relies on them.
module fakeregfile_128x64 (
    input             wclk,
    input             wen_in,
    input      [ 6:0] waddr_in,
    input      [63:0] wdata_in,
    input      [63:0] wmask_in,
    input             rclk,
    input             ren_in,
    input      [ 6:0] raddr_in,
    output reg [63:0] rdata_out
);

  reg [63:0] mem[0:127];

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
`ifdef VERILATOR
      rdata_out <= {$urandom, $urandom};
`else
      rdata_out <= {64{1'bx}};
`endif
    end
  end

endmodule
