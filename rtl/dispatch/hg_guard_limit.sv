module hg_guard_limit
  import hg_pkg::*;
(
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic [31:0] start_i,
    input logic        guard_open_i,
    input logic        guard_known_i,
    input logic [31:0] guard_time_i,

    output logic               ready_o,
    output logic        [31:0] start_o,
    output logic signed [15:0] limit_o,

    // the committed frame is read only by the assertions
    /* verilator lint_off UNUSEDSIGNAL */
    input logic    commit_i,
    input hg_len_t commit_length_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  `include "hg_assert.svh"

  // gap and launch error behind a guarded frame, and the preamble, SFD and
  // FCS bytes that its wire time adds to its length
  localparam logic [31:0] GUARD_NS = 32'((HG_MAX_GAP_BYTES * 4 + 4) / 5 + HG_LAUNCH_ERROR_NS);
  localparam logic [31:0] OVERHEAD_BYTES = 32'(HG_PREAMBLE_BYTES + HG_FCS_BYTES);
  localparam logic signed [15:0] LIMIT_NONE = -16'sd1;
  localparam logic signed [15:0] LIMIT_ALL = 16'sd32767;
  localparam int unsigned SETTLE = 5;

  // The longest stored length whose wire time, gap and launch error fit
  // between the start and the next entry. With m ns free that is
  // floor(1.25 m) - 12, which avoids the multiply of hg_wire_ns. The start
  // is delayed along, so the limit and its start leave together.
  logic               open_q;
  logic               known_q;
  logic        [31:0] time_q;
  logic        [ 2:0] settle_q;
  logic               change;
  logic        [31:0] start1_q;
  logic        [31:0] start2_q;
  logic        [31:0] start3_q;
  logic        [31:0] start4_q;
  logic        [31:0] free1_q;
  logic        [31:0] free2_q;
  logic        [31:0] bytes3_q;
  logic signed [15:0] limit4_q;

  function automatic logic signed [15:0] clamp_limit(logic [31:0] bytes);
    if ($signed(bytes) < $signed(OVERHEAD_BYTES)) begin
      return LIMIT_NONE;
    end else if ($signed(bytes) >= $signed(32'(LIMIT_ALL) + OVERHEAD_BYTES)) begin
      return LIMIT_ALL;
    end else begin
      return 16'(bytes - OVERHEAD_BYTES);
    end
  endfunction

  assign change = guard_open_i != open_q || guard_known_i != known_q || guard_time_i != time_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q   <= 1'b1;
      known_q  <= 1'b0;
      time_q   <= '0;
      settle_q <= 3'(SETTLE);
      start1_q <= '0;
      start2_q <= '0;
      start3_q <= '0;
      start4_q <= '0;
      free1_q  <= '0;
      free2_q  <= '0;
      bytes3_q <= '0;
      limit4_q <= LIMIT_NONE;
    end else begin
      open_q  <= guard_open_i;
      known_q <= guard_known_i;
      time_q  <= guard_time_i;
      if (change) begin
        settle_q <= 3'(SETTLE);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end

      start1_q <= start_i;
      start2_q <= start1_q;
      start3_q <= start2_q;
      start4_q <= start3_q;
      free1_q  <= time_q - start_i;
      free2_q  <= free1_q - GUARD_NS;
      bytes3_q <= $signed(free2_q) < 0 ? '0 : free2_q + {2'b00, free2_q[31:2]};
      limit4_q <= open_q ? LIMIT_ALL : !known_q ? LIMIT_NONE : clamp_limit(bytes3_q);
    end
  end

  // a new entry or guard state holds lower classes until its limit is out
  assign ready_o = settle_q == '0 && !change;
  assign start_o = start4_q;
  assign limit_o = limit4_q;

  // a committed frame ends, with gap and launch error, by the next entry
  `HG_INVARIANT(a_guard_fits, clk_i, rst_ni, !(commit_i && ready_o && $signed
                ({2'b00, commit_length_i}) <= limit_o) || open_q || (known_q && $signed
                (start_o + 32'(hg_wire_ns(commit_length_i)) + GUARD_NS - time_q) <= 0))

endmodule
