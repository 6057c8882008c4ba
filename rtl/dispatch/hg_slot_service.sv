module hg_slot_service
  import hg_pkg::*;
#(
    parameter hg_port_t PORT = '0
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic                 entry_valid_i,
    output logic                 entry_ready_o,
    input  hg_stream_t           entry_stream_i,
    input  hg_cycle_num_t        entry_target_i,
    input  hg_ns_t               entry_launch_ns_i,
    input  hg_ns_t               entry_launch_cont_ns_i,
    input  logic          [31:0] entry_time_i,

    input  logic       scrub_valid_i,
    output logic       scrub_ready_o,
    input  hg_stream_t scrub_stream_i,

    output logic         slot_req_valid_o,
    output hg_slot_req_t slot_req_o,
    input  logic         slot_rsp_valid_i,
    input  hg_slot_rsp_t slot_rsp_i,

    output logic      fetch_hold_o,
    output logic      fetch_valid_o,
    input  logic      fetch_ready_i,
    output hg_fetch_t fetch_o,

    input  logic           commit_ready_i,
    output logic           pending_o,
    output logic    [31:0] pending_time_o,
    output logic           resolve_o,
    output hg_len_t        resolve_length_o,
    output logic           empty_o,

    output logic         event_valid_o,
    input  logic         event_ready_i,
    output hg_eg_event_t event_o
);

  `include "hg_assert.svh"

  // a slot holds two frames, so two takes empty it
  localparam int unsigned MAX_TAKES = 2;

  typedef enum logic [3:0] {
    SERVE_IDLE       = 4'd0,
    SERVE_ENTRY_ASK  = 4'd1,
    SERVE_ENTRY_WAIT = 4'd2,
    SERVE_SEND       = 4'd3,
    SERVE_LATE       = 4'd4,
    SERVE_EMPTY      = 4'd5,
    SERVE_SCRUB_ASK  = 4'd6,
    SERVE_SCRUB_WAIT = 4'd7,
    SERVE_SCRUB_DROP = 4'd8
  } serve_state_e;

  serve_state_e         state_q;
  serve_state_e         state_d;
  hg_stream_t           stream_q;
  hg_cycle_num_t        target_q;
  hg_ns_t               launch_ns_q;
  hg_ns_t               launch_cont_ns_q;
  logic          [31:0] entry_time_q;
  logic          [ 1:0] takes_q;
  logic          [ 1:0] takes_d;
  // the egress port reads the sync flag from the descriptor
  /* verilator lint_off UNUSEDSIGNAL */
  hg_slot_rsp_t         frame_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 event_valid_q;
  logic                 offered_q;
  logic                 accept_entry;
  logic                 accept_scrub;
  logic                 fetch_taken;
  logic                 late_limit;

  assign entry_ready_o = state_q == SERVE_IDLE;
  assign scrub_ready_o = state_q == SERVE_IDLE && !entry_valid_i;
  assign accept_entry = entry_valid_i && entry_ready_o;
  assign accept_scrub = scrub_valid_i && scrub_ready_o;
  assign fetch_taken = fetch_valid_o && fetch_ready_i;
  assign late_limit = takes_q == 2'(MAX_TAKES);

  always_comb begin
    state_d = state_q;
    takes_d = takes_q;
    unique case (state_q)
      SERVE_IDLE: begin
        takes_d = '0;
        if (accept_entry) begin
          state_d = SERVE_ENTRY_ASK;
        end else if (accept_scrub) begin
          state_d = SERVE_SCRUB_ASK;
        end
      end
      SERVE_ENTRY_ASK: begin
        state_d = SERVE_ENTRY_WAIT;
        takes_d = takes_q + 1'b1;
      end
      SERVE_ENTRY_WAIT: begin
        if (slot_rsp_valid_i) begin
          if (!slot_rsp_i.present) begin
            state_d = SERVE_EMPTY;
          end else if (slot_rsp_i.late) begin
            state_d = SERVE_LATE;
          end else begin
            state_d = SERVE_SEND;
          end
        end
      end
      SERVE_SEND: begin
        if (fetch_taken) state_d = SERVE_IDLE;
      end
      SERVE_LATE: begin
        if (fetch_taken) state_d = late_limit ? SERVE_EMPTY : SERVE_ENTRY_ASK;
      end
      SERVE_EMPTY: begin
        if (commit_ready_i && !event_valid_q) state_d = SERVE_IDLE;
      end
      SERVE_SCRUB_ASK: begin
        state_d = SERVE_SCRUB_WAIT;
        takes_d = takes_q + 1'b1;
      end
      SERVE_SCRUB_WAIT: begin
        if (slot_rsp_valid_i) begin
          state_d = slot_rsp_i.present ? SERVE_SCRUB_DROP : SERVE_IDLE;
        end
      end
      SERVE_SCRUB_DROP: begin
        if (fetch_taken) state_d = late_limit ? SERVE_IDLE : SERVE_SCRUB_ASK;
      end
      default: state_d = SERVE_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= SERVE_IDLE;
      takes_q       <= '0;
      event_valid_q <= 1'b0;
      offered_q     <= 1'b0;
    end else begin
      state_q   <= state_d;
      takes_q   <= takes_d;
      offered_q <= fetch_valid_o && !fetch_ready_i;
      if (state_q == SERVE_EMPTY && state_d == SERVE_IDLE) begin
        event_valid_q <= 1'b1;
      end else if (event_ready_i) begin
        event_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept_entry) begin
      stream_q         <= entry_stream_i;
      target_q         <= entry_target_i;
      launch_ns_q      <= entry_launch_ns_i;
      launch_cont_ns_q <= entry_launch_cont_ns_i;
      entry_time_q     <= entry_time_i;
    end else if (accept_scrub) begin
      stream_q <= scrub_stream_i;
    end
    if (slot_rsp_valid_i) begin
      frame_q <= slot_rsp_i;
    end
  end

  // slot requests, one at a time
  assign slot_req_valid_o = state_q == SERVE_ENTRY_ASK || state_q == SERVE_SCRUB_ASK;
  assign slot_req_o = '{
          op: (state_q == SERVE_SCRUB_ASK) ? HG_SLOT_SCRUB : HG_SLOT_TAKE,
          stream: stream_q,
          cycle: target_q
      };

  // The TT frame waits for a settled wire projection, discards do not. An
  // offer stays up until taken even if commit_ready_i falls, as the egress
  // port may take it in any later cycle. In the dispatcher it does not fall
  // here, because fetch_hold_o keeps lower classes from committing.
  always_comb begin
    fetch_valid_o = 1'b0;
    fetch_o = '{
        handle: frame_q.handle,
        length: frame_q.length,
        tclass: HG_TC_TT,
        discard: 1'b1,
        discard_kind: HG_EG_TT_LATE,
        launch_valid: 1'b0,
        launch_ns: launch_ns_q,
        launch_cont_ns: launch_cont_ns_q
    };
    unique case (state_q)
      SERVE_SEND: begin
        fetch_valid_o        = commit_ready_i || offered_q;
        fetch_o.discard      = 1'b0;
        fetch_o.discard_kind = HG_EG_SENT;
        fetch_o.launch_valid = 1'b1;
      end
      SERVE_LATE: begin
        fetch_valid_o = 1'b1;
      end
      SERVE_SCRUB_DROP: begin
        fetch_valid_o        = 1'b1;
        fetch_o.discard_kind = HG_EG_SCRUBBED;
      end
      default: ;
    endcase
  end

  // lower classes wait while a slot frame is offered
  assign fetch_hold_o = state_q inside {SERVE_SEND, SERVE_LATE, SERVE_SCRUB_DROP};

  // guard and wire projection
  assign pending_o = state_q inside {SERVE_ENTRY_ASK, SERVE_ENTRY_WAIT, SERVE_SEND, SERVE_LATE,
                                     SERVE_EMPTY};
  assign pending_time_o = entry_time_q;
  assign resolve_o = state_q == SERVE_SEND && fetch_taken;
  assign resolve_length_o = frame_q.length;
  assign empty_o = state_q == SERVE_EMPTY && state_d == SERVE_IDLE;

  // empty entries
  assign event_valid_o = event_valid_q;
  assign event_o = '{port: PORT, kind: HG_EG_TT_EMPTY, length: '0};

  `HG_INVARIANT(a_one_request, clk_i, rst_ni,
                !slot_req_valid_o || state_q inside {SERVE_ENTRY_ASK, SERVE_SCRUB_ASK})
  `HG_INVARIANT(a_response_awaited, clk_i, rst_ni,
                !slot_rsp_valid_i || state_q inside {SERVE_ENTRY_WAIT, SERVE_SCRUB_WAIT})
  `HG_INVARIANT(a_takes_bound, clk_i, rst_ni, takes_q <= 2'(MAX_TAKES))
  `HG_INVARIANT(
      a_sent_frame_due, clk_i, rst_ni,
      !(state_q == SERVE_SEND) || (frame_q.present && !frame_q.late && frame_q.target_cycle == target_q))
  `HG_INVARIANT(a_late_frame_old, clk_i, rst_ni, !(state_q == SERVE_LATE) || $signed
                (frame_q.target_cycle - target_q) < 0)
  `HG_ASSERT_NEXT(a_fetch_held, clk_i, rst_ni, fetch_valid_o && !fetch_ready_i,
                  fetch_valid_o && fetch_o == $past(fetch_o))
  `HG_ASSERT_NEXT(a_event_held, clk_i, rst_ni, event_valid_o && !event_ready_i, event_valid_o)

endmodule
