module hg_egress_wire
  import hg_pkg::*;
#(
    parameter int unsigned SLOTS     = 32,
    parameter int unsigned BACKLOG_W = 18,
    parameter int unsigned OVERHEAD  = HG_PREAMBLE_BYTES + HG_FCS_BYTES + HG_MAX_GAP_BYTES
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic      live_i,
    input logic      handoff_i,
    input hg_len_t   length_i,
    input logic      launch_i,
    input hg_count_t launch_count_i,
    input hg_count_t now_count_i,
    input logic      sent_i,

    output logic [BACKLOG_W-1:0] ahead_o
);

  `include "hg_assert.svh"

  // Frames handed to the transmitter stay listed until it reports them sent.
  // The oldest one is counted down at the wire rate once it has surely
  // started, GAP_CYCLES after the report of the frame before it and
  // START_CYCLES after its own handoff. A launch-tagged frame also waits
  // until the observed transmit count, which lags the true one, reaches its
  // launch count.
  localparam int unsigned PTR_W = $clog2(SLOTS);
  localparam int unsigned STAMP_W = 6;
  localparam int unsigned FRACTION_W = 6;
  localparam int unsigned PROGRESS_W = BACKLOG_W + FRACTION_W;
  // 10 tx cycles for the crossing and start, one for the write register
  localparam logic [STAMP_W-1:0] START_CYCLES = STAMP_W'(38);
  // the largest gap, 12 ns
  localparam logic [STAMP_W-1:0] GAP_CYCLES = STAMP_W'(7);
  // 64ths of a byte per core cycle at 10 Gb/s, rounded down
  localparam logic [PROGRESS_W-1:0] WIRE_STEP = PROGRESS_W'(139);

  typedef struct packed {
    hg_len_t            length;
    logic               launch;
    hg_count_t          launch_count;
    logic [STAMP_W-1:0] stamp;
  } hg_egress_wire_t;

  hg_egress_wire_t [SLOTS-1:0] slot_q;
  logic [PTR_W:0] write_q;
  logic [PTR_W:0] read_q;
  hg_egress_wire_t head;
  logic empty;
  logic full;
  logic pop;
  logic [BACKLOG_W-1:0] total_q;
  logic [BACKLOG_W-1:0] push_bytes;
  logic [BACKLOG_W-1:0] pop_bytes;
  logic [STAMP_W-1:0] cycle_q;
  logic [STAMP_W-1:0] head_age;
  logic head_new_q;
  logic [STAMP_W-1:0] head_wait_q;
  logic [PROGRESS_W-1:0] progress_q;
  logic [PROGRESS_W-1:0] progress_next;
  logic [PROGRESS_W-1:0] progress_limit;
  hg_count_t launch_diff;
  logic launch_pending;
  logic launch_reached_q;
  logic running;

  assign empty = write_q == read_q;
  assign full = (write_q - read_q) == (PTR_W + 1)'(SLOTS);
  assign head = slot_q[read_q[PTR_W-1:0]];
  assign pop = sent_i && !empty;
  assign push_bytes = handoff_i ? BACKLOG_W'(length_i) + BACKLOG_W'(OVERHEAD) : '0;
  assign pop_bytes = pop ? BACKLOG_W'(head.length) + BACKLOG_W'(OVERHEAD) : '0;
  assign head_age = cycle_q - head.stamp;
  assign progress_limit = {BACKLOG_W'(head.length) + BACKLOG_W'(OVERHEAD), FRACTION_W'(0)};
  assign progress_next = progress_q + WIRE_STEP;
  assign launch_diff = now_count_i - head.launch_count;
  assign launch_pending = head.launch && launch_diff[HG_COUNT_W-1];
  assign running = !empty && !head_new_q && head_wait_q == '0 && launch_reached_q
                && progress_q != progress_limit;
  assign ahead_o = total_q - progress_q[PROGRESS_W-1:FRACTION_W];

  always_ff @(posedge clk_i) begin
    if (handoff_i) begin
      slot_q[write_q[PTR_W-1:0]] <= '{
          length: length_i,
          launch: launch_i,
          launch_count: launch_count_i,
          stamp: cycle_q
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q          <= '0;
      read_q           <= '0;
      total_q          <= '0;
      cycle_q          <= '0;
      head_new_q       <= 1'b0;
      head_wait_q      <= '0;
      launch_reached_q <= 1'b0;
      progress_q       <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;

      // nothing listed survives a transmitter or FIFO reset
      if (!live_i) begin
        read_q  <= write_q;
        total_q <= '0;
      end else begin
        if (handoff_i) write_q <= write_q + 1'b1;
        if (pop) read_q <= read_q + 1'b1;
        total_q <= total_q + push_bytes - pop_bytes;
      end

      // start of the oldest frame
      head_new_q <= pop || (handoff_i && empty);
      if (head_new_q) begin
        if (head_age >= START_CYCLES - GAP_CYCLES) begin
          head_wait_q <= GAP_CYCLES;
        end else begin
          head_wait_q <= START_CYCLES - head_age;
        end
      end else if (head_wait_q != '0) begin
        head_wait_q <= head_wait_q - 1'b1;
      end

      // A new head blocks the count for at least two cycles, which covers
      // the register stage of its launch compare.
      launch_reached_q <= !launch_pending;

      if (!live_i || pop) begin
        progress_q <= '0;
      end else if (running) begin
        progress_q <= progress_next > progress_limit ? progress_limit : progress_next;
      end
    end
  end

  `HG_INVARIANT(a_room, clk_i, rst_ni, !(handoff_i && full))
  `HG_INVARIANT(a_report_listed, clk_i, rst_ni, !(sent_i && live_i && empty))
  `HG_ASSERT(a_launch_reached, clk_i, rst_ni, running |-> !$past(launch_pending))
  `HG_INVARIANT(a_progress_bound, clk_i, rst_ni, empty || progress_q <= progress_limit)
  `HG_INVARIANT(a_ahead_positive, clk_i, rst_ni,
                32'(total_q) >= 32'(progress_q[PROGRESS_W-1:FRACTION_W]))

endmodule
