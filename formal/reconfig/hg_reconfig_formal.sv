module hg_reconfig_formal
  import hg_pkg::*;
  import hg_reconfig_pkg::*;
#(
    parameter int unsigned PORTS = 2,
    // time base latency from a step's request to its stepped pulse, bounded
    parameter int unsigned STEP_LATENCY = 8,
    // largest advance of the ns within the cycle per core cycle; the cover run
    // raises it so that an activation fits in a short trace
    parameter int unsigned NS_STEP = 2
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input hg_timebus_t         timebus_i,
    input logic                control_valid_i,
    input logic                control_active_bank_i,
    input logic                control_started_i,
    input logic                commit_valid_i,
    input hg_cycle_num_t       commit_cycle_i,
    input logic                abort_valid_i,
    input logic          [1:0] bank_written_i,
    // writes still on their way to a bank
    input logic          [1:0] bank_writing_i,
    input logic                validate_start_i,
    input logic                validate_bank_i,
    input logic                validate_done_i,
    input logic                validate_ok_i,
    // any cluster cycle, a new one in every core cycle
    input hg_cycle_num_t       probe_cycle_i,

    output hg_epoch_t [PORTS-1:0] epoch_o,
    output logic                  step_hold_o
);

  `include "hg_assert.svh"

  hg_epoch_t              epoch;
  logic             [1:0] bank_writable;
  logic                   armed;
  logic                   pending;
  logic                   retiring;
  logic                   schedule_changed;
  hg_sched_result_e       result;

  hg_commit_ctrl u_commit (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .timebus_i            (timebus_i),
      .control_valid_i      (control_valid_i),
      .control_active_bank_i(control_active_bank_i),
      .control_started_i    (control_started_i),
      .commit_valid_i       (commit_valid_i),
      .commit_cycle_i       (commit_cycle_i),
      .abort_valid_i        (abort_valid_i),
      .bank_written_i       (bank_written_i),
      .bank_writing_i       (bank_writing_i),
      .validate_start_i     (validate_start_i),
      .validate_bank_i      (validate_bank_i),
      .validate_done_i      (validate_done_i),
      .validate_ok_i        (validate_ok_i),
      .epoch_o              (epoch),
      .bank_writable_o      (bank_writable),
      .validated_o          (),
      .schedule_changed_o   (schedule_changed),
      .evaluating_o         (),
      .armed_o              (armed),
      .pending_o            (pending),
      .retiring_o           (retiring),
      .result_o             (result),
      .activated_cycle_o    (),
      .step_hold_o          (step_hold_o),
      .activated_o          (),
      .refused_o            ()
  );

  hg_epoch_fanout #(
      .COPIES(PORTS)
  ) u_fanout (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .epoch_i(epoch),
      .epoch_o(epoch_o)
  );

  // environment history
  logic                             started_q;
  logic                             validating_q;
  logic                             validate_bank_q;
  logic                             interrupted_q;
  hg_cycle_num_t                    cycle_num_q;
  hg_cycle_ns_t                     cycle_ns_q;
  hg_cycle_ns_t                     cycle_len_q;
  logic          [STEP_LATENCY-1:0] hold_history_q;
  hg_epoch_t                        previous_q;
  logic                             pending_q;
  logic                             stop_q;
  logic          [             1:0] writing_q;
  logic          [             1:0] write_started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q       <= 1'b0;
      validating_q    <= 1'b0;
      validate_bank_q <= 1'b0;
      interrupted_q   <= 1'b0;
      cycle_num_q     <= '0;
      cycle_ns_q      <= '0;
      cycle_len_q     <= '0;
      hold_history_q  <= '0;
      previous_q      <= '0;
      pending_q       <= 1'b0;
      stop_q          <= 1'b0;
      writing_q       <= '0;
      write_started_q <= '0;
    end else begin
      started_q    <= 1'b1;
      validating_q <= (validating_q || validate_start_i) && !validate_done_i;
      if (validate_start_i) begin
        validate_bank_q <= validate_bank_i;
      end
      interrupted_q  <= !validate_start_i && (interrupted_q || schedule_changed
                                              || bank_written_i[validate_bank_q]);
      cycle_num_q <= timebus_i.cycle_num;
      cycle_ns_q <= timebus_i.cycle_ns;
      cycle_len_q <= timebus_i.cycle_len_ns;
      hold_history_q <= {hold_history_q[STEP_LATENCY-2:0], step_hold_o};
      previous_q <= epoch_o[0];
      pending_q <= pending;
      stop_q <= control_valid_i && !control_started_i;
      writing_q <= bank_writing_i;
      write_started_q <= bank_written_i & bank_writable;
    end
  end

  // time advances by at most one cluster cycle, and steps, sets and length
  // changes wait for the hold and the time base's own pipeline
  logic [3:0] commands;
  logic       one_command;
  logic       time_moves;
  logic       held_recently;
  logic       length_fixed;
  logic       validate_allowed;
  logic       writes_allowed;

  assign commands = {control_valid_i, commit_valid_i, abort_valid_i, validate_start_i};
  assign one_command = (commands & (commands - 1'b1)) == '0;
  assign held_recently = step_hold_o || hold_history_q != '0;
  // a core cycle is 1.739 ns, so the ns within the cycle advance by one or two
  assign time_moves = !started_q || timebus_i.stepped || !timebus_i.cycle_valid
      || (timebus_i.cycle_num == cycle_num_q && timebus_i.cycle_ns > cycle_ns_q
          && 32'(timebus_i.cycle_ns) <= 32'(cycle_ns_q) + NS_STEP)
      || (timebus_i.cycle_num == cycle_num_q + 1'b1 && 32'(timebus_i.cycle_ns) < NS_STEP
          && 32'(cycle_ns_q) + NS_STEP >= 32'(cycle_len_q));
  assign length_fixed = !started_q || timebus_i.cycle_len_ns == cycle_len_q;

  // the register block validates the shadow bank of a running schedule, and
  // only while it is writable
  assign validate_allowed = bank_writable[validate_bank_i]
                            && (!epoch.running || validate_bank_i != epoch.active);

  // A write is accepted only by a writable bank, and one that takes time is
  // in progress from the next cycle. Only the completion of such a write
  // reaches a bank that is no longer writable. The register bus performs no
  // other write in the cycle of a COMMIT.
  assign writes_allowed = (writing_q | write_started_q | ~bank_writing_i) == '1
      && (bank_writable | bank_writing_i | ~bank_written_i) == '1
      && !(commit_valid_i && (bank_written_i & ~bank_writing_i) != '0);

`ifdef FORMAL
  // reset in the first cycle only
  logic reset_done_q = 1'b0;

  always_ff @(posedge clk_i) begin
    reset_done_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == reset_done_q);
    if (rst_ni) begin
      assume (one_command);
      assume (!abort_valid_i || armed);
      assume (!validate_start_i || (!validating_q && validate_allowed));
      assume (!validate_done_i || validating_q);
      assume (!validate_done_i || !validate_ok_i || !interrupted_q);
      assume (time_moves);
      assume (!held_recently || (!timebus_i.stepped && timebus_i.cycle_valid));
      assume (length_fixed);
      assume (timebus_i.cycle_ns < timebus_i.cycle_len_ns);
      assume (writes_allowed);
    end
  end
