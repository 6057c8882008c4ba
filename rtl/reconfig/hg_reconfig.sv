module hg_reconfig
  import hg_pkg::*;
  import hg_reconfig_pkg::*;
#(
    parameter int unsigned MAC_PORTS        = HG_MAC_PORTS,
    parameter int unsigned STREAMS          = HG_STREAMS,
    parameter int unsigned DISPATCH_ENTRIES = HG_DISPATCH_ENTRIES,
    // ingress and dispatch port p read copy p, admission the last one
    parameter int unsigned EPOCH_COPIES     = HG_PORTS + 1
) (
    input  logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input  logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    output logic init_done_o,

    input  hg_timebus_t timebus_i,
    output logic        step_hold_o,

    // core register file
    input  logic       control_valid_i,
    input  logic       control_active_bank_i,
    input  logic       control_started_i,
    output logic       active_bank_o,
    output logic       schedule_started_o,
    output logic [1:0] bank_writable_o,
    input  logic [1:0] bank_written_i,
    input  logic [1:0] bank_writing_i,
    output logic       write_refused_o,

    // schedule registers
    input  logic        req_valid_i,
    output logic        req_ready_o,
    input  hg_reg_req_t req_i,
    output logic        rsp_valid_o,
    output hg_reg_rsp_t rsp_o,
    output logic        validate_done_o,
    output logic        commit_activated_o,
    output logic        commit_refused_o,

    // epoch state and table information for every consumer
    output hg_epoch_t      [EPOCH_COPIES-1:0]                   epoch_o,
    output hg_table_info_t [             1:0][HG_MAC_PORTS-1:0] table_info_o,

    // dispatch tables
    output logic          [HG_MAC_PORTS-1:0] entry_req_valid_o,
    input  logic          [HG_MAC_PORTS-1:0] entry_req_ready_i,
    output hg_entry_req_t [HG_MAC_PORTS-1:0] entry_req_o,
    input  logic          [HG_MAC_PORTS-1:0] entry_rsp_valid_i,
    input  hg_entry_t     [HG_MAC_PORTS-1:0] entry_rsp_i,

    // low-priority stream table reads, requester 0 of the classifier
    output logic           stream_rd_valid_o,
    input  logic           stream_rd_grant_i,
    output hg_stream_rd_t  stream_rd_o,
    input  logic           stream_rd_rsp_valid_i,
    input  hg_stream_rec_t stream_rd_rsp_i
);

  `include "hg_assert.svh"

  // commit control and epoch register
  hg_epoch_t              epoch;
  logic             [1:0] bank_writable;
  logic             [1:0] validated;
  logic             [1:0] bank_written;
  logic             [1:0] local_written;
  logic             [1:0] entry_writing;
  logic             [1:0] bank_writing;
  logic                   schedule_changed;
  logic                   evaluating;
  logic                   armed;
  logic                   pending;
  logic                   retiring;
  hg_sched_result_e       result;
  hg_cycle_num_t          activated_cycle;
  logic                   validate_start;
  logic                   validate_bank;
  logic                   validate_busy;
  logic                   validate_done;
  hg_check_result_t       validate_result;
  logic                   commit_valid;
  hg_cycle_num_t          commit_cycle;
  logic                   abort_valid;

  assign bank_written = local_written | bank_written_i;
  assign bank_writing = entry_writing | bank_writing_i;

  hg_commit_ctrl u_commit (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .timebus_i            (timebus_i),
      .control_valid_i      (control_valid_i),
      .control_active_bank_i(control_active_bank_i),
      .control_started_i    (control_started_i),
      .commit_valid_i       (commit_valid),
      .commit_cycle_i       (commit_cycle),
      .abort_valid_i        (abort_valid),
      .bank_written_i       (bank_written),
      .bank_writing_i       (bank_writing),
      .validate_start_i     (validate_start),
      .validate_bank_i      (validate_bank),
      .validate_done_i      (validate_done),
      .validate_ok_i        (validate_result.code == HG_CHECK_OK),
      .epoch_o              (epoch),
      .bank_writable_o      (bank_writable),
      .validated_o          (validated),
      .schedule_changed_o   (schedule_changed),
      .evaluating_o         (evaluating),
      .armed_o              (armed),
      .pending_o            (pending),
      .retiring_o           (retiring),
      .result_o             (result),
      .activated_cycle_o    (activated_cycle),
      .step_hold_o          (step_hold_o),
      .activated_o          (commit_activated_o),
      .refused_o            (commit_refused_o)
  );

  assign active_bank_o      = epoch.active;
  assign schedule_started_o = epoch.running;
  assign bank_writable_o    = bank_writable;

  hg_epoch_fanout #(
      .COPIES(EPOCH_COPIES)
  ) u_fanout (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .epoch_i(epoch),
      .epoch_o(epoch_o)
  );

  // registers
  hg_entry_count_t [1:0][HG_MAC_PORTS-1:0] length;
  hg_cycle_ns_t    [1:0][HG_MAC_PORTS-1:0] largest_gap_q;
  logic                                    host_req_valid;
  logic                                    host_req_ready;
  hg_port_t                                host_req_port;
  hg_entry_req_t                           host_req;
  logic                                    host_rsp_valid;
  hg_entry_t                               host_rsp;

  hg_regs_schedule #(
      .MAC_PORTS       (MAC_PORTS),
      .DISPATCH_ENTRIES(DISPATCH_ENTRIES)
  ) u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .req_valid_i      (req_valid_i),
      .req_ready_o      (req_ready_o),
      .req_i            (req_i),
      .rsp_valid_o      (rsp_valid_o),
      .rsp_o            (rsp_o),
      .validating_i     (validate_busy),
      .stream_writing_i (bank_writing_i != '0),
      .evaluating_i     (evaluating),
      .armed_i          (armed),
      .pending_i        (pending),
      .retiring_i       (retiring),
      .running_i        (epoch.running),
      .active_bank_i    (epoch.active),
      .validated_i      (validated),
      .writable_i       (bank_writable),
      .result_i         (result),
      .activated_cycle_i(activated_cycle),
      .validate_done_i  (validate_done),
      .validate_result_i(validate_result),
      .largest_gap_i    (largest_gap_q),
      .validate_start_o (validate_start),
      .validate_bank_o  (validate_bank),
      .commit_valid_o   (commit_valid),
      .commit_cycle_o   (commit_cycle),
      .abort_valid_o    (abort_valid),
      .bank_written_o   (local_written),
      .entry_writing_o  (entry_writing),
      .write_refused_o  (write_refused_o),
      .length_o         (length),
      .entry_req_valid_o(host_req_valid),
      .entry_req_ready_i(host_req_ready),
      .entry_req_port_o (host_req_port),
      .entry_req_o      (host_req),
      .entry_rsp_valid_i(host_rsp_valid),
      .entry_rsp_i      (host_rsp)
  );

  assign validate_done_o = validate_done;

  // validator
  logic          val_req_valid;
  logic          val_req_ready;
  hg_port_t      val_req_port;
  hg_entry_req_t val_req;
  logic          val_rsp_valid;
  hg_entry_t     val_rsp;
  logic          gap_valid;
  logic          gap_bank;
  hg_port_t      gap_port;
  hg_cycle_ns_t  gap;

  hg_validator #(
      .MAC_PORTS(MAC_PORTS),
      .STREAMS  (STREAMS)
  ) u_validator (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .init_done_o          (init_done_o),
      .start_i              (validate_start),
      .bank_i               (validate_bank),
      .running_i            (epoch.running),
      .cycle_len_i          (timebus_i.cycle_len_ns),
      .written_i            (bank_written),
      .changed_i            (schedule_changed),
      .length_i             (length),
      .busy_o               (validate_busy),
      .done_o               (validate_done),
      .result_o             (validate_result),
      .entry_req_valid_o    (val_req_valid),
      .entry_req_ready_i    (val_req_ready),
      .entry_req_port_o     (val_req_port),
      .entry_req_o          (val_req),
      .entry_rsp_valid_i    (val_rsp_valid),
      .entry_rsp_i          (val_rsp),
      .stream_rd_valid_o    (stream_rd_valid_o),
      .stream_rd_grant_i    (stream_rd_grant_i),
      .stream_rd_o          (stream_rd_o),
      .stream_rd_rsp_valid_i(stream_rd_rsp_valid_i),
      .stream_rd_rsp_i      (stream_rd_rsp_i),
      .gap_valid_o          (gap_valid),
      .gap_bank_o           (gap_bank),
      .gap_port_o           (gap_port),
      .gap_o                (gap)
  );

  // largest gaps, all ones until a validation records one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      largest_gap_q <= '1;
    end else if (gap_valid) begin
      largest_gap_q[gap_bank][gap_port] <= gap;
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_info_bank
    for (genvar port = 0; port < HG_MAC_PORTS; port++) begin : g_info_port
      assign table_info_o[bank][port] = '{
              length: length[bank][port],
              largest_gap: largest_gap_q[bank][port]
          };
    end
  end

  // table access, the validator owns every port while it runs
  localparam int unsigned PORT_INDEX_W = $clog2(HG_MAC_PORTS);

  logic                        owner_validator;
  hg_port_t                    owner_port;
  logic                        owner_valid;
  logic     [PORT_INDEX_W-1:0] val_index;
  logic     [PORT_INDEX_W-1:0] host_index;

  assign owner_validator = validate_busy;
  assign owner_valid     = owner_validator ? val_req_valid : host_req_valid && !validate_busy;
  assign owner_port      = owner_validator ? val_req_port : host_req_port;

  for (genvar port = 0; port < HG_MAC_PORTS; port++) begin : g_entry
    assign entry_req_valid_o[port] = owner_valid && owner_port == hg_port_t'(port);
    assign entry_req_o[port]       = owner_validator ? val_req : host_req;
  end

  assign val_index      = val_req_port[PORT_INDEX_W-1:0];
  assign host_index     = host_req_port[PORT_INDEX_W-1:0];
  assign val_req_ready  = owner_validator && entry_req_ready_i[val_index];
  assign host_req_ready = !owner_validator && entry_req_ready_i[host_index];
  assign val_rsp_valid  = owner_validator && entry_rsp_valid_i[val_index];
  assign host_rsp_valid = !owner_validator && entry_rsp_valid_i[host_index];
  assign val_rsp        = entry_rsp_i[val_index];
  assign host_rsp       = entry_rsp_i[host_index];

  `HG_INVARIANT(a_reconfig_one_port, clk_i, rst_ni,
                (entry_req_valid_o & (entry_req_valid_o - 1'b1)) == '0)
  `HG_INVARIANT(
      a_reconfig_rsp_owned, clk_i, rst_ni,
      (entry_rsp_valid_i & ~(HG_MAC_PORTS'(1) << (owner_validator ? val_req_port : host_req_port))) == '0)

endmodule
