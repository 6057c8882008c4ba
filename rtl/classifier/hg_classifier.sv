module hg_classifier
  import hg_pkg::*;
#(
  parameter int unsigned BUCKETS = HG_BUCKETS,
  parameter int unsigned STREAMS = HG_STREAMS,
  parameter int unsigned MAX_MOVES = 16,
  parameter int unsigned MAX_TRIES = 8
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,
  output logic                           init_done_o,

  input  logic [HG_PORTS-1:0]            lookup_valid_i,
  output logic [HG_PORTS-1:0]            lookup_ready_o,
  input  hg_lookup_req_t [HG_PORTS-1:0]  lookup_req_i,
  output logic [HG_PORTS-1:0]            lookup_rsp_valid_o,
  output hg_lookup_rsp_t                 lookup_rsp_o,

  input  logic                           table_req_valid_i,
  output logic                           table_req_ready_o,
  input  hg_table_req_t                  table_req_i,
  output logic                           table_rsp_valid_o,
  output hg_table_rsp_t                  table_rsp_o
);

endmodule
