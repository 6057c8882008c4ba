// Synthesis merges registers that have the same inputs, which would undo a
// deliberate copy of a high-fanout register. The kept hierarchy holds every
// instance apart, so each copy drives only its own loads.
(* keep_hierarchy *)
module hg_replica_reg #(
    parameter int unsigned WIDTH = 1
) (
    input  logic             clk_i,
    input  logic             en_i,
    input  logic [WIDTH-1:0] data_i,
    output logic [WIDTH-1:0] data_o
);

  `include "hg_assert.svh"

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      data_o <= data_i;
    end
  end

  `HG_ASSERT(a_replica_load, clk_i, 1'b1, en_i |=> data_o == $past(data_i))
  `HG_ASSERT(a_replica_hold, clk_i, 1'b1, !en_i |=> $stable(data_o))

endmodule
