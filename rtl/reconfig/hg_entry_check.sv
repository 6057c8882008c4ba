module hg_entry_check
  import hg_pkg::*;
  import hg_reconfig_pkg::*;
(
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input hg_cycle_ns_t cycle_len_i,
    input hg_port_t     port_i,

    input logic           valid_i,
    input hg_entry_idx_t  index_i,
    input hg_entry_t      entry_i,
    // only the fields of a TT record are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input hg_stream_rec_t record_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // stream of the entry two and one cycles before the verdict
    output logic       lookup_valid_o,
    output hg_stream_t lookup_stream_o,
    output hg_stream_t forward_stream_o,

    output logic              valid_o,
    output hg_entry_verdict_t verdict_o
);

  `include "hg_assert.svh"

  localparam logic [15:0] GAP_NS = 16'(((HG_MAX_GAP_BYTES * 4) + 4) / 5);
  localparam logic [15:0] LATENCY_NS = 16'(HG_ADMISSION_LATENCY_NS + HG_DISPATCH_LEAD_NS);

  // F = ceil((max_len + 8) x 4 / 5) = (max_len x 4 + 36) x 52,429 >> 18, exact
  // here; the product is split at bit 7 of max_len to keep each stage short
  localparam int unsigned SPLIT = 7;
  localparam logic [17:0] FRAME_SCALE = 18'(4 * 52429);
  localparam logic [20:0] FRAME_BIAS = 21'(((HG_PREAMBLE_BYTES * 4) + 4) * 52429);

  typedef struct packed {
    hg_entry_idx_t index;
    hg_entry_t     entry;
    logic          rec_valid;
    logic          rec_tt;
    logic          routed;
    hg_cycle_ns_t  open;
    hg_cycle_ns_t  close;
  } stage_t;

  logic          stage1_valid_q;
  stage_t        stage1_q;
  logic   [24:0] frame_high_q;
  logic   [25:0] frame_low_q;
  logic          stage2_valid_q;
  stage_t        stage2_q;
  logic   [15:0] frame_q;
  logic          stage3_valid_q;
  stage_t        stage3_q;
  logic   [15:0] spacing_q;
  logic   [15:0] extent_q;
  logic          offset_late_q;
  logic          window_bad_q;
  logic          precedes_q;
  logic          stage4_valid_q;
  stage_t        stage4_q;
  logic   [31:0] interval_end_q;
  logic   [31:0] entry_end_q;
  logic   [31:0] wrapped_offset_q;
  logic          offset_late4_q;
  logic          window_bad4_q;
  logic          precedes4_q;
  logic          last_valid_q;
  // the window close is used up before the last stage
  /* verilator lint_off UNUSEDSIGNAL */
  stage_t        last_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [31:0] last_end_q;
  logic   [31:0] last_wrapped_offset_q;
  logic   [31:0] fold_end_q;
  logic          folds_q;
  logic          inside_q;
  logic          offset_late5_q;
  logic          window_bad5_q;
  logic          precedes5_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= 1'b0;
      stage2_valid_q <= 1'b0;
      stage3_valid_q <= 1'b0;
      stage4_valid_q <= 1'b0;
      last_valid_q   <= 1'b0;
    end else begin
      stage1_valid_q <= valid_i;
      stage2_valid_q <= stage1_valid_q;
      stage3_valid_q <= stage2_valid_q;
      stage4_valid_q <= stage3_valid_q;
      last_valid_q   <= stage4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    // record fields and the two halves of the frame time product
    stage1_q <= '{
        index: index_i,
        entry: entry_i,
        rec_valid: record_i.valid,
        rec_tt: record_i.tclass == HG_TC_TT,
        routed: record_i.port_mask[port_i],
        open: record_i.window_open,
        close: record_i.window_close
    };
    frame_high_q <= 25'(record_i.max_len[HG_LEN_W-1:SPLIT]) * 25'(FRAME_SCALE);
    frame_low_q <= 26'(record_i.max_len[SPLIT-1:0]) * 26'(FRAME_SCALE) + 26'(FRAME_BIAS);

    // frame time, rounded up
    stage2_q <= stage1_q;
    frame_q <= 16'(((32'(frame_high_q) << SPLIT) + 32'(frame_low_q)) >> 18);

    // spacing, interval extent and the single-field checks
    stage3_q <= stage2_q;
    spacing_q <= frame_q + GAP_NS;
    extent_q <= frame_q + LATENCY_NS;
    offset_late_q <= stage2_q.entry.offset >= cycle_len_i;
    window_bad_q <= stage2_q.open > stage2_q.close || stage2_q.close >= cycle_len_i;
    precedes_q <= stage2_q.entry.offset < stage2_q.open;

    // interval end, entry end and the offset one cycle later
    stage4_q <= stage3_q;
    interval_end_q <= 32'(stage3_q.close) + 32'(extent_q);
    entry_end_q <= 32'(stage3_q.entry.offset) + 32'(spacing_q);
    wrapped_offset_q <= 32'(stage3_q.entry.offset) + 32'(cycle_len_i);
    offset_late4_q <= offset_late_q;
    window_bad4_q <= window_bad_q;
    precedes4_q <= precedes_q;

    // interval taken around the cycle
    last_q <= stage4_q;
    last_end_q <= entry_end_q;
    last_wrapped_offset_q <= wrapped_offset_q;
    folds_q <= interval_end_q >= 32'(cycle_len_i);
    fold_end_q <= interval_end_q - 32'(cycle_len_i);
    inside_q <= 32'(stage4_q.entry.offset) <= interval_end_q;
    offset_late5_q <= offset_late4_q;
    window_bad5_q <= window_bad4_q;
    precedes5_q <= precedes4_q;
  end

  logic in_interval;

  assign in_interval = folds_q
      ? (!precedes5_q || 32'(last_q.entry.offset) <= fold_end_q
         || fold_end_q >= 32'(last_q.open))
      : (!precedes5_q && inside_q);

  assign lookup_valid_o = stage3_valid_q;
  assign lookup_stream_o = stage3_q.entry.stream;
  assign forward_stream_o = stage4_q.entry.stream;
  assign valid_o = last_valid_q;
  assign verdict_o = '{
          index: last_q.index,
          entry: last_q.entry,
          next_cycle: precedes5_q,
          entry_end: last_end_q,
          wrapped_offset: last_wrapped_offset_q,
          offset_late: offset_late5_q,
          stream_invalid: !last_q.rec_valid,
          not_tt: !last_q.rec_tt,
          not_routed: !last_q.routed,
          window_bad: window_bad5_q,
          in_interval: in_interval
      };

  `HG_INVARIANT(a_check_frame_bound, clk_i, rst_ni, !stage3_valid_q || frame_q < 16'd13200)

endmodule
