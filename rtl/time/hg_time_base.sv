module hg_time_base
  import hg_pkg::*;
(
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input hg_cycle_ns_t        cycle_len_ns_i,
    input logic         [63:0] increment_i,
    input logic                synced_i,
    input logic                step_valid_i,
    input hg_ns_t              step_ns_i,
    input logic                set_valid_i,
    input hg_ns_t              set_ns_i,
    input logic                step_hold_i,

    input hg_count_t [HG_MAC_PORTS-1:0] rx_count_gray_i,
    input logic      [HG_MAC_PORTS-1:0] rx_active_i,
    input hg_count_t                    tx_count_gray_i,
    input logic                         tx_active_i,

    output hg_timebus_t                    timebus_o,
    output hg_obs_t     [HG_MAC_PORTS-1:0] rx_obs_o,
    output hg_obs_t                        tx_obs_o
);

  `include "hg_assert.svh"

  localparam int unsigned WORD_W = 32;
  localparam int unsigned SUM_W = 35;

  typedef logic [WORD_W-1:0] word_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  typedef enum logic [1:0] {
    LOAD_NONE,
    LOAD_SET,
    LOAD_STEP
  } load_e;

  // Time is held as three 32-bit words with the carry out of each word kept
  // in a flop and added to the next word one cycle later. The true value is
  // the words plus the pending carries, and two resolve stages remove them.
  typedef struct packed {
    word_t high;
    logic  carry_high;
    word_t low;
    logic  carry_low;
    word_t frac;
  } accum_t;

  word_t  increment_low_q;
  word_t  increment_high_q;

  // requests held back while a commit is between its commit point and its flip
  logic   held_set_q;
  logic   held_step_q;
  hg_ns_t held_set_ns_q;
  hg_ns_t held_step_ns_q;
  logic   issue_set;
  logic   issue_step;
  hg_ns_t issue_ns;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_set_q  <= 1'b0;
      held_step_q <= 1'b0;
    end else if (step_hold_i) begin
      held_set_q  <= held_set_q || set_valid_i;
      held_step_q <= held_step_q || step_valid_i;
    end else begin
      held_set_q  <= 1'b0;
      held_step_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (set_valid_i) begin
      held_set_ns_q <= set_ns_i;
    end
    if (step_valid_i) begin
      held_step_ns_q <= step_ns_i;
    end
  end

  // a set wins over a step, which is then dropped
  always_comb begin
    issue_set  = !step_hold_i && (set_valid_i || held_set_q);
    issue_step = !step_hold_i && !issue_set && (step_valid_i || held_step_q);
    if (issue_set) begin
      issue_ns = set_valid_i ? set_ns_i : held_set_ns_q;
    end else begin
      issue_ns = step_valid_i ? step_ns_i : held_step_ns_q;
    end
  end

  // set and step requests
  load_e  load1_q;
  load_e  load2_q;
  load_e  load3_q;
  hg_ns_t load1_value_q;
  word_t  load2_low_q;
  word_t  load2_high_q;
  logic   load2_carry_q;
  word_t  load3_low_q;
  word_t  load3_high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      increment_low_q  <= '0;
      increment_high_q <= '0;
      load1_q          <= LOAD_NONE;
      load2_q          <= LOAD_NONE;
      load3_q          <= LOAD_NONE;
    end else begin
      increment_low_q  <= increment_i[WORD_W-1:0];
      increment_high_q <= increment_i[63:WORD_W];
      load1_q          <= issue_set ? LOAD_SET : issue_step ? LOAD_STEP : LOAD_NONE;
      load2_q          <= load1_q;
      load3_q          <= load2_q;
    end
  end

  // A step is folded into the addends of the two ns words ahead of time, so
  // the accumulator never sees more than a 32-bit add with carry in. The low
  // addend takes the increment of its own cycle, which differs from the one
  // applied two cycles later only while the rate changes.
  always_ff @(posedge clk_i) begin
    load1_value_q <= issue_ns;
    if (load1_q == LOAD_STEP) begin
      {load2_carry_q, load2_low_q} <= {1'b0, increment_high_q} + {1'b0, load1_value_q[WORD_W-1:0]};
    end else begin
      {load2_carry_q, load2_low_q} <= {1'b0, load1_value_q[WORD_W-1:0]};
    end
    load2_high_q <= load1_value_q[63:WORD_W];
    load3_low_q  <= load2_low_q;
    load3_high_q <= load2_high_q + word_t'(load2_carry_q);
  end

  // accumulators
  accum_t synced_q;
  accum_t synced_d;
  accum_t continuous_q;
  accum_t continuous_d;
  word_t  low_addend;
  word_t  high_addend;
  word_t  delta_high_q;
  logic   jump_q;

  assign low_addend  = (load3_q == LOAD_STEP) ? load3_low_q : increment_high_q;
  assign high_addend = (load3_q == LOAD_STEP) ? load3_high_q : '0;

  always_comb begin
    {synced_d.carry_low, synced_d.frac} = {1'b0, synced_q.frac} + {1'b0, increment_low_q};
    {synced_d.carry_high, synced_d.low} = {1'b0, synced_q.low} + {1'b0, low_addend}
                                          + (WORD_W + 1)'(synced_q.carry_low);
    synced_d.high = synced_q.high + high_addend + word_t'(synced_q.carry_high);
    if (load3_q == LOAD_SET) begin
      synced_d = '{
          high: load3_high_q,
          carry_high: 1'b0,
          low: load3_low_q,
          carry_low: 1'b0,
          frac: '0
      };
    end

    {continuous_d.carry_low, continuous_d.frac} = {1'b0, continuous_q.frac} + {1'b0, increment_low_q};
    {continuous_d.carry_high, continuous_d.low} = {1'b0, continuous_q.low}
                                                  + {1'b0, increment_high_q}
                                                  + (WORD_W + 1)'(continuous_q.carry_low);
    continuous_d.high = continuous_q.high + word_t'(continuous_q.carry_high);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      synced_q     <= '0;
      continuous_q <= '0;
      delta_high_q <= '0;
      jump_q       <= 1'b0;
    end else begin
      synced_q     <= synced_d;
      continuous_q <= continuous_d;
      delta_high_q <= increment_high_q;
      jump_q       <= load3_q != LOAD_NONE;
    end
  end

  // resolve, first stage
  word_t synced_low1_q;
  word_t rounded_low1_q;
  logic  rounded_carry1_q;
  word_t synced_high1_q;
  logic  synced_carry1_q;
  word_t synced_frac1_q;
  word_t continuous_low1_q;
  word_t continuous_high1_q;
  logic  continuous_carry1_q;
  word_t delta1_q;
  logic  jump1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      synced_low1_q       <= '0;
      rounded_low1_q      <= '0;
      rounded_carry1_q    <= 1'b0;
      synced_high1_q      <= '0;
      synced_carry1_q     <= 1'b0;
      synced_frac1_q      <= '0;
      continuous_low1_q   <= '0;
      continuous_high1_q  <= '0;
      continuous_carry1_q <= 1'b0;
      delta1_q            <= '0;
      jump1_q             <= 1'b0;
    end else begin
      {synced_carry1_q, synced_low1_q} <= {1'b0, synced_q.low} + (WORD_W + 1)'(synced_q.carry_low);
      {rounded_carry1_q, rounded_low1_q} <= {1'b0, synced_q.low} + (WORD_W + 1)'(synced_q.carry_low)
                                            + (WORD_W + 1)'(synced_q.frac[WORD_W-1]);
      synced_high1_q <= synced_q.high + word_t'(synced_q.carry_high);
      synced_frac1_q <= synced_q.frac;
      {continuous_carry1_q, continuous_low1_q} <= {1'b0, continuous_q.low}
                                                  + (WORD_W + 1)'(continuous_q.carry_low);
      continuous_high1_q <= continuous_q.high + word_t'(continuous_q.carry_high);
      // whole ns gained by this cycle: the integer increment plus the
      // fraction carry, which is exactly the pending low carry
      delta1_q <= delta_high_q + word_t'(synced_q.carry_low);
      jump1_q <= jump_q;
    end
  end

  // resolve, second stage
  hg_time_t now2_q;
  hg_ns_t   rounded2_q;
  hg_ns_t   continuous2_q;
  logic     jump2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now2_q        <= '0;
      rounded2_q    <= '0;
      continuous2_q <= '0;
      jump2_q       <= 1'b0;
    end else begin
      now2_q.ns     <= {synced_high1_q + word_t'(synced_carry1_q), synced_low1_q};
      now2_q.frac   <= synced_frac1_q;
      rounded2_q    <= {synced_high1_q + word_t'(rounded_carry1_q), rounded_low1_q};
      continuous2_q <= {continuous_high1_q + word_t'(continuous_carry1_q), continuous_low1_q};
      jump2_q       <= jump1_q;
    end
  end

  // Running past the top of the counter is handled as a step, so the cycle
  // position restarts at cycle 0 and every user of stepped sees the wrap.
  logic top2_q;
  logic wrap2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      top2_q <= 1'b0;
    end else begin
      top2_q <= now2_q.ns[HG_NS_W-1];
    end
  end

  assign wrap2 = top2_q && !now2_q.ns[HG_NS_W-1];

  // cycle length
  hg_cycle_ns_t length_q;
  logic         length_zero_q;
  sum_t         minus_length_q;
  sum_t         minus_double_q;
  logic         length_changed_q;
  logic         length_settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      length_q         <= '0;
      length_zero_q    <= 1'b1;
      minus_length_q   <= '0;
      minus_double_q   <= '0;
      length_changed_q <= 1'b0;
      length_settled_q <= 1'b0;
    end else begin
      length_q         <= cycle_len_ns_i;
      length_zero_q    <= length_q == '0;
      minus_length_q   <= -sum_t'(length_q);
      minus_double_q   <= -(sum_t'(length_q) <<< 1);
      length_changed_q <= cycle_len_ns_i != length_q;
      length_settled_q <= length_changed_q;
    end
  end

  // Cycle number and ns within the cycle follow now incrementally. After a
  // jump or a new length they restart from zero at a snapshot while the
  // divider works out the snapshot's own position, which is then added in
  // once. The length registers settle one cycle before the restart.
  logic          restart;
  logic          divider_done;
  hg_cycle_num_t divider_quotient;
  hg_cycle_ns_t  divider_remainder;
  logic          inject_req_q;
  sum_t          inject_offset_q   [3];
  hg_cycle_num_t inject_count_q    [3];
  sum_t          offset_q          [3];
  hg_cycle_num_t count_q           [3];
  logic          inject_q;
  hg_cycle_ns_t  cycle_ns_q;
  hg_cycle_num_t cycle_num_q;
  logic          cycle_valid_q;
  hg_cycle_ns_t  cycle_length_q;
  sum_t          candidate_ns      [3];
  hg_cycle_num_t candidate_num     [3];

  assign restart = jump2_q || wrap2 || length_settled_q;

  hg_cycle_divider u_divider (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (restart && !length_zero_q),
      .dividend_i (now2_q.ns),
      .divisor_i  (length_q),
      .done_o     (divider_done),
      .quotient_o (divider_quotient),
      .remainder_o(divider_remainder)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_req_q <= 1'b0;
      inject_q     <= 1'b0;
    end else begin
      inject_req_q <= divider_done && !restart;
      inject_q     <= inject_req_q && !restart;
    end
  end

  always_ff @(posedge clk_i) begin
    if (divider_done) begin
      inject_offset_q[0] <= sum_t'(divider_remainder);
      inject_offset_q[1] <= sum_t'(divider_remainder) + minus_length_q;
      inject_offset_q[2] <= sum_t'(divider_remainder) + minus_double_q;
      inject_count_q[0]  <= divider_quotient;
      inject_count_q[1]  <= divider_quotient + 1'b1;
      inject_count_q[2]  <= divider_quotient + hg_cycle_num_t'(2);
    end
  end

  // addends for the next update, one per possible number of wraps
  always_ff @(posedge clk_i) begin
    if (inject_req_q && !restart) begin
      for (int wraps = 0; wraps < 3; wraps++) begin
        offset_q[wraps] <= sum_t'(delta1_q) + inject_offset_q[wraps];
        count_q[wraps]  <= inject_count_q[wraps];
      end
    end else begin
      offset_q[0] <= sum_t'(delta1_q);
      offset_q[1] <= sum_t'(delta1_q) + minus_length_q;
      offset_q[2] <= sum_t'(delta1_q) + minus_double_q;
      for (int wraps = 0; wraps < 3; wraps++) begin
        count_q[wraps] <= hg_cycle_num_t'(wraps);
      end
    end
  end

  always_comb begin
    for (int wraps = 0; wraps < 3; wraps++) begin
      candidate_ns[wraps]  = sum_t'(cycle_ns_q) + offset_q[wraps];
      candidate_num[wraps] = cycle_num_q + count_q[wraps];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_ns_q     <= '0;
      cycle_num_q    <= '0;
      cycle_valid_q  <= 1'b1;
      cycle_length_q <= '0;
    end else if (length_zero_q) begin
      cycle_ns_q     <= '0;
      cycle_num_q    <= '0;
      cycle_valid_q  <= !length_changed_q && !length_settled_q;
      cycle_length_q <= '0;
    end else if (restart) begin
      cycle_ns_q     <= '0;
      cycle_num_q    <= '0;
      cycle_valid_q  <= 1'b0;
      cycle_length_q <= length_q;
    end else begin
      if (!candidate_ns[2][SUM_W-1]) begin
        cycle_ns_q  <= hg_cycle_ns_t'(candidate_ns[2]);
        cycle_num_q <= candidate_num[2];
      end else if (!candidate_ns[1][SUM_W-1]) begin
        cycle_ns_q  <= hg_cycle_ns_t'(candidate_ns[1]);
        cycle_num_q <= candidate_num[1];
      end else begin
        cycle_ns_q  <= hg_cycle_ns_t'(candidate_ns[0]);
        cycle_num_q <= candidate_num[0];
      end
      if (length_changed_q) begin
        cycle_valid_q <= 1'b0;
      end else if (inject_q) begin
        cycle_valid_q <= 1'b1;
      end
    end
  end

  // timebus, aligned with the cycle fields
  hg_time_t now_q;
  hg_ns_t   rounded_q;
  hg_ns_t   continuous_ns_q;
  logic     synced_out_q;
  logic     stepped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q           <= '0;
      rounded_q       <= '0;
      continuous_ns_q <= '0;
      synced_out_q    <= 1'b0;
      stepped_q       <= 1'b0;
    end else begin
      now_q           <= now2_q;
      rounded_q       <= rounded2_q;
      continuous_ns_q <= continuous2_q;
      synced_out_q    <= synced_i;
      stepped_q       <= jump2_q || wrap2;
    end
  end

  assign timebus_o.now           = now_q;
  assign timebus_o.continuous_ns = continuous_ns_q;
  assign timebus_o.cycle_num     = cycle_num_q;
  assign timebus_o.cycle_ns      = cycle_ns_q;
  assign timebus_o.cycle_len_ns  = cycle_length_q;
  assign timebus_o.cycle_valid   = cycle_valid_q;
  assign timebus_o.synced        = synced_out_q;
  assign timebus_o.stepped       = stepped_q;

  // Bridges record now rounded to the nearest ns, which halves the error a
  // truncated observation would add.
  for (genvar port = 0; port < HG_MAC_PORTS; port++) begin : g_rx_bridge
    hg_time_bridge u_bridge (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .count_gray_i(rx_count_gray_i[port]),
        .active_i    (rx_active_i[port]),
        .now_ns_i    (rounded_q),
        .jump_i      (jump2_q),
        .obs_o       (rx_obs_o[port])
    );
  end

  hg_time_bridge u_tx_bridge (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .count_gray_i(tx_count_gray_i),
      .active_i    (tx_active_i),
      .now_ns_i    (rounded_q),
      .jump_i      (jump2_q),
      .obs_o       (tx_obs_o)
  );

  `HG_INVARIANT(a_cycle_ns_in_range, clk_i, rst_ni,
                !cycle_valid_q || cycle_length_q == '0 || cycle_ns_q < cycle_length_q)
  `HG_INVARIANT(a_nothing_issued_in_hold, clk_i, rst_ni,
                !step_hold_i || (!issue_set && !issue_step))
  `HG_ASSERT(a_single_wrap, clk_i, rst_ni,
             !restart && !length_zero_q && !inject_q |-> candidate_ns[2][SUM_W-1])

endmodule
