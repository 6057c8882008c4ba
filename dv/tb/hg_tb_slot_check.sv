module hg_tb_slot_check
  import hg_pkg::*;
#(
    parameter int unsigned STREAMS = HG_STREAMS
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input hg_tt_enq_t                      tt_enq_i,
    input logic                            tt_enq_rsp_valid_i,
    input logic         [HG_MAC_PORTS-1:0] tt_enq_refused_i,
    input logic         [HG_MAC_PORTS-1:0] slot_req_valid_i,
    input hg_slot_req_t [HG_MAC_PORTS-1:0] slot_req_i,
    input logic         [HG_MAC_PORTS-1:0] slot_rsp_valid_i,
    input hg_slot_rsp_t [HG_MAC_PORTS-1:0] slot_rsp_i,
    input logic         [    HG_PORTS-1:0] fetch_valid_i,
    input logic         [    HG_PORTS-1:0] fetch_ready_i,
    input hg_fetch_t    [    HG_PORTS-1:0] fetch_i
);

  `include "hg_assert.svh"

  localparam int unsigned ADDR_W = (STREAMS > 1) ? $clog2(STREAMS) : 1;

  typedef logic [ADDR_W-1:0] address_t;

  typedef struct packed {
    hg_cell_t      handle;
    hg_cycle_num_t cycle;
  } frame_t;

  typedef struct packed {
    logic        valid;
    hg_cell_t    handle;
    logic        discard;
    hg_eg_kind_e kind;
  } expect_t;

  // Reference slots: every admitted frame of a port in admission order, as
  // the slot pipeline answers its enqueue two cycles later.
  logic         [             1:0] count_q  [HG_MAC_PORTS][STREAMS];
  frame_t                          older_q  [HG_MAC_PORTS][STREAMS];
  frame_t                          newer_q  [HG_MAC_PORTS][STREAMS];

  hg_tt_enq_t   [             1:0] enq_q;
  hg_slot_req_t [HG_MAC_PORTS-1:0] asked_q;
  expect_t      [HG_MAC_PORTS-1:0] expect_q;

  always_ff @(posedge clk_i) begin
    enq_q <= {enq_q[0], tt_enq_i};
    for (int p = 0; p < HG_MAC_PORTS; p++) begin
      if (slot_req_valid_i[p]) asked_q[p] <= slot_req_i[p];
    end
  end

  // checks of one slot answer per port, against the reference before it
  logic [HG_MAC_PORTS-1:0] answer_matches;
  logic [HG_MAC_PORTS-1:0] answer_due;
  logic [HG_MAC_PORTS-1:0] entry_leaves_old;
  logic [HG_MAC_PORTS-1:0] enq_fits;
  logic [HG_MAC_PORTS-1:0] fetch_expected;

  always_comb begin
    for (int p = 0; p < HG_MAC_PORTS; p++) begin
      automatic address_t           stream = address_t'(asked_q[p].stream);
      automatic hg_slot_rsp_t       answer = slot_rsp_i[p];
      automatic logic         [1:0] count = count_q[p][stream];
      automatic frame_t             head = older_q[p][stream];
      automatic frame_t             next = newer_q[p][stream];
      automatic logic               take = asked_q[p].op == HG_SLOT_TAKE;

      answer_matches[p] = !answer.present
                       || (count != '0 && answer.handle == head.handle
                           && answer.target_cycle == head.cycle);
      answer_due[p] = !(answer.present && take) ||
          (answer.late ? $signed(head.cycle - asked_q[p].cycle) < 0 :
           head.cycle == asked_q[p].cycle);

      // An entry that ends with this answer, having sent a frame or found
      // none due, leaves no frame older than its target cycle.
      entry_leaves_old[p] = 1'b1;
      if (take && !answer.late) begin
        if (answer.present) begin
          entry_leaves_old[p] = count < 2'd2 || $signed(next.cycle - asked_q[p].cycle) >= 0;
        end else begin
          entry_leaves_old[p] = count == '0 || $signed(head.cycle - asked_q[p].cycle) >= 0;
        end
      end

      enq_fits[p] = !(tt_enq_rsp_valid_i && enq_q[1].port_mask[p] && !tt_enq_refused_i[p])
                 || count_q[p][address_t'(enq_q[1].stream)] < 2'd2;

      fetch_expected[p] = !(fetch_valid_i[p] && fetch_ready_i[p] && fetch_i[p].tclass == HG_TC_TT)
                       || (expect_q[p].valid && fetch_i[p].handle == expect_q[p].handle
                           && fetch_i[p].discard == expect_q[p].discard
                           && (!fetch_i[p].discard || fetch_i[p].discard_kind == expect_q[p].kind)
                           && (fetch_i[p].discard || fetch_i[p].launch_valid));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < HG_MAC_PORTS; p++) begin
        for (int s = 0; s < STREAMS; s++) count_q[p][s] <= '0;
      end
      expect_q <= '0;
    end else begin
      for (int p = 0; p < HG_MAC_PORTS; p++) begin
        automatic address_t stream = address_t'(asked_q[p].stream);
        automatic address_t admitted = address_t'(enq_q[1].stream);

        if (tt_enq_rsp_valid_i && enq_q[1].port_mask[p] && !tt_enq_refused_i[p]) begin
          if (count_q[p][admitted] == '0) begin
            older_q[p][admitted] <= '{handle: enq_q[1].handle, cycle: enq_q[1].target_cycle};
          end else begin
            newer_q[p][admitted] <= '{handle: enq_q[1].handle, cycle: enq_q[1].target_cycle};
          end
          if (count_q[p][admitted] != 2'd2) count_q[p][admitted] <= count_q[p][admitted] + 1'b1;
        end

        if (slot_rsp_valid_i[p] && slot_rsp_i[p].present && count_q[p][stream] != '0) begin
          older_q[p][stream] <= newer_q[p][stream];
          count_q[p][stream] <= count_q[p][stream] - 1'b1;
          expect_q[p] <= '{
              valid: 1'b1,
              handle: slot_rsp_i[p].handle,
              discard: asked_q[p].op != HG_SLOT_TAKE || slot_rsp_i[p].late,
              kind: asked_q[p].op != HG_SLOT_TAKE ? HG_EG_SCRUBBED : HG_EG_TT_LATE
          };
        end else if (fetch_valid_i[p] && fetch_ready_i[p] && fetch_i[p].tclass == HG_TC_TT) begin
          expect_q[p].valid <= 1'b0;
        end
      end
    end
  end

  for (genvar p = 0; p < HG_MAC_PORTS; p++) begin : g_port
    // a frame leaves its slot only as sent by an entry of its own cycle,
    // as late for a later cycle, or scrubbed, and the egress port gets it
    // with that outcome
    `HG_ASSERT(p_slot_answer_matches, clk_i, rst_ni, slot_rsp_valid_i[p] |-> answer_matches[p])
    `HG_ASSERT(p_sent_in_slot, clk_i, rst_ni, slot_rsp_valid_i[p] |-> answer_due[p])
    `HG_ASSERT(p_fetch_outcome, clk_i, rst_ni, fetch_expected[p])
    // an entry of cycle c leaves no frame of a cycle before c in the slot,
    // so every admitted frame is sent or counted late within one cycle
    `HG_ASSERT(p_late_within_cycle, clk_i, rst_ni, slot_rsp_valid_i[p] |-> entry_leaves_old[p])
    `HG_ASSERT(p_enqueue_fits, clk_i, rst_ni, enq_fits[p])
  end

endmodule
