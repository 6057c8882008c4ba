module hg_cycle_counter
  import hg_pkg::*;
(
  input  logic      clk_i,
  input  logic      rst_ni,
  output hg_count_t count_o,
  output hg_count_t count_gray_o
);

  hg_count_t count_q;
  hg_count_t gray_q;
  hg_count_t count_next;

  assign count_next = count_q + 1'b1;

  // the gray code is registered so the crossing sees one bit change per edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      gray_q  <= '0;
    end else begin
      count_q <= count_next;
      gray_q  <= count_next ^ (count_next >> 1);
    end
  end

  assign count_o      = count_q;
  assign count_gray_o = gray_q;

endmodule
