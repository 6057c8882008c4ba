module hg_reset_sync #(
  parameter int unsigned STAGES = 2
) (
  input  logic clk_i,
  input  logic rst_ni,
  output logic rst_no
);

  // asserted at once, released after STAGES clock edges; the last stage
  // drives asynchronous resets downstream, which is the point of this cell.
  // A two-state simulator that starts the stages at random can start the
  // output low. The flops below then see no falling edge and are cleared only
  // at their first clock edge, where a flop without reset that samples them
  // takes random data.
  /* verilator lint_off SYNCASYNCNET */
  logic [STAGES-1:0] stage_q;
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_no = stage_q[STAGES-1];

endmodule
