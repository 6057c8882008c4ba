module hg_table_cmd
  import hg_pkg::*;
(
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic                start_i,
    input  hg_table_req_t       command_i,
    input  logic          [1:0] bank_writable_i,
    output logic          [1:0] bank_written_o,
    output logic          [1:0] bank_writing_o,

    output logic             busy_o,
    output logic             done_o,
    output logic             refused_o,
    output hg_table_status_e status_o,
    output hg_stream_t       stream_o,
    output hg_stream_rec_t   result_o,

    output logic          table_req_valid_o,
    input  logic          table_req_ready_i,
    output hg_table_req_t table_req_o,
    input  logic          table_rsp_valid_i,
    input  hg_table_rsp_t table_rsp_i
);

  `include "hg_assert.svh"

  typedef enum logic [1:0] {
    CMD_IDLE,
    CMD_REQUEST,
    CMD_RESPONSE
  } cmd_state_e;

  cmd_state_e       state_q;
  hg_table_req_t    request_q;
  hg_table_status_e status_q;
  hg_stream_t       stream_q;
  hg_stream_rec_t   result_q;
  logic             locked;
  logic             refused;
  logic             responded;

  assign responded = table_rsp_valid_i && (state_q == CMD_RESPONSE
                     || (state_q == CMD_REQUEST && table_req_ready_i));

  // a bank that is not writable only takes reads
  assign locked = (command_i.op == HG_TBL_STREAM_WRITE) && !bank_writable_i[command_i.bank];
  assign refused = start_i && locked;

  // a stream write is reported when it starts and again when it completes,
  // because a validation or a commit can begin while it runs
  always_comb begin
    bank_written_o = '0;
    if (start_i && !locked && command_i.op == HG_TBL_STREAM_WRITE) begin
      bank_written_o[command_i.bank] = 1'b1;
    end
    if (responded && request_q.op == HG_TBL_STREAM_WRITE) begin
      bank_written_o[request_q.bank] = 1'b1;
    end
  end

  // stream write still on its way to the bank
  always_comb begin
    bank_writing_o = '0;
    if (state_q != CMD_IDLE && request_q.op == HG_TBL_STREAM_WRITE) begin
      bank_writing_o[request_q.bank] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= CMD_IDLE;
      request_q <= '0;
      status_q  <= HG_TBL_OK;
      stream_q  <= '0;
      result_q  <= '0;
    end else begin
      unique case (state_q)
        CMD_IDLE: begin
          if (refused) begin
            status_q <= HG_TBL_LOCKED;
            stream_q <= command_i.stream;
          end else if (start_i) begin
            request_q <= command_i;
            state_q   <= CMD_REQUEST;
          end
        end
        CMD_REQUEST: begin
          if (table_req_ready_i) begin
            state_q <= CMD_RESPONSE;
          end
        end
        CMD_RESPONSE: ;
        default: state_q <= CMD_IDLE;
      endcase

      // a response may come in the cycle its request is taken
      if (responded) begin
        status_q <= table_rsp_i.status;
        stream_q <= table_rsp_i.stream;
        state_q  <= CMD_IDLE;
        if (request_q.op == HG_TBL_STREAM_READ && table_rsp_i.status == HG_TBL_OK) begin
          result_q <= table_rsp_i.rec;
        end
      end
    end
  end

  // done and refused are taken from the completion itself, so the interrupt
  // status reads set from the same cycle as the new status and busy low
  assign busy_o            = (state_q != CMD_IDLE);
  assign done_o            = responded || refused;
  assign refused_o         = refused;
  assign status_o          = status_q;
  assign stream_o          = stream_q;
  assign result_o          = result_q;
  assign table_req_valid_o = (state_q == CMD_REQUEST);
  assign table_req_o       = request_q;

  `HG_INVARIANT(a_table_written_allowed, clk_i, rst_ni,
                !start_i || (bank_written_o & ~bank_writable_i) == '0)
  `HG_INVARIANT(a_table_writing_busy, clk_i, rst_ni, bank_writing_o == '0 || busy_o)
  `HG_INVARIANT(a_table_start_idle, clk_i, rst_ni, !start_i || state_q == CMD_IDLE)
  `HG_INVARIANT(a_table_rsp_expected, clk_i, rst_ni, !table_rsp_valid_i || responded)
  `HG_ASSERT_NEXT(a_table_done_idle, clk_i, rst_ni, done_o, !busy_o)
  `HG_ASSERT(a_table_req_held, clk_i, rst_ni,
             table_req_valid_o && !table_req_ready_i |=> table_req_valid_o && $stable(table_req_o))

endmodule
