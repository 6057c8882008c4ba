module hg_arrival_cycle
  import hg_pkg::*;
#(
    parameter int unsigned LANES    = 3,
    parameter int unsigned ARRIVALS = 3
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input hg_cycle_ns_t cycle_len_ns_i,

    input  logic invalid_start_i,
    output logic lane_room_o,

    input logic        valid_i,
    input hg_arrival_t arrival_i,

    output logic        valid_o,
    output hg_arrival_t arrival_o
);

  `include "hg_assert.svh"

  // A lane is taken for 23 core cycles from the conversion that starts it, and
  // a conversion follows its start word by a fixed latency. The ingress port
  // starts a frame on an invalid position only while fewer than LANES such
  // frames started in the 23 cycles before, so every conversion finds a free
  // lane. The port holds at most ARRIVALS frames between their start and their
  // lookup, and the queue has room for all of them.
  localparam int unsigned TAKEN_CYCLES = 23;
  localparam int unsigned LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int unsigned COUNT_W = $clog2(LANES + 1);

  typedef logic [LANE_W-1:0] lane_t;

  function automatic lane_t next_lane(lane_t lane);
    return (32'(lane) == LANES - 1) ? '0 : lane + 1'b1;
  endfunction

  // lane room for the next start
  logic [TAKEN_CYCLES-1:0] recent_starts_q;
  logic [     COUNT_W-1:0] recent_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recent_starts_q <= '0;
      recent_count_q  <= '0;
    end else begin
      recent_starts_q <= {recent_starts_q[TAKEN_CYCLES-2:0], invalid_start_i};
      recent_count_q  <= recent_count_q + COUNT_W'(invalid_start_i)
                         - COUNT_W'(recent_starts_q[TAKEN_CYCLES-1]);
    end
  end

  assign lane_room_o = 32'(recent_count_q) < LANES;

  // An arrival converted on a valid position keeps it. Any other is placed by
  // dividing its time by the cycle length, or at cycle 0 while the length is 0.
  logic incoming_placed;

  assign incoming_placed = arrival_i.cycle_valid || cycle_len_ns_i == '0;

  // arrivals in conversion order
  logic        queue_push;
  logic        queue_pop;
  logic        queue_empty;
  hg_arrival_t queue_entry;
  hg_arrival_t head;
  logic        bypass;

  always_comb begin
    queue_entry             = arrival_i;
    queue_entry.cycle_valid = incoming_placed;
  end

  assign bypass     = valid_i && incoming_placed && queue_empty;
  assign queue_push = valid_i && !bypass;

  hg_ingress_fifo #(
      .WIDTH($bits(hg_arrival_t)),
      .DEPTH(ARRIVALS)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (queue_push),
      .data_i (queue_entry),
      .pop_i  (queue_pop),
      .data_o (head),
      .empty_o(queue_empty)
  );

  // lanes, started and released in conversion order
  logic          lane_busy_q    [LANES];
  logic          lane_finished_q[LANES];
  logic          lane_start     [LANES];
  logic          lane_done      [LANES];
  hg_cycle_num_t lane_quotient  [LANES];
  hg_cycle_ns_t  lane_remainder [LANES];
  lane_t         start_lane_q;
  lane_t         release_lane_q;
  logic          result_ready;
  logic          lane_release;
  logic          lane_free;
  logic          start;

  assign result_ready = lane_done[release_lane_q] || lane_finished_q[release_lane_q];
  assign queue_pop    = !queue_empty && (head.cycle_valid || result_ready);
  assign lane_release = queue_pop && !head.cycle_valid;

  assign lane_free = !lane_busy_q[start_lane_q];

  assign start = valid_i && !incoming_placed;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign lane_start[lane] = start && start_lane_q == lane_t'(lane);

    hg_arrival_divider u_divider (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .start_i    (lane_start[lane]),
        .dividend_i (arrival_i.ns),
        .divisor_i  (cycle_len_ns_i),
        .done_o     (lane_done[lane]),
        .quotient_o (lane_quotient[lane]),
        .remainder_o(lane_remainder[lane])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lane_busy_q[lane]     <= 1'b0;
        lane_finished_q[lane] <= 1'b0;
      end else begin
        if (lane_start[lane]) begin
          lane_busy_q[lane] <= 1'b1;
        end else if (lane_release && release_lane_q == lane_t'(lane)) begin
          lane_busy_q[lane] <= 1'b0;
        end
        if (lane_release && release_lane_q == lane_t'(lane)) begin
          lane_finished_q[lane] <= 1'b0;
        end else if (lane_done[lane]) begin
          lane_finished_q[lane] <= 1'b1;
        end
      end
    end

    `HG_ASSERT_IMPLIES(a_lane_free_at_start, clk_i, rst_ni, lane_start[lane], !lane_busy_q[lane])
    `HG_ASSERT_IMPLIES(a_result_only_busy, clk_i, rst_ni, lane_done[lane], lane_busy_q[lane])
    `HG_ASSERT_IMPLIES(a_released_when_done, clk_i, rst_ni, lane_done[lane],
                       lane_release && release_lane_q == lane_t'(lane))
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_lane_q   <= '0;
      release_lane_q <= '0;
    end else begin
      if (start) begin
        start_lane_q <= next_lane(start_lane_q);
      end
      if (lane_release) begin
        release_lane_q <= next_lane(release_lane_q);
      end
    end
  end

  // released arrivals
  logic        valid_q;
  hg_arrival_t arrival_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= bypass || queue_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bypass) begin
      arrival_q <= queue_entry;
    end else if (queue_pop) begin
      arrival_q <= head;
      if (!head.cycle_valid) begin
        arrival_q.cycle_valid <= 1'b1;
        arrival_q.cycle_num   <= lane_quotient[release_lane_q];
        arrival_q.cycle_ns    <= lane_remainder[release_lane_q];
      end
    end
  end

  assign valid_o   = valid_q;
  assign arrival_o = arrival_q;

  // checks
  logic         [   LANE_W:0] lanes_busy;
  logic         [COUNT_W-1:0] unplaced_q;
  hg_cycle_ns_t               lane_length_q      [LANES];
  hg_cycle_ns_t               released_length_q;
  logic                       released_divided_q;

  always_comb begin
    lanes_busy = '0;
    for (int lane = 0; lane < int'(LANES); lane++) begin
      lanes_busy += (LANE_W + 1)'(lane_busy_q[lane]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unplaced_q         <= '0;
      released_divided_q <= 1'b0;
    end else begin
      unplaced_q <= unplaced_q + COUNT_W'(valid_i && !incoming_placed) - COUNT_W'(lane_release);
      released_divided_q <= lane_release;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < int'(LANES); lane++) begin
      if (lane_start[lane]) begin
        lane_length_q[lane] <= cycle_len_ns_i;
      end
    end
    if (lane_release) begin
      released_length_q <= lane_length_q[release_lane_q];
    end
  end

  `HG_ASSERT_IMPLIES(a_start_with_lane, clk_i, rst_ni, invalid_start_i, lane_room_o)
  `HG_INVARIANT(a_recent_bounded, clk_i, rst_ni, 32'(recent_count_q) <= LANES)

  // every unplaced arrival is in a lane, the oldest in the release lane
  `HG_ASSERT_IMPLIES(a_lane_at_conversion, clk_i, rst_ni, start, lane_free)
  `HG_INVARIANT(a_unplaced_in_lanes, clk_i, rst_ni, 32'(unplaced_q) == 32'(lanes_busy))
  `HG_ASSERT_IMPLIES(a_head_in_lane, clk_i, rst_ni, !queue_empty && !head.cycle_valid,
                     lane_busy_q[release_lane_q])
  `HG_ASSERT_IMPLIES(a_released_placed, clk_i, rst_ni, valid_o, arrival_o.cycle_valid)
  `HG_ASSERT_IMPLIES(a_released_in_cycle, clk_i, rst_ni, valid_o && released_divided_q,
                     released_length_q != '0 && arrival_o.cycle_ns < released_length_q)

endmodule
