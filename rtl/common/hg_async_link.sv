module hg_async_link #(
    parameter int unsigned STAGES = 2
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic [1:0] peer_state_i,
    output logic [1:0] state_o,
    output logic       side_rst_no,
    output logic       active_o
);

  `include "hg_assert.svh"

  // bit 1 is "up", bit 0 is "has seen the peer down"
  typedef enum logic [1:0] {
    LINK_DOWN  = 2'b00,
    LINK_ACKED = 2'b01,
    LINK_UP    = 2'b11
  } link_state_e;

  link_state_e       state_d;
  // the up bit is also the reset of this side's pointers
  /* verilator lint_off SYNCASYNCNET */
  link_state_e       state_q;
  /* verilator lint_on SYNCASYNCNET */
  logic        [1:0] peer_state;
  logic              peer_up;
  logic              peer_acked;

  // the up bit resets to one so that a side leaving its own reset waits for
  // the peer to really go down before it moves on
  hg_sync_cell #(
      .WIDTH      (2),
      .STAGES     (STAGES),
      .RESET_VALUE(2'b10)
  ) u_peer_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(peer_state_i),
      .data_o(peer_state)
  );

  assign peer_up    = peer_state[1];
  assign peer_acked = peer_state[0];

  always_comb begin
    state_d = state_q;
    case (state_q)
      LINK_DOWN: begin
        if (!peer_up) begin
          state_d = LINK_ACKED;
        end
      end
      LINK_ACKED: begin
        if (peer_acked) begin
          state_d = LINK_UP;
        end
      end
      LINK_UP: begin
        if (!peer_up && !peer_acked) begin
          state_d = LINK_DOWN;
        end
      end
      default: state_d = LINK_DOWN;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LINK_DOWN;
    end else begin
      state_q <= state_d;
    end
  end

  assign state_o     = state_q;
  assign side_rst_no = state_q[1];
  assign active_o    = state_q[1] && peer_up;

  `HG_ASSERT(a_link_state_legal, clk_i, rst_ni, state_q inside {LINK_DOWN, LINK_ACKED, LINK_UP})
  `HG_ASSERT(a_link_up_from_acked, clk_i, rst_ni, (state_q == LINK_UP) && ($past(state_q)
                                                  != LINK_UP) |-> $past(state_q) == LINK_ACKED)

endmodule
