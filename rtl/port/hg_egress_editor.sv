module hg_egress_editor
  import hg_pkg::*;
  import hg_egress_pkg::*;
#(
    parameter bit TRANSPARENT = 1'b1
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // read responses of the port, in read order
    input logic                         rsp_valid_i,
    input logic                         rsp_first_i,
    input logic                         rsp_second_i,
    input logic         [HG_BEAT_W-1:0] rsp_data_i,
    input hg_sync_sum_t                 rsp_launch_i,

    // one corrected field per frame that was read, in frame order
    input  logic sum_pop_i,
    output logic sum_valid_o,

    // word on its way to the transmit register
    input  logic [63:0] word_i,
    input  logic        header_i,
    input  logic [ 2:0] index_i,
    input  logic        edit_i,
    input  logic        pcp_rewrite_i,
    input  logic [ 2:0] pcp_i,
    output logic [63:0] word_o,
    output logic        hold_o
);

  `include "hg_assert.svh"

  localparam logic [15:0] TPID_CTAG = 16'h8100;
  localparam logic [15:0] TPID_STAG = 16'h88A8;
  localparam int unsigned OUTER_TAG_AT = 12;
  localparam int unsigned INNER_TAG_AT = 16;
  localparam int unsigned ETHERTYPE_BYTES = 2;
  localparam int unsigned CORRECTION_OFFSET = 16;
  // frame byte of the correction's first byte in an untagged frame
  localparam int unsigned CORRECTION_AT = OUTER_TAG_AT + ETHERTYPE_BYTES + CORRECTION_OFFSET;
  localparam int unsigned HALF_W = HG_SYNC_SUM_W / 2;
  localparam int unsigned FRAME_BYTE_W = 6;
  localparam int unsigned PCP_WORD = 1;
  localparam int unsigned FIRST_EDIT_WORD = CORRECTION_AT / 8;

  typedef logic [HG_BEAT_W/8-1:0][7:0] beat_bytes_t;

  hg_egress_sum_entry_t sum_head;

  // outer tag and PCP rewrite on word 1 (frame bytes 8 to 15)
  logic                 outer_tagged;
  logic                 pcp_edit;

  assign outer_tagged = (word_i[39:32] == TPID_CTAG[15:8] && word_i[47:40] == TPID_CTAG[7:0])
               || (word_i[39:32] == TPID_STAG[15:8] && word_i[47:40] == TPID_STAG[7:0]);
  assign pcp_edit = header_i && index_i == 3'(PCP_WORD) && pcp_rewrite_i && outer_tagged;

  // correction bytes of a sync frame, the first byte on the wire in the top byte of the sum
  typedef logic [HG_SYNC_SUM_BYTES-1:0][7:0] sum_bytes_t;

  sum_bytes_t                                      sum_bytes;
  logic       [FRAME_BYTE_W-1:0]                   field_at;
  logic       [             7:0][FRAME_BYTE_W-1:0] lane_offset;
  logic       [             7:0][FRAME_BYTE_W-1:0] lane_byte;

  assign sum_bytes = sum_bytes_t'(sum_head.sum);
  assign field_at  = FRAME_BYTE_W'(CORRECTION_AT) + FRAME_BYTE_W'({sum_head.tags, 2'b00});

  for (genvar lane = 0; lane < 8; lane++) begin : g_lane
    assign lane_offset[lane] = {index_i, 3'(lane)} - field_at;
    assign lane_byte[lane]   = FRAME_BYTE_W'(HG_SYNC_SUM_BYTES - 1) - lane_offset[lane];
  end

  always_comb begin
    word_o = word_i;
    if (pcp_edit) word_o[55:53] = pcp_i;
    if (TRANSPARENT && edit_i && header_i && sum_valid_o) begin
      for (int unsigned lane = 0; lane < 8; lane++) begin
        if (lane_offset[lane] < FRAME_BYTE_W'(HG_SYNC_SUM_BYTES)) begin
          word_o[8*lane+:8] = sum_bytes[lane_byte[lane][2:0]];
        end
      end
    end
  end

  assign hold_o = TRANSPARENT && edit_i && header_i && index_i >= 3'(FIRST_EDIT_WORD) && !sum_valid_o;

  if (TRANSPARENT) begin : g_transparent
    beat_bytes_t                              rsp_bytes;
    hg_tags_e                                 rsp_tags;
    logic                                     outer_tag;
    logic                                     inner_tag;

    // first response of a frame
    hg_tags_e                                 tags_q;
    logic                 [             15:0] head_q;

    // field and launch time
    logic                                     field_valid_q;
    hg_tags_e                                 field_tags_q;
    hg_sync_sum_t                             field_q;
    hg_sync_sum_t                             launch_q;
    hg_sync_sum_t                             field_d;

    // sum in two halves, the upper one for both carries
    logic                 [         HALF_W:0] low_sum;
    logic                 [       HALF_W-1:0] high_sum;
    logic                 [       HALF_W-1:0] high_sum_carry;

    hg_egress_sum_entry_t                     sum_in;
    logic                                     sum_empty;
    logic                                     sum_full;
    logic                 [HG_EGRESS_CTX_W:0] sum_count;
    logic                                     unused_count;

    assign rsp_bytes = beat_bytes_t'(rsp_data_i);
    assign outer_tag = {rsp_bytes[OUTER_TAG_AT], rsp_bytes[OUTER_TAG_AT+1]} == TPID_CTAG
                    || {rsp_bytes[OUTER_TAG_AT], rsp_bytes[OUTER_TAG_AT+1]} == TPID_STAG;
    assign inner_tag = outer_tag
                    && {rsp_bytes[INNER_TAG_AT], rsp_bytes[INNER_TAG_AT+1]} == TPID_CTAG;
    assign rsp_tags = inner_tag ? HG_TAGS_TWO : outer_tag ? HG_TAGS_ONE : HG_TAGS_NONE;

    // the field starts in the first beat only without tags
    always_comb begin
      case (tags_q)
        HG_TAGS_ONE: begin
          field_d = {
            rsp_bytes[2], rsp_bytes[3], rsp_bytes[4], rsp_bytes[5], rsp_bytes[6], rsp_bytes[7]
          };
        end
        HG_TAGS_TWO: begin
          field_d = {
            rsp_bytes[6], rsp_bytes[7], rsp_bytes[8], rsp_bytes[9], rsp_bytes[10], rsp_bytes[11]
          };
        end
        default: begin
          field_d = {head_q, rsp_bytes[0], rsp_bytes[1], rsp_bytes[2], rsp_bytes[3]};
        end
      endcase
    end

    always_ff @(posedge clk_i) begin
      if (rsp_valid_i && rsp_first_i) begin
        tags_q <= rsp_tags;
        head_q <= {rsp_bytes[CORRECTION_AT], rsp_bytes[CORRECTION_AT+1]};
      end
      if (rsp_valid_i && rsp_second_i) begin
        field_tags_q <= tags_q;
        field_q      <= field_d;
        launch_q     <= rsp_launch_i;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        field_valid_q <= 1'b0;
      end else begin
        field_valid_q <= rsp_valid_i && rsp_second_i;
      end
    end

    assign low_sum = {1'b0, field_q[HALF_W-1:0]} + {1'b0, launch_q[HALF_W-1:0]};
    assign high_sum = field_q[HG_SYNC_SUM_W-1:HALF_W] + launch_q[HG_SYNC_SUM_W-1:HALF_W];
    assign high_sum_carry = field_q[HG_SYNC_SUM_W-1:HALF_W] + launch_q[HG_SYNC_SUM_W-1:HALF_W] + 1'b1;

    assign sum_in.tags = field_tags_q;
    assign sum_in.sum = {low_sum[HALF_W] ? high_sum_carry : high_sum, low_sum[HALF_W-1:0]};

    hg_egress_fifo #(
        .T    (hg_egress_sum_entry_t),
        .DEPTH(HG_EGRESS_FRAMES)
    ) u_sums (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (field_valid_q),
        .data_i (sum_in),
        .pop_i  (sum_pop_i),
        .data_o (sum_head),
        .empty_o(sum_empty),
        .full_o (sum_full),
        .count_o(sum_count)
    );

    assign sum_valid_o  = !sum_empty;
    assign unused_count = ^sum_count;

    `HG_INVARIANT(a_sum_room, clk_i, rst_ni, !field_valid_q || !sum_full)
    `HG_INVARIANT(a_second_after_first, clk_i, rst_ni,
                  !(rsp_valid_i && rsp_first_i && rsp_second_i))
  end else begin : g_plain
    logic unused_rsp;

    assign sum_head = '0;
    assign sum_valid_o = 1'b1;
    assign unused_rsp  = ^{rsp_valid_i, rsp_first_i, rsp_second_i, rsp_data_i, rsp_launch_i, sum_pop_i};
  end

  `HG_INVARIANT(a_hold_edit, clk_i, rst_ni, !hold_o || (edit_i && header_i))

endmodule
