module hg_guard_harness
  import hg_pkg::*;
(
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic    [31:0] start_i,
    input logic           guard_open_i,
    input logic           guard_known_i,
    input logic    [31:0] guard_time_i,
    input logic           commit_i,
    input hg_len_t        commit_length_i
);

  `include "hg_assert.svh"

  logic               ready;
  logic        [31:0] start;
  logic signed [15:0] limit;
  logic               commit;

  // the lower-class selection commits only a frame within the limit
  assign commit = commit_i && ready && $signed({2'b00, commit_length_i}) <= limit;

  hg_guard_limit u_limit (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i),
      .guard_open_i   (guard_open_i),
      .guard_known_i  (guard_known_i),
      .guard_time_i   (guard_time_i),
      .ready_o        (ready),
      .start_o        (start),
      .limit_o        (limit),
      .commit_i       (commit),
      .commit_length_i(commit_length_i)
  );

`ifdef FORMAL
  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Time is abstract: the projected start and the entry time are free, as
  // long as the entry lies less than 2^30 ns after the start, the walker's
  // horizon, and a frame is a legal length.
  always_comb begin
    assume (rst_ni == started_q);
    assume ($signed(
        guard_time_i - start_i
    ) <= 32'sd1073741824 && $signed(
        guard_time_i - start_i
    ) >= -32'sd1073741824);
    assume (commit_length_i <= hg_len_t'(HG_MAX_FRAME - HG_FCS_BYTES));
  end
`endif

  // No lower-class frame overlaps the next unresolved entry: its projected
  // start, wire time, largest gap and launch error end by the entry time.
  logic [31:0] frame_end;

  assign frame_end = start + 32'(hg_wire_ns(
      commit_length_i
  )) + 32'((HG_MAX_GAP_BYTES * 4 + 4) / 5 + HG_LAUNCH_ERROR_NS);

  `HG_INVARIANT(p_no_overlap, clk_i, rst_ni, !commit || guard_open_i || (guard_known_i && $signed
                (frame_end - guard_time_i) <= 0))
`ifdef FORMAL
  // a guarded commit, and one that ends exactly at the entry
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (commit && !guard_open_i);
      cover (commit && !guard_open_i && frame_end == guard_time_i);
    end
  end
`endif

endmodule
