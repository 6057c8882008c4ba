module hg_commit_ctrl
  import hg_pkg::*;
  import hg_reconfig_pkg::*;
(
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // the absolute time fields are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input hg_timebus_t timebus_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic control_valid_i,
    input logic control_active_bank_i,
    input logic control_started_i,

    input logic          commit_valid_i,
    input hg_cycle_num_t commit_cycle_i,
    input logic          abort_valid_i,

    input logic [1:0] bank_written_i,
    input logic [1:0] bank_writing_i,
    input logic       validate_start_i,
    input logic       validate_bank_i,
    input logic       validate_done_i,
    input logic       validate_ok_i,

    output hg_epoch_t              epoch_o,
    output logic             [1:0] bank_writable_o,
    output logic             [1:0] validated_o,
    output logic                   schedule_changed_o,
    output logic                   evaluating_o,
    output logic                   armed_o,
    output logic                   pending_o,
    output logic                   retiring_o,
    output hg_sched_result_e       result_o,
    output hg_cycle_num_t          activated_cycle_o,
    output logic                   step_hold_o,
    output logic                   activated_o,
    output logic                   refused_o
);

  `include "hg_assert.svh"

  localparam int unsigned RETIRE_W = $clog2(HG_RETIRE_CYCLES + 1);
  localparam hg_cycle_ns_t MARGIN = hg_cycle_ns_t'(HG_ACTIVATION_MARGIN_NS);

  // Steps are held from this long before the commit point. A step that takes
  // effect earlier reaches the armed state through the time pipeline and
  // refuses the commit, so none can fall between the commit point and the flip.
  localparam hg_cycle_ns_t HOLD_LEAD = hg_cycle_ns_t'(64);

  typedef enum logic [2:0] {
    COMMIT_IDLE,
    COMMIT_LOAD,
    COMMIT_EVAL,
    COMMIT_ARMED,
    COMMIT_PENDING
  } commit_state_e;

  // time base view, two register stages
  hg_cycle_num_t cycle_num_q;
  hg_cycle_ns_t  cycle_ns_q;
  hg_cycle_ns_t  cycle_len_q;
  hg_cycle_ns_t  cycle_len_last_q;
  logic          cycle_valid_q;
  logic          synced_q;
  logic          stepped_q;
  hg_cycle_num_t distance_q;
  hg_cycle_ns_t  threshold_q;
  hg_cycle_ns_t  hold_threshold_q;
  logic          near_end_q;
  logic          near_hold_q;
  logic          short_cycle_q;
  logic          position_ok_q;
  logic          synced_late_q;
  logic          stepped_late_q;
  logic          length_changed_q;
  hg_cycle_num_t target_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_num_q      <= '0;
      cycle_ns_q       <= '0;
      cycle_len_q      <= '0;
      cycle_len_last_q <= '0;
      cycle_valid_q    <= 1'b0;
      synced_q         <= 1'b0;
      stepped_q        <= 1'b0;
      distance_q       <= '0;
      threshold_q      <= '0;
      hold_threshold_q <= '0;
      near_end_q       <= 1'b0;
      near_hold_q      <= 1'b0;
      short_cycle_q    <= 1'b1;
      position_ok_q    <= 1'b0;
      synced_late_q    <= 1'b0;
      stepped_late_q   <= 1'b0;
      length_changed_q <= 1'b0;
    end else begin
      cycle_num_q      <= timebus_i.cycle_num;
      cycle_ns_q       <= timebus_i.cycle_ns;
      cycle_len_q      <= timebus_i.cycle_len_ns;
      cycle_len_last_q <= cycle_len_q;
      cycle_valid_q    <= timebus_i.cycle_valid;
      synced_q         <= timebus_i.synced;
      stepped_q        <= timebus_i.stepped;

      distance_q       <= target_q - cycle_num_q;
      threshold_q      <= cycle_len_q - MARGIN;
      hold_threshold_q <= cycle_len_q - MARGIN - HOLD_LEAD;
      near_end_q       <= cycle_ns_q >= threshold_q;
      near_hold_q      <= cycle_ns_q >= hold_threshold_q;
      short_cycle_q    <= cycle_len_q < MARGIN + HOLD_LEAD;
      position_ok_q    <= cycle_valid_q && !stepped_q;
      synced_late_q    <= synced_q;
      stepped_late_q   <= stepped_q;
      length_changed_q <= cycle_len_q != cycle_len_last_q;
    end
  end

  logic boundary_reached;
  logic point_reached;
  logic hold_reached;

  assign boundary_reached = distance_q[HG_CYCLE_NUM_W-1] || distance_q == '0;
  assign point_reached    = boundary_reached || (distance_q == hg_cycle_num_t'(1) && near_end_q);
  assign hold_reached     = boundary_reached || (distance_q == hg_cycle_num_t'(1) && near_hold_q);

  // commands and state
  commit_state_e                   state_q;
  commit_state_e                   state_d;
  hg_epoch_t                       epoch_q;
  hg_epoch_t                       epoch_d;
  logic             [         1:0] validated_q;
  logic             [         1:0] validated_d;
  logic             [RETIRE_W-1:0] retire_q;
  logic             [RETIRE_W-1:0] retire_d;
  hg_sched_result_e                result_q;
  hg_sched_result_e                result_d;
  hg_cycle_num_t                   activated_cycle_q;
  logic                            write_pending_q;
  logic                            step_hold_q;
  logic                            activated_q;
  logic                            refused_q;
  logic                            activate;
  logic                            refuse;
  logic                            start;
  logic                            stop;
  logic                            shadow;

  assign shadow = !epoch_q.active;
  assign start  = control_valid_i && control_started_i && !epoch_q.running;
  assign stop   = control_valid_i && !control_started_i;

  always_comb begin
    state_d  = state_q;
    epoch_d  = epoch_q;
    result_d = result_q;
    retire_d = (retire_q != '0) ? retire_q - 1'b1 : '0;
    activate = 1'b0;
    refuse   = 1'b0;

    // since trails far behind outside a retire interval
    if (retire_q == '0) begin
      epoch_d.since_cycle = cycle_num_q - HG_SINCE_TRAIL;
      epoch_d.since_held  = 1'b0;
    end

    // a busy commit leaves the one in progress alone, whose own outcome in
    // the same cycle is reported instead
    if (commit_valid_i && epoch_q.running && state_q != COMMIT_IDLE) begin
      result_d = HG_SCHED_BUSY;
      refuse   = 1'b1;
    end

    unique case (state_q)
      COMMIT_IDLE: begin
        if (commit_valid_i && !epoch_q.running) begin
          result_d = HG_SCHED_NOT_STARTED;
          refuse   = 1'b1;
        end else if (commit_valid_i) begin
          state_d = COMMIT_LOAD;
        end
      end

      // the distance to the new target is known one cycle after loading it
      COMMIT_LOAD: state_d = COMMIT_EVAL;

      // A write in progress at the command may complete during the evaluation,
      // so it is judged by the flag taken when the command was performed.
      COMMIT_EVAL: begin
        state_d = COMMIT_IDLE;
        refuse  = 1'b1;
        if (write_pending_q) begin
          result_d = HG_SCHED_WRITE_PENDING;
        end else if (!validated_q[shadow] || bank_written_i[shadow]) begin
          result_d = HG_SCHED_NOT_VALIDATED;
        end else if (short_cycle_q) begin
          result_d = HG_SCHED_SHORT_CYCLE;
        end else if (!position_ok_q) begin
          result_d = HG_SCHED_STEPPED;
        end else if (!synced_late_q) begin
          result_d = HG_SCHED_UNSYNC;
        end else if (hold_reached) begin
          result_d = HG_SCHED_LATE;
        end else begin
          state_d  = COMMIT_ARMED;
          result_d = HG_SCHED_ARMED;
          refuse   = 1'b0;
        end
      end

      COMMIT_ARMED: begin
        if (abort_valid_i) begin
          state_d  = COMMIT_IDLE;
          result_d = HG_SCHED_ABORTED;
        end else if (!position_ok_q || stepped_late_q) begin
          state_d  = COMMIT_IDLE;
          result_d = HG_SCHED_STEPPED;
          refuse   = 1'b1;
        end else if (!synced_late_q) begin
          state_d  = COMMIT_IDLE;
          result_d = HG_SCHED_SYNC_LOST;
          refuse   = 1'b1;
        end else if (point_reached) begin
          state_d               = COMMIT_PENDING;
          result_d              = HG_SCHED_PENDING;
          epoch_d.pending       = 1'b1;
          epoch_d.pending_cycle = target_q;
        end
      end

      // past the commit point the activation always happens
      COMMIT_PENDING: begin
        if (boundary_reached) begin
          state_d             = COMMIT_IDLE;
          result_d            = HG_SCHED_ACTIVATED;
          activate            = 1'b1;
          epoch_d.active      = !epoch_q.active;
          epoch_d.since_cycle = target_q;
          epoch_d.since_held  = 1'b1;
          epoch_d.pending     = 1'b0;
          retire_d            = RETIRE_W'(HG_RETIRE_CYCLES);
        end
      end

      default: state_d = COMMIT_IDLE;
    endcase

    // start and stop
    if (start && validated_q[control_active_bank_i]) begin
      epoch_d.running = 1'b1;
      epoch_d.active  = control_active_bank_i;
      result_d        = HG_SCHED_STARTED;
    end else if (start) begin
      result_d = HG_SCHED_NOT_VALIDATED;
      refuse   = 1'b1;
    end else if (stop) begin
      if (state_q != COMMIT_IDLE) begin
        result_d = HG_SCHED_ABORTED;
      end
      state_d         = COMMIT_IDLE;
      refuse          = 1'b0;
      activate        = 1'b0;
      epoch_d.running = 1'b0;
      epoch_d.active  = control_active_bank_i;
      epoch_d.pending = 1'b0;
      retire_d        = '0;
      // also when the stop meets an activation
      epoch_d.since_held = 1'b0;
    end
  end

  // validated state, clears win over a completion in the same cycle
  logic validate_bank_q;

  always_comb begin
    validated_d = validated_q;
    if (validate_done_i && validate_ok_i) begin
      validated_d[validate_bank_q] = 1'b1;
    end
    validated_d = validated_d & ~bank_written_i;
    if (validate_start_i) begin
      validated_d[validate_bank_i] = 1'b0;
    end
    if (length_changed_q) begin
      validated_d = '0;
    end
    if (start && validated_q[control_active_bank_i]) begin
      validated_d[!control_active_bank_i] = 1'b0;
    end
    if (activate) begin
      validated_d[epoch_q.active] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q           <= COMMIT_IDLE;
      epoch_q           <= '0;
      validated_q       <= '0;
      validate_bank_q   <= 1'b0;
      retire_q          <= '0;
      result_q          <= HG_SCHED_NONE;
      target_q          <= '0;
      activated_cycle_q <= '0;
      write_pending_q   <= 1'b0;
      step_hold_q       <= 1'b0;
      activated_q       <= 1'b0;
      refused_q         <= 1'b0;
    end else begin
      state_q <= state_d;
      epoch_q <= epoch_d;
      validated_q <= validated_d;
      retire_q <= retire_d;
      result_q <= result_d;
      step_hold_q <= state_d == COMMIT_PENDING || activate
                     || (state_d == COMMIT_ARMED && hold_reached);
      activated_q <= activate;
      refused_q <= refuse;
      if (validate_start_i) begin
        validate_bank_q <= validate_bank_i;
      end
      if (state_q == COMMIT_IDLE && commit_valid_i) begin
        target_q        <= commit_cycle_i;
        write_pending_q <= bank_writing_i[shadow];
      end
      if (activate) begin
        activated_cycle_q <= target_q;
      end
    end
  end

  // locks
  logic quiet;
  logic shadow_touched;

  assign quiet = state_q == COMMIT_IDLE && retire_q == '0;
  assign shadow_touched = bank_written_i[shadow] || bank_writing_i[shadow];

  for (genvar bank = 0; bank < 2; bank++) begin : g_writable
    assign bank_writable_o[bank] = !epoch_q.running || (bank != int'(epoch_q.active) && quiet);
  end

  assign epoch_o = epoch_q;
  assign validated_o = validated_q;
  assign schedule_changed_o = (start && validated_q[control_active_bank_i]) || stop;
  assign evaluating_o = state_q == COMMIT_LOAD || state_q == COMMIT_EVAL;
  assign armed_o = state_q == COMMIT_ARMED;
  assign pending_o = state_q == COMMIT_PENDING;
  assign retiring_o = retire_q != '0;
  assign result_o = result_q;
  assign activated_cycle_o = activated_cycle_q;
  assign step_hold_o = step_hold_q;
  assign activated_o = activated_q;
  assign refused_o = refused_q;

  `HG_INVARIANT(a_commit_pending_state, clk_i, rst_ni,
                epoch_q.pending == (state_q == COMMIT_PENDING))
  `HG_INVARIANT(a_commit_running, clk_i, rst_ni, epoch_q.running || state_q == COMMIT_IDLE)
  `HG_INVARIANT(a_commit_active_locked, clk_i, rst_ni,
                !epoch_q.running || !bank_writable_o[epoch_q.active])
  `HG_INVARIANT(
      a_commit_armed_ahead, clk_i, rst_ni,
      state_q != COMMIT_ARMED || !distance_q[HG_CYCLE_NUM_W-1] || !position_ok_q || stepped_late_q)
  `HG_INVARIANT(a_commit_pending_near, clk_i, rst_ni,
                state_q != COMMIT_PENDING || distance_q == '0 || distance_q == hg_cycle_num_t'(1))
  `HG_INVARIANT(a_commit_pending_cycle, clk_i, rst_ni,
                state_q != COMMIT_PENDING || epoch_q.pending_cycle == target_q)
  `HG_INVARIANT(
      a_commit_pending_trails, clk_i, rst_ni,
      state_q != COMMIT_PENDING || cycle_num_q - HG_SINCE_TRAIL - epoch_q.since_cycle <= hg_cycle_num_t'(1))
  `HG_INVARIANT(a_commit_armed_long, clk_i, rst_ni,
                !(state_q == COMMIT_ARMED || state_q == COMMIT_PENDING) || !short_cycle_q)
  `HG_INVARIANT(a_commit_shadow_quiet, clk_i, rst_ni,
                !(state_q == COMMIT_ARMED || state_q == COMMIT_PENDING) || !shadow_touched)
  `HG_INVARIANT(a_commit_retire_running, clk_i, rst_ni, epoch_q.running || retire_q == '0)
  `HG_INVARIANT(a_commit_retire_held, clk_i, rst_ni, retire_q == '0 || epoch_q.since_held)
  `HG_INVARIANT(a_commit_since_held, clk_i, rst_ni,
                !epoch_q.since_held || epoch_q.since_cycle == activated_cycle_q)
  `HG_INVARIANT(a_commit_armed_after_retire, clk_i, rst_ni,
                !(state_q == COMMIT_ARMED || state_q == COMMIT_PENDING) || retire_q == '0)
  `HG_INVARIANT(a_commit_retired_unvalidated, clk_i, rst_ni,
                !epoch_q.running || retire_q == '0 || !validated_q[!epoch_q.active])
  `HG_ASSERT_NEXT(a_commit_pending_ends_in_flip, clk_i, rst_ni, state_q == COMMIT_PENDING && !stop,
                  state_q == COMMIT_PENDING || activated_q)
  `HG_ASSERT_NEXT(a_commit_hold_through_flip, clk_i, rst_ni, activate, step_hold_o)
  `HG_ASSERT_NEXT(a_commit_flip_once, clk_i, rst_ni, activate, epoch_q.active != $past
                  (epoch_q.active) && !epoch_q.pending)

endmodule
