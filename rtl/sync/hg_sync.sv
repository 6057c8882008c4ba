module hg_sync
  import hg_pkg::*;
  import hg_sync_pkg::*;
(
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic               enable_i,
    input logic        [63:0] base_increment_i,
    // the synced flag and the cycle fields are the time base's own outputs
    /* verilator lint_off UNUSEDSIGNAL */
    input hg_timebus_t        timebus_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic           [HG_PORTS-1:0] frame_valid_i,
    output logic           [HG_PORTS-1:0] frame_ready_o,
    input  hg_sync_frame_t [HG_PORTS-1:0] frame_i,

    input  logic        reg_req_valid_i,
    output logic        reg_req_ready_o,
    input  hg_reg_req_t reg_req_i,
    output logic        reg_rsp_valid_o,
    output hg_reg_rsp_t reg_rsp_o,
    output logic        state_irq_o,
    output logic        write_refused_o,

    output logic          step_valid_o,
    output hg_ns_t        step_ns_o,
    output logic   [63:0] increment_o,
    output logic          synced_o
);

  `include "hg_assert.svh"

  // records from the ingress ports
  logic           record_valid;
  hg_sync_frame_t record;

  hg_sync_arbiter u_arbiter (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(frame_valid_i),
      .ready_o(frame_ready_o),
      .frame_i(frame_i),
      .valid_o(record_valid),
      .frame_o(record)
  );

  // registers
  hg_sync_cfg_t                           cfg;
  logic                                   config_write;
  hg_sync_status_t                        status;
  logic                                   event_valid;
  hg_sync_reason_e                        event_reason;
  logic                 [HG_MASTER_W-1:0] event_master;
  logic                 [           31:0] event_offset;
  hg_sync_close_event_t                   close_event;
  logic                                   state_change;

  hg_regs_sync u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_valid_i    (reg_req_valid_i),
      .req_ready_o    (reg_req_ready_o),
      .req_i          (reg_req_i),
      .rsp_valid_o    (reg_rsp_valid_o),
      .rsp_o          (reg_rsp_o),
      .enable_i       (enable_i),
      .write_refused_o(write_refused_o),
      .cfg_o          (cfg),
      .config_write_o (config_write),
      .status_i       (status),
      .record_event_i (event_valid),
      .record_reason_i(event_reason),
      .record_master_i(event_master),
      .record_offset_i(event_offset),
      .close_event_i  (close_event),
      .state_change_i (state_change),
      .sync_state_o   (state_irq_o)
  );

  // integration cycles
  logic          restart;
  logic          close;
  hg_cycle_num_t collection;
  hg_cycle_num_t next_collection;

  hg_sync_cycles u_cycles (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .enable_i         (enable_i),
      .now_ns_i         (timebus_i.now.ns),
      .continuous_low_i (timebus_i.continuous_ns[31:0]),
      .stepped_i        (timebus_i.stepped),
      .config_write_i   (config_write),
      .cycle_len_i      (cfg.cycle_len),
      .close_delay_i    (cfg.close_delay),
      .restart_o        (restart),
      .close_o          (close),
      .collection_o     (collection),
      .next_collection_o(next_collection)
  );

  // readings and collections
  hg_sync_state_e                  state;
  logic                            snapshot_valid;
  logic           [HG_MASTERS-1:0] snapshot_mask;
  hg_ns_t         [HG_MASTERS-1:0] snapshot_reading;

  hg_sync_collect u_collect (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .enable_i          (enable_i),
      .checked_i         (state == HG_SYNC_INTEGRATING || state == HG_SYNC_SYNCHRONIZED),
      .master_cfg_i      (cfg.master),
      .window_i          (cfg.window),
      .continuous_ns_i   (timebus_i.continuous_ns),
      .stepped_i         (timebus_i.stepped),
      .restart_i         (restart),
      .close_i           (close),
      .collection_i      (collection),
      .next_collection_i (next_collection),
      .record_valid_i    (record_valid),
      .record_i          (record),
      .event_valid_o     (event_valid),
      .event_reason_o    (event_reason),
      .event_master_o    (event_master),
      .event_offset_o    (event_offset),
      .snapshot_valid_o  (snapshot_valid),
      .snapshot_mask_o   (snapshot_mask),
      .snapshot_reading_o(snapshot_reading)
  );

  // fault-tolerant average
  logic          average_done;
  logic   [ 3:0] average_count;
  logic          usable;
  logic          short_count;
  logic          spread;
  hg_ns_t        average_step;
  logic   [31:0] average_offset8;

  hg_sync_average u_average (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (snapshot_valid),
      .mask_i       (snapshot_mask),
      .reading_i    (snapshot_reading),
      .min_masters_i(cfg.min_masters),
      .done_o       (average_done),
      .count_o      (average_count),
      .usable_o     (usable),
      .short_o      (short_count),
      .spread_o     (spread),
      .step_ns_o    (average_step),
      .offset8_o    (average_offset8)
  );

  // state machine and servo
  logic                        synced;
  logic [HG_SYNC_CYCLES_W-1:0] good;
  logic [HG_SYNC_CYCLES_W-1:0] bad;
  logic [                31:0] offset8;
  logic [                31:0] rate;
  logic                        step_valid;

  hg_sync_servo u_servo (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (enable_i),
      .precision_i     (cfg.precision),
      .sync_cycles_i   (cfg.sync_cycles),
      .loss_cycles_i   (cfg.loss_cycles),
      .kp_shift_i      (cfg.kp_shift),
      .ki_shift_i      (cfg.ki_shift),
      .rate_limit_i    (cfg.rate_limit),
      .base_increment_i(base_increment_i),
      .done_i          (average_done && enable_i),
      .usable_i        (usable),
      .step_ns_i       (average_step),
      .offset8_i       (average_offset8),
      .state_o         (state),
      .synced_o        (synced),
      .good_o          (good),
      .bad_o           (bad),
      .offset8_o       (offset8),
      .rate_o          (rate),
      .state_change_o  (state_change),
      .step_valid_o    (step_valid),
      .step_ns_o       (step_ns_o),
      .increment_o     (increment_o)
  );

  // status and close events
  logic [3:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q     <= '0;
      close_event <= '0;
    end else begin
      close_event.closed      <= average_done && enable_i;
      close_event.short_count <= average_done && enable_i && short_count;
      close_event.spread      <= average_done && enable_i && spread;
      close_event.step        <= step_valid;
      if (average_done && enable_i) begin
        count_q <= average_count;
      end
    end
  end

  assign status.state      = state;
  assign status.synced     = synced;
  assign status.count      = count_q;
  assign status.good       = good;
  assign status.bad        = bad;
  assign status.collection = collection;
  assign status.offset     = offset8;
  assign status.rate       = rate;

  assign step_valid_o      = step_valid;
  assign synced_o          = synced;

  `HG_ASSERT(a_close_average_idle, clk_i, rst_ni, snapshot_valid |-> !average_done)

endmodule
