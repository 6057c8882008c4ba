module hg_table_walker
  import hg_pkg::*;
(
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // the walker works on cycle position, synchronized and continuous time
    /* verilator lint_off UNUSEDSIGNAL */
    input hg_timebus_t timebus_i,
    input hg_epoch_t epoch_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // only the lengths are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input hg_table_info_t [1:0] table_info_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic          read_o,
    output logic          read_bank_o,
    output hg_entry_idx_t read_index_o,
    input  logic          read_valid_i,
    input  hg_entry_t     read_entry_i,

    output logic                 entry_valid_o,
    input  logic                 entry_ready_i,
    output hg_stream_t           entry_stream_o,
    output hg_cycle_num_t        entry_target_o,
    output hg_ns_t               entry_launch_ns_o,
    output hg_ns_t               entry_launch_cont_ns_o,
    output logic          [31:0] entry_time_o,

    output logic        running_o,
    output logic        hold_o,
    output logic        next_known_o,
    output logic [31:0] next_time_o
);

  `include "hg_assert.svh"

  localparam int unsigned GEN_W = 3;

  typedef logic [GEN_W-1:0] gen_t;

  // An empty table is walked as one placeholder entry this far ahead of the
  // next cycle start, so the walker moves on in time and the guard keeps a
  // bound while a bank without entries is in use.
  localparam int unsigned PLACEHOLDER_NS = 64;

  // Lower-class frames committed before a start were not guarded, so the seek
  // that follows a start also passes over every entry due less than the
  // activation margin after it.
  typedef logic [HG_CYCLE_NS_W:0] limit_ns_t;
  localparam limit_ns_t START_MARGIN = limit_ns_t'(HG_ACTIVATION_MARGIN_NS);

  typedef enum logic [1:0] {
    WALK_IDLE = 2'd0,
    WALK_SEEK = 2'd1,
    WALK_RUN  = 2'd2
  } walk_state_e;

  typedef struct packed {
    gen_t          gen;
    logic          placeholder;
    hg_cycle_num_t cycle;
    hg_entry_idx_t index;
    logic          bank;
    hg_entry_t     entry;
  } candidate_t;

  // time sample
  hg_timebus_t time_q;
  logic        time_live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_q <= '0;
    end else begin
      time_q <= timebus_i;
    end
  end

  // the current bus too, so that no entry of the old timeline is handed over
  // in the cycle of a step
  assign time_live = epoch_i.running && time_q.cycle_valid && !time_q.stepped
                  && timebus_i.cycle_valid && !timebus_i.stepped && time_q.cycle_len_ns != '0;

  // Lower classes wait while the schedule runs and the position is invalid,
  // and through the seek that follows, because the guard has no entry of the
  // new timeline until the seek ends. The walker leaves idle in the cycle
  // after the position is valid, so the two terms of the hold meet.
  logic position_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      position_hold_q <= 1'b0;
    end else begin
      position_hold_q <= epoch_i.running && !(time_q.cycle_valid && !time_q.stepped
                                              && timebus_i.cycle_valid && !timebus_i.stepped);
    end
  end

  // walker state
  walk_state_e            state_q;
  gen_t                   gen_q;
  hg_cycle_num_t          cursor_cycle_q;
  hg_entry_idx_t          cursor_index_q;
  logic                   cursor_moved_q;
  logic                   bank_q;
  logic                   seek_wait_q;
  logic                   need_load_q;
  logic                   loaded_valid_q;
  candidate_t             loaded_q;
  logic                   next_known_q;
  logic            [31:0] next_time_q;
  logic                   next_check_q;
  logic            [31:0] next_shift_q;
  logic            [31:0] next_result_q;
  logic            [31:0] next_below_q;
  logic                   next_earlier;
  logic                   next_later;

  // start limit, the cycle position of the start plus the margin
  logic                   fresh_q;
  logic                   limit_active_q;
  logic                   limit_busy_q;
  logic                   start_check_q;
  hg_cycle_num_t          limit_cycle_q;
  limit_ns_t              limit_ns_q;

  hg_entry_count_t        length;
  logic                   bank_ready;
  logic                   at_entry;
  logic                   at_empty;
  logic                   last_entry;
  logic                   issue;
  logic                   issue_read;
  logic                   issue_placeholder;

  assign length = table_info_i[bank_q].length;
  assign bank_ready = !cursor_moved_q;
  assign at_entry = hg_entry_count_t'(cursor_index_q) < length;
  assign at_empty = length == '0;
  assign last_entry = hg_entry_count_t'(cursor_index_q) + 1'b1 >= length;

  assign issue = bank_ready && ((state_q == WALK_SEEK && !seek_wait_q && !limit_busy_q)
                             || (state_q == WALK_RUN && need_load_q));
  assign issue_read = issue && at_entry;
  assign issue_placeholder = issue && at_empty;

  assign read_o = issue_read;
  assign read_bank_o = bank_q;
  assign read_index_o = cursor_index_q;

  // candidate of the last issue, from the RAM or a placeholder
  logic       issued_q;
  logic       issued_placeholder_q;
  candidate_t issued_tag_q;
  candidate_t issued;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q             <= 1'b0;
      issued_placeholder_q <= 1'b0;
      issued_tag_q         <= '0;
    end else begin
      issued_q <= issue_read || issue_placeholder;
      issued_placeholder_q <= issue_placeholder;
      issued_tag_q <= '{
          gen: gen_q,
          placeholder: issue_placeholder,
          cycle: cursor_cycle_q,
          index: cursor_index_q,
          bank: bank_q,
          entry: '0
      };
    end
  end

  always_comb begin
    issued = issued_tag_q;
    if (issued_placeholder_q) begin
      issued.entry = '{
          offset: time_q.cycle_len_ns - hg_cycle_ns_t'(PLACEHOLDER_NS),
          stream: '0,
          next_cycle: 1'b0
      };
    end else begin
      issued.entry = read_entry_i;
    end
  end

  // entry selection, then the launch-time arithmetic
  logic                 eval0_valid_d;
  candidate_t           eval0_d;
  logic                 eval0_valid_q;
  candidate_t           eval0_q;
  logic                 result_valid;
  candidate_t           result_candidate;
  hg_cycle_num_t        result_target;
  logic                 result_due;
  logic                 result_early;
  logic          [31:0] result_time;
  hg_ns_t               result_sync;
  hg_ns_t               result_cont;

  always_comb begin
    eval0_valid_d = 1'b0;
    eval0_d       = issued;
    if (state_q == WALK_SEEK && issued_q) begin
      eval0_valid_d = 1'b1;
    end else if (state_q == WALK_RUN && loaded_valid_q) begin
      eval0_valid_d = 1'b1;
      eval0_d       = loaded_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eval0_valid_q <= 1'b0;
    end else begin
      eval0_valid_q <= eval0_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    eval0_q <= eval0_d;
  end

  hg_launch_time #(
      .TAG_W($bits(candidate_t))
  ) u_launch (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .time_i       (time_q),
      .limit_cycle_i(limit_cycle_q),
      .limit_ns_i   (limit_ns_q),
      .valid_i      (eval0_valid_q),
      .tag_i        (eval0_q),
      .cycle_i      (eval0_q.cycle),
      .offset_i     (eval0_q.entry.offset),
      .next_cycle_i (eval0_q.entry.next_cycle),
      .valid_o      (result_valid),
      .tag_o        (result_candidate),
      .target_o     (result_target),
      .due_o        (result_due),
      .early_o      (result_early),
      .time_o       (result_time),
      .sync_o       (result_sync),
      .cont_o       (result_cont)
  );

  // walker control
  logic          result;
  logic          reload;
  logic          hand_over;
  walk_state_e   state_d;
  gen_t          gen_d;
  hg_cycle_num_t cursor_cycle_d;
  hg_entry_idx_t cursor_index_d;
  logic          cursor_moved_d;
  logic          seek_wait_d;
  logic          need_load_d;
  logic          loaded_valid_d;
  candidate_t    loaded_d;

  assign result = result_valid && result_candidate.gen == gen_q;

  // the bank of the loaded entry's cycle changed at a commit point, or the
  // length it was read under no longer holds
  assign reload = state_q == WALK_RUN && loaded_valid_q && bank_ready
               && (loaded_q.bank != bank_q
                   || (loaded_q.placeholder ? !at_empty : !at_entry));

  // Once the seek has ended every entry is offered when due and held until it
  // is taken, however late, because the slot service can still be waiting for
  // the wire with the frame of the entry before. Only a stop, a step or a
  // reload withdraws it.
  assign entry_valid_o = state_q == WALK_RUN && result && result_due
                      && !result_candidate.placeholder && !reload && time_live;
  assign hand_over = entry_valid_o && entry_ready_i;

  always_comb begin
    state_d        = state_q;
    gen_d          = gen_q;
    cursor_cycle_d = cursor_cycle_q;
    cursor_index_d = cursor_index_q;
    cursor_moved_d = 1'b0;
    seek_wait_d    = seek_wait_q;
    need_load_d    = need_load_q;
    loaded_valid_d = loaded_valid_q;
    loaded_d       = loaded_q;

    // issue
    if (issue) begin
      if (at_entry) begin
        if (state_q == WALK_SEEK) begin
          if (last_entry) begin
            cursor_cycle_d = cursor_cycle_q + 1'b1;
            cursor_moved_d = 1'b1;
            cursor_index_d = '0;
          end else begin
            cursor_index_d = cursor_index_q + 1'b1;
          end
        end else begin
          need_load_d = 1'b0;
        end
      end else if (at_empty) begin
        if (state_q == WALK_SEEK) begin
          seek_wait_d = 1'b1;
        end else begin
          need_load_d = 1'b0;
        end
      end else begin
        // the table shrank below the cursor
        cursor_cycle_d = cursor_cycle_q + 1'b1;
        cursor_moved_d = 1'b1;
        cursor_index_d = '0;
      end
    end

    // loaded entry in normal operation
    if (state_q == WALK_RUN && issued_q && !need_load_q && !loaded_valid_q) begin
      loaded_valid_d = 1'b1;
      loaded_d       = issued;
      loaded_d.gen   = gen_q;
    end

    // results
    if (state_q == WALK_SEEK && result) begin
      if (!result_due && !(limit_active_q && result_early)) begin
        state_d        = WALK_RUN;
        gen_d          = gen_q + 1'b1;
        cursor_cycle_d = result_candidate.cycle;
        cursor_moved_d = 1'b1;
        cursor_index_d = result_candidate.index;
        seek_wait_d    = 1'b0;
        need_load_d    = 1'b0;
        loaded_valid_d = 1'b1;
        loaded_d       = result_candidate;
        loaded_d.gen   = gen_q + 1'b1;
      end else if (result_candidate.placeholder) begin
        cursor_cycle_d = result_candidate.cycle + 1'b1;
        cursor_moved_d = 1'b1;
        cursor_index_d = '0;
        seek_wait_d    = 1'b0;
      end
    end

    if (reload) begin
      gen_d          = gen_q + 1'b1;
      loaded_valid_d = 1'b0;
      need_load_d    = 1'b1;
    end else if (state_q == WALK_RUN && result && result_due
                 && (hand_over || result_candidate.placeholder)) begin
      gen_d          = gen_q + 1'b1;
      loaded_valid_d = 1'b0;
      need_load_d    = 1'b1;
      if (result_candidate.placeholder || last_entry) begin
        cursor_cycle_d = cursor_cycle_q + 1'b1;
        cursor_moved_d = 1'b1;
        cursor_index_d = '0;
      end else begin
        cursor_index_d = cursor_index_q + 1'b1;
      end
    end

    // start and stop
    if (!time_live) begin
      state_d        = WALK_IDLE;
      gen_d          = gen_q + 1'b1;
      seek_wait_d    = 1'b0;
      need_load_d    = 1'b0;
      loaded_valid_d = 1'b0;
    end else if (state_q == WALK_IDLE) begin
      state_d        = WALK_SEEK;
      cursor_cycle_d = time_q.cycle_num;
      cursor_moved_d = 1'b1;
      cursor_index_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= WALK_IDLE;
      gen_q          <= '0;
      cursor_cycle_q <= '0;
      cursor_index_q <= '0;
      cursor_moved_q <= 1'b1;
      bank_q         <= 1'b0;
      seek_wait_q    <= 1'b0;
      need_load_q    <= 1'b0;
      loaded_valid_q <= 1'b0;
      loaded_q       <= '0;
      next_known_q   <= 1'b0;
      next_time_q    <= '0;
    end else begin
      state_q <= state_d;
      gen_q <= gen_d;
      cursor_cycle_q <= cursor_cycle_d;
      cursor_index_q <= cursor_index_d;
      cursor_moved_q <= cursor_moved_d;
      seek_wait_q <= seek_wait_d;
      need_load_q <= need_load_d;
      loaded_valid_q <= loaded_valid_d;
      loaded_q <= loaded_d;

      // the shadow bank from a pending boundary on, and before a held since
      bank_q <= (epoch_i.pending && $signed(
          cursor_cycle_q - epoch_i.pending_cycle
      ) >= 0) || (epoch_i.since_held && $signed(
          cursor_cycle_q - epoch_i.since_cycle
      ) < 0) ? !epoch_i.active : epoch_i.active;

      if (gen_d != gen_q) begin
        next_known_q <= 1'b0;
      end else if (state_q == WALK_RUN && result && !next_known_q) begin
        next_known_q <= 1'b1;
        next_time_q  <= result_time;
      end else if (next_earlier) begin
        next_time_q <= next_result_q;
      end else if (next_later) begin
        next_time_q <= next_below_q;
      end
    end
  end

  // The continuous time of an entry comes from synchronized and continuous
  // time to the whole ns. After a set, or while the rate is corrected, their
  // fractions differ, so the result of one entry can flip by 1 ns from pass
  // to pass. Every change of the guard time holds lower classes for a few
  // cycles, so the held time only moves to keep the newest result at most
  // 1 ns after it. The guard may then be 1 ns stricter than the result.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_check_q  <= 1'b0;
      next_shift_q  <= '0;
      next_result_q <= '0;
      next_below_q  <= '0;
    end else begin
      next_check_q  <= state_q == WALK_RUN && result && next_known_q && gen_d == gen_q
                    && !next_earlier && !next_later;
      next_shift_q <= result_time - next_time_q;
      next_result_q <= result_time;
      next_below_q <= result_time - 32'd1;
    end
  end

  assign next_earlier = next_check_q && next_shift_q[31];
  assign next_later   = next_check_q && !next_shift_q[31] && next_shift_q > 32'd1;

  // start limit, brought into the cycle by one subtraction per core cycle
  logic                     seek_begins;
  logic                     seek_ends;
  logic [HG_CYCLE_NS_W+1:0] limit_left;

  assign seek_begins = state_q == WALK_IDLE && time_live;
  assign seek_ends   = state_q == WALK_SEEK && state_d == WALK_RUN;
  assign limit_left  = {1'b0, limit_ns_q} - {2'b00, time_q.cycle_len_ns};

  // Fresh resets low, so a proof harness can start with a running schedule
  // and a plain seek. In the switch the schedule is stopped out of reset,
  // which sets it before any start.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q        <= 1'b0;
      limit_active_q <= 1'b0;
      limit_busy_q   <= 1'b0;
      start_check_q  <= 1'b0;
      limit_cycle_q  <= '0;
      limit_ns_q     <= '0;
    end else begin
      fresh_q <= !epoch_i.running || (fresh_q && !seek_ends);

      if (!time_live || seek_ends) begin
        limit_active_q <= 1'b0;
        limit_busy_q   <= 1'b0;
      end else if (seek_begins && fresh_q) begin
        limit_active_q <= 1'b1;
        limit_busy_q   <= 1'b1;
        limit_cycle_q  <= time_q.cycle_num;
        limit_ns_q     <= {1'b0, time_q.cycle_ns} + START_MARGIN;
      end else if (limit_busy_q) begin
        if (limit_left[HG_CYCLE_NS_W+1]) begin
          limit_busy_q <= 1'b0;
        end else begin
          limit_cycle_q <= limit_cycle_q + 1'b1;
          limit_ns_q    <= limit_left[HG_CYCLE_NS_W:0];
        end
      end

      // the first entry handed over after a start seek
      if (!time_live || hand_over) begin
        start_check_q <= 1'b0;
      end else if (seek_ends && limit_active_q) begin
        start_check_q <= 1'b1;
      end
    end
  end

  assign entry_stream_o         = result_candidate.entry.stream;
  assign entry_target_o         = result_target;
  assign entry_launch_ns_o      = result_sync;
  assign entry_launch_cont_ns_o = result_cont;
  assign entry_time_o           = result_time;

  assign running_o              = state_q != WALK_IDLE;
  assign hold_o                 = position_hold_q || state_q == WALK_SEEK;
  assign next_known_o           = state_q == WALK_RUN && next_known_q;
  assign next_time_o            = next_time_q;

  `HG_INVARIANT(a_read_in_range, clk_i, rst_ni, !read_o || hg_entry_count_t'(read_index_o) < length)
  `HG_INVARIANT(a_read_returns, clk_i, rst_ni, read_valid_i == (issued_q && !issued_placeholder_q))
  `HG_INVARIANT(a_hand_over_runs, clk_i, rst_ni, !entry_valid_o || time_live)
  `HG_INVARIANT(a_no_load_while_pending, clk_i, rst_ni, !(need_load_q && loaded_valid_q))
  `HG_INVARIANT(a_start_seek_waits, clk_i, rst_ni, !limit_busy_q || !issue)
  `HG_INVARIANT(a_start_margin, clk_i, rst_ni, !(hand_over && start_check_q && result_early))
  `HG_ASSERT_NEXT(a_entry_held, clk_i, rst_ni, entry_valid_o && !entry_ready_i,
                  entry_valid_o && entry_stream_o == $past(entry_stream_o)
                  && entry_target_o == $past(entry_target_o) || !time_live || reload)
  `HG_ASSERT_IMPLIES(a_hand_over_in_lead, clk_i, rst_ni, hand_over, $signed
                     (entry_time_o - timebus_i.continuous_ns[31:0]) <= $signed
                     (32'(HG_DISPATCH_LEAD_NS)))

`ifndef SYNTHESIS
  // the held guard time of one entry moves seldom, or the guard never settles
  localparam int unsigned STEADY_CYCLES = 16;

  logic                             steady_known_q;
  logic [                     31:0] steady_time_q;
  logic [$clog2(STEADY_CYCLES)-1:0] steady_quiet_q;
  logic                             steady_move;

  assign steady_move = steady_known_q && next_known_q && next_time_q != steady_time_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      steady_known_q <= 1'b0;
      steady_time_q  <= '0;
      steady_quiet_q <= '0;
    end else begin
      steady_known_q <= next_known_q;
      steady_time_q  <= next_time_q;
      if (steady_move) begin
        steady_quiet_q <= '1;
      end else if (steady_quiet_q != '0) begin
        steady_quiet_q <= steady_quiet_q - 1'b1;
      end
    end
  end

  `HG_INVARIANT(a_next_time_steady, clk_i, rst_ni, !steady_move || steady_quiet_q == '0)
`endif

endmodule
