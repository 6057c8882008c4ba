module hg_tb_cuckoo_check
  import hg_pkg::*;
  import hg_cuckoo_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          table_req_valid_i,
    input logic                          table_req_ready_i,
    input hg_table_req_t                 table_req_i,
    input logic                          table_rsp_valid_i,
    input hg_table_rsp_t                 table_rsp_i,
    input logic                          lookup_read_i,
    input hg_cuckoo_key_t                lookup_key_i,
    input logic                          lookup_short_i,
    input logic           [HG_PORTS-1:0] lookup_rsp_valid_i,
    input hg_lookup_rsp_t                lookup_rsp_i
);

  `include "hg_assert.svh"

  // issue of the way read to the response
  localparam int unsigned LOOKUP_STAGES = 4;

  typedef logic [$bits(hg_cuckoo_key_t)-1:0] key_t;

  // Present keys: added by an insert that answers OK, removed from the
  // cycle a delete is accepted. A lookup whose key was present when its
  // buckets were read must hit. The set is read before it is updated, in
  // one block, to avoid a race between the edges.
  hg_stream_t                     present_q    [key_t];
  hg_table_req_t                  command_q;
  logic                           accept;
  logic       [LOOKUP_STAGES-1:0] expect_q;
  hg_stream_t [LOOKUP_STAGES-1:0] stream_q;
  logic                           answer_ok;

  assign accept = table_req_valid_i && table_req_ready_i;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      present_q.delete();
      command_q <= '0;
      expect_q  <= '0;
      stream_q  <= '0;
    end else begin
      expect_q <= {expect_q[LOOKUP_STAGES-2:0], 1'b0};
      stream_q <= {stream_q[LOOKUP_STAGES-2:0], hg_stream_t'(0)};
      if (lookup_read_i && !lookup_short_i && present_q.exists(key_t'(lookup_key_i))) begin
        expect_q[0] <= 1'b1;
        stream_q[0] <= present_q[key_t'(lookup_key_i)];
      end

      if (table_rsp_valid_i && command_q.op == HG_TBL_INSERT && table_rsp_i.status == HG_TBL_OK) begin
        present_q[key_t'({command_q.mac, command_q.vid})] = command_q.stream;
      end
      if (accept) begin
        command_q <= table_req_i;
        if (table_req_i.op == HG_TBL_DELETE) begin
          present_q.delete(key_t'({table_req_i.mac, table_req_i.vid}));
        end
      end
    end
  end

  assign answer_ok = !expect_q[LOOKUP_STAGES-1]
                  || (lookup_rsp_i.hit && lookup_rsp_i.stream == stream_q[LOOKUP_STAGES-1]);

  `HG_ASSERT(p_lookup_aligned, clk_i, rst_ni,
             expect_q[LOOKUP_STAGES-1] |-> lookup_rsp_valid_i != '0)
  `HG_ASSERT(p_present_key_found, clk_i, rst_ni, lookup_rsp_valid_i != '0 |-> answer_ok)

endmodule