`else
  `HG_ASSUME(m_one_command, clk_i, rst_ni, one_command)
  `HG_ASSUME(m_abort_armed, clk_i, rst_ni, !abort_valid_i || armed)
  `HG_ASSUME(m_validate_once, clk_i, rst_ni,
             !validate_start_i || (!validating_q && validate_allowed))
  `HG_ASSUME(m_validate_done, clk_i, rst_ni, !validate_done_i || validating_q)
  `HG_ASSUME(m_validate_interrupted, clk_i, rst_ni,
             !validate_done_i || !validate_ok_i || !interrupted_q)
  `HG_ASSUME(m_time_moves, clk_i, rst_ni, time_moves)
  `HG_ASSUME(m_no_step_held, clk_i, rst_ni,
             !held_recently || (!timebus_i.stepped && timebus_i.cycle_valid))
  `HG_ASSUME(m_length_fixed, clk_i, rst_ni, length_fixed)
  `HG_ASSUME(m_writes_allowed, clk_i, rst_ni, writes_allowed)
`endif

  // every port holds the same epoch state in every cycle
  `HG_INVARIANT(p_ports_agree, clk_i, rst_ni, epoch_o[PORTS-1] == epoch_o[0])

  // an activation leaves the bank of every cycle near the boundary unchanged
  hg_cycle_num_t probe_offset;
  logic          flipped;

  assign probe_offset = probe_cycle_i - epoch_o[0].since_cycle + 32'h2000_0000;
  assign flipped = previous_q.running && epoch_o[0].running
                   && previous_q.active != epoch_o[0].active;

  `HG_INVARIANT(p_flip_keeps_banks, clk_i, rst_ni,
                !flipped || probe_offset >= 32'h4000_0000 || hg_cycle_bank(
                previous_q, probe_cycle_i) == hg_cycle_bank(epoch_o[0], probe_cycle_i))

  // the active bank of a running schedule changes only from the pending state
  `HG_INVARIANT(p_flip_from_pending, clk_i, rst_ni, !flipped || previous_q.pending)

  // past the commit point the activation follows, unless the schedule stops
  `HG_INVARIANT(p_pending_activates, clk_i, rst_ni,
                !(pending_q && !pending) || result == HG_SCHED_ACTIVATED || stop_q)
  `HG_INVARIANT(p_pending_holds_steps, clk_i, rst_ni, !pending || step_hold_o)

  // an armed commit always has a validated shadow bank
  `HG_INVARIANT(p_armed_validated, clk_i, rst_ni, !armed || u_commit.validated_q[!epoch.active])

  // the active bank is never writable while the schedule runs
  `HG_INVARIANT(p_active_locked, clk_i, rst_ni, !epoch.running || !bank_writable[epoch.active])

  // a validation never overlaps a commit or a retire interval
  `HG_INVARIANT(h_validate_alone, clk_i, rst_ni,
                !validating_q || !epoch.running || !(retiring || armed || pending))
  `HG_INVARIANT(h_validate_shadow, clk_i, rst_ni,
                !validating_q || !epoch.running || validate_bank_q != epoch.active)
  `HG_INVARIANT(h_validate_clears, clk_i, rst_ni,
                !validating_q || !u_commit.validated_q[validate_bank_q])

  `HG_COVER(c_flip, clk_i, rst_ni, flipped)

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      c_flip_formal : cover (flipped);
    end
  end
`endif

endmodule
