module hg_tb_guard_check
  import hg_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             fetch_valid_i,
    input logic             fetch_ready_i,
    input hg_fetch_t        fetch_i,
    input logic             running_i,
    input logic             pending_i,
    input logic      [31:0] pending_time_i,
    input logic             next_known_i,
    input logic      [31:0] next_time_i,
    input logic             resolve_i,
    input logic             empty_i
);

  `include "hg_assert.svh"

  localparam logic [31:0] GUARD_NS = 32'((HG_MAX_GAP_BYTES * 4 + 4) / 5 + HG_LAUNCH_ERROR_NS);

  logic        lower_commit;
  logic        tt_send;
  logic        guard_closed;
  logic        guard_known;
  logic [31:0] guard_time;
  logic        resolved;
  logic [31:0] resolved_time;
  logic [31:0] frame_end;

  assign lower_commit = fetch_valid_i && fetch_ready_i && !fetch_i.discard
                     && fetch_i.tclass != HG_TC_TT;
  assign tt_send = fetch_valid_i && fetch_ready_i && !fetch_i.discard && fetch_i.tclass == HG_TC_TT;
  assign guard_closed = running_i || pending_i;
  assign guard_known = pending_i || next_known_i;
  assign guard_time = pending_i ? pending_time_i : next_time_i;
  assign resolved = resolve_i || empty_i;
  assign resolved_time = tt_send ? fetch_i.launch_cont_ns[31:0] : pending_time_i;
  assign frame_end = fetch_i.launch_cont_ns[31:0] + 32'(hg_wire_ns(fetch_i.length)) + GUARD_NS;

  // latest projected end of the guarded lower-class frames since the last
  // resolved entry
  logic        tracked_q;
  logic [31:0] tracked_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q     <= 1'b0;
      tracked_end_q <= '0;
    end else if (!guard_closed || resolved) begin
      tracked_q <= 1'b0;
    end else if (lower_commit) begin
      tracked_q <= 1'b1;
      if (!tracked_q || $signed(frame_end - tracked_end_q) > 0) begin
        tracked_end_q <= frame_end;
      end
    end
  end

  `HG_ASSERT(p_commit_before_entry, clk_i, rst_ni,
             lower_commit && guard_closed |-> guard_known && $signed(frame_end - guard_time) <= 0)
  `HG_ASSERT(p_entry_after_lower, clk_i, rst_ni, resolved && tracked_q |-> $signed
                                                 (resolved_time - tracked_end_q) >= 0)
  `HG_ASSERT(p_send_resolves, clk_i, rst_ni,
             tt_send |-> resolve_i && fetch_i.launch_cont_ns[31:0] == pending_time_i)

endmodule
