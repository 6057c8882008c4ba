module hg_stamp_to_time
  import hg_pkg::*;
#(
    parameter bit IS_HOST = 1'b0
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic        valid_i,
    input  hg_stamp_t   stamp_i,
    input  hg_obs_t     obs_i,
    input  logic        obs_active_i,
    output logic        observed_o,
    // synced is the consumer's business
    /* verilator lint_off UNUSEDSIGNAL */
    input  hg_timebus_t timebus_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // time of a host frame's first beat
    input logic        host_current_i,
    input logic        host_stepped_i,
    input logic [31:0] host_ns_i,
    input logic [31:0] host_continuous_ns_i,

    output logic        valid_o,
    output hg_arrival_t arrival_o
);

  `include "hg_assert.svh"

  localparam int unsigned LATENCY = 9;
  localparam int unsigned WORD_W = 32;
  localparam int unsigned HALF_W = HG_COUNT_W + 1;
  localparam int unsigned PRODUCT_W = HALF_W + 22;
  localparam int unsigned OFFSET_W = HALF_W + 4;
  localparam int unsigned FRAC_BITS = 16;
  // a quarter of the count range, 2^14 receive cycles of 6.4 ns
  localparam logic [WORD_W-1:0] HELD_AGE_LIMIT = WORD_W'(104857);

  typedef logic [WORD_W-1:0] word_t;
  typedef logic signed [HALF_W-1:0] half_t;
  typedef logic signed [HALF_W+1:0] triple_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [OFFSET_W-1:0] offset_t;
  typedef logic signed [WORD_W:0] back_t;

  // The bridge sees a count edge two to three core cycles late (the
  // synchronizer and the binary register). Taking back the mean, 2.5 core
  // cycles or 4.348 ns, leaves an error within half a core cycle. The stamp
  // holds the count of the cycle before the edge that samples the start word,
  // so one rx cycle (6.4 ns) is added back. The sum is held with 16 fraction
  // bits, and the bias adds the 0.5 ns that rounds the result to the nearest ns.
  localparam product_t CORRECTION_FIX = product_t'(284939 - 419430);
  localparam product_t ROUND_FIX = product_t'(1) <<< (FRAC_BITS - 1);
  localparam product_t BIAS = ROUND_FIX - CORRECTION_FIX;
  localparam offset_t BIAS_HIGH = offset_t'(BIAS >>> FRAC_BITS);
  localparam logic [FRAC_BITS-1:0] BIAS_LOW = BIAS[FRAC_BITS-1:0];

  logic          [LATENCY-1:0] valid_q;

  // snapshot
  half_t                       half_q;
  word_t                       age_q;
  word_t                       continuous_age_q;
  hg_ns_t                      now_q                [LATENCY-1];
  hg_ns_t                      continuous_q         [LATENCY-1];
  logic                        cycle_valid_q        [LATENCY-1];
  hg_cycle_num_t               cycle_num_q          [LATENCY-1];
  hg_cycle_ns_t                cycle_ns_q           [LATENCY-1];
  hg_cycle_ns_t                cycle_len_q          [LATENCY-1];
  word_t                       age_pipe_q           [        6];
  word_t                       continuous_age_pipe_q[        5];

  // The last valid observation of a link is kept in continuous time, which
  // never steps. The bridge takes obs.ns from the bus of the cycle before, and
  // a jump changes the offset between the two times only while it holds the
  // observation invalid, so the offset of the cycle before fits every valid one.
  word_t                       timeline_offset_q;
  logic                        held_valid_q;
  hg_count_t                   held_count_q;
  word_t                       held_continuous_q;
  hg_count_t                   base_count;

  always_ff @(posedge clk_i) begin
    timeline_offset_q <= timebus_i.now.ns[WORD_W-1:0] - timebus_i.continuous_ns[WORD_W-1:0];
    if (obs_i.valid) begin
      held_count_q      <= obs_i.count;
      held_continuous_q <= obs_i.ns[WORD_W-1:0] - timeline_offset_q;
    end
  end

  // dropped while the receive domain is down, since its count restarts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
    end else if (!obs_active_i) begin
      held_valid_q <= 1'b0;
    end else if (obs_i.valid) begin
      held_valid_q <= 1'b1;
    end
  end

  assign observed_o = obs_i.valid || held_valid_q;

  // count difference in half cycles of 3.2 ns
  hg_count_t count_difference;

  assign base_count       = obs_i.valid ? obs_i.count : held_count_q;
  assign count_difference = stamp_i.count - base_count;

  // A host frame's age runs from its stamp, and a link frame's from the
  // observation. After a step since the stamp, or on a link observation held
  // across a jump, the age is taken in continuous time, which places the
  // arrival in the timeline of the conversion cycle. The result can then be
  // 1 ns off, because the two times can differ in their fraction of a ns.
  logic  host_stepped;
  word_t host_age;
  word_t host_continuous_age;
  word_t link_age;
  word_t link_live_age;
  word_t link_held_age;

  assign link_live_age = timebus_i.now.ns[WORD_W-1:0] - obs_i.ns[WORD_W-1:0];
  assign link_held_age = timebus_i.continuous_ns[WORD_W-1:0] - held_continuous_q;
  assign link_age = obs_i.valid ? link_live_age : link_held_age;

  assign host_stepped = !host_current_i && (host_stepped_i || timebus_i.stepped);
  assign host_continuous_age = host_current_i ? '0
                               : timebus_i.continuous_ns[WORD_W-1:0] - host_continuous_ns_i;

  always_comb begin
    host_age = timebus_i.now.ns[WORD_W-1:0] - host_ns_i;
    if (host_current_i) begin
      host_age = '0;
    end
    if (host_stepped) begin
      host_age = host_continuous_age;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      if (IS_HOST) begin
        half_q           <= '0;
        age_q            <= host_age;
        continuous_age_q <= host_continuous_age;
      end else begin
        half_q           <= half_t'({count_difference, stamp_i.lane});
        age_q            <= link_age;
        continuous_age_q <= '0;
      end
      now_q[0]         <= timebus_i.now.ns;
      continuous_q[0]  <= timebus_i.continuous_ns;
      cycle_valid_q[0] <= timebus_i.cycle_valid;
      cycle_num_q[0]   <= timebus_i.cycle_num;
      cycle_ns_q[0]    <= timebus_i.cycle_ns;
      cycle_len_q[0]   <= timebus_i.cycle_len_ns;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int stage = 1; stage < int'(LATENCY) - 1; stage++) begin
      if (valid_q[stage-1]) begin
        now_q[stage]         <= now_q[stage-1];
        continuous_q[stage]  <= continuous_q[stage-1];
        cycle_valid_q[stage] <= cycle_valid_q[stage-1];
        cycle_num_q[stage]   <= cycle_num_q[stage-1];
        cycle_ns_q[stage]    <= cycle_ns_q[stage-1];
        cycle_len_q[stage]   <= cycle_len_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], valid_i};
    end
  end

  // The offset is half x 3.2 ns, and 3.2 x 2^16 is 3 x 0x11111 (within 0.2 ns
  // over the whole 16-bit count range), so the product is built from shifts.
  triple_t                triple_q;
  half_t                  half_pipe_q  [4];
  product_t               times_17_q;
  product_t               times_4369_q;
  logic                   low_carry_q;
  offset_t                partial_q;
  offset_t                offset_q;
  back_t                  back_d;
  logic     [FRAC_BITS:0] low_sum;

  assign low_sum = {1'b0, times_4369_q[FRAC_BITS-1:0]} + {1'b0, BIAS_LOW};
  word_t back_q;
  word_t continuous_back_q;
  word_t continuous_back;

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      triple_q                 <= (triple_t'(half_q) <<< 1) + triple_t'(half_q);
      half_pipe_q[0]           <= half_q;
      age_pipe_q[0]            <= age_q;
      continuous_age_pipe_q[0] <= continuous_age_q;
    end
    if (valid_q[1]) begin
      times_17_q               <= (product_t'(triple_q) <<< 4) + product_t'(triple_q);
      half_pipe_q[1]           <= half_pipe_q[0];
      age_pipe_q[1]            <= age_pipe_q[0];
      continuous_age_pipe_q[1] <= continuous_age_pipe_q[0];
    end
    if (valid_q[2]) begin
      times_4369_q             <= (times_17_q <<< 8) + times_17_q;
      half_pipe_q[2]           <= half_pipe_q[1];
      age_pipe_q[2]            <= age_pipe_q[1];
      continuous_age_pipe_q[2] <= continuous_age_pipe_q[1];
    end
    if (valid_q[3]) begin
      // times 0x11111 is times 0x1111 plus the triple shifted by 16, which
      // only touches the high part
      low_carry_q <= low_sum[FRAC_BITS];
      partial_q     <= offset_t'(times_4369_q >>> FRAC_BITS)
                       + (offset_t'(half_pipe_q[2]) <<< 1) + offset_t'(half_pipe_q[2]);
      age_pipe_q[3] <= age_pipe_q[2];
      continuous_age_pipe_q[3] <= continuous_age_pipe_q[2];
    end
    if (valid_q[4]) begin
      offset_q                 <= partial_q + BIAS_HIGH + offset_t'(low_carry_q);
      age_pipe_q[4]            <= age_pipe_q[3];
      continuous_age_pipe_q[4] <= continuous_age_pipe_q[3];
    end
    if (valid_q[5]) begin
      if (IS_HOST) begin
        back_q            <= age_pipe_q[4];
        continuous_back_q <= continuous_age_pipe_q[4];
      end else begin
        back_q            <= back_d[WORD_W] ? '0 : word_t'(back_d[WORD_W-1:0]);
        continuous_back_q <= '0;
      end
    end
  end

  assign continuous_back = IS_HOST ? continuous_back_q : back_q;

  // How far the arrival lies behind now. A stamp is never later than the
  // cycle that converts it, so a negative result (rounding on a very fresh
  // stamp) is taken as zero.
  assign back_d = back_t'(age_pipe_q[4]) - back_t'(offset_q);

  // low words and the cycle-relative difference
  word_t now_low_q;
  word_t continuous_low_q;
  logic  now_borrow_q;
  logic  continuous_borrow_q;
  back_t cycle_difference_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[6]) begin
      {now_borrow_q, now_low_q} <= {1'b0, now_q[6][WORD_W-1:0]} - {1'b0, back_q};
      {continuous_borrow_q, continuous_low_q} <= {1'b0, continuous_q[6][WORD_W-1:0]}
                                                 - {1'b0, continuous_back};
      cycle_difference_q <= back_t'(cycle_ns_q[6]) - back_t'(back_q);
    end
  end

  // high words and one borrowed cluster cycle
  hg_arrival_t arrival_q;
  back_t       borrowed;

  assign borrowed = cycle_difference_q + back_t'(cycle_len_q[7]);

  always_ff @(posedge clk_i) begin
    if (valid_q[7]) begin
      arrival_q.ns <= {now_q[7][HG_NS_W-1:WORD_W] - word_t'(now_borrow_q), now_low_q};
      arrival_q.continuous_ns <= {
        continuous_q[7][HG_NS_W-1:WORD_W] - word_t'(continuous_borrow_q), continuous_low_q
      };
      arrival_q.cycle_valid <= cycle_valid_q[7];
      if (cycle_len_q[7] == '0 || !cycle_valid_q[7]) begin
        arrival_q.cycle_num <= '0;
        arrival_q.cycle_ns  <= '0;
      end else if (cycle_difference_q[WORD_W]) begin
        arrival_q.cycle_num <= cycle_num_q[7] - 1'b1;
        arrival_q.cycle_ns  <= hg_cycle_ns_t'(borrowed);
      end else begin
        arrival_q.cycle_num <= cycle_num_q[7];
        arrival_q.cycle_ns  <= hg_cycle_ns_t'(cycle_difference_q);
      end
    end
  end

  assign valid_o   = valid_q[LATENCY-1];
  assign arrival_o = arrival_q;

  if (!IS_HOST) begin : g_link_checks
    `HG_ASSERT_IMPLIES(a_observed, clk_i, rst_ni, valid_i, observed_o)
    // both ages of one observation agree to the fraction of a ns
    `HG_ASSERT_IMPLIES(a_held_agrees, clk_i, rst_ni,
                       obs_i.valid && $past(obs_i.valid) && held_valid_q
                       && obs_i.count == held_count_q,
                       link_live_age - link_held_age + 1'b1 <= 2)
    // the count difference to a held observation must not wrap
    `HG_ASSERT_IMPLIES(a_held_recent, clk_i, rst_ni, valid_i && !obs_i.valid,
                       link_held_age < HELD_AGE_LIMIT)
  end

  // one borrowed cycle must be enough, so the arrival is less than a cluster
  // cycle older than the start of the current one
  `HG_ASSERT(a_single_borrow, clk_i, rst_ni,
             valid_q[7] && cycle_valid_q[7] && cycle_len_q[7] != '0
             |-> !cycle_difference_q[WORD_W] || !borrowed[WORD_W])

endmodule
