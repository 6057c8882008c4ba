module hg_mgmt
  import hg_pkg::*;
#(
    parameter int unsigned STREAMS = HG_STREAMS
) (
    input  logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input  logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic units_done_i,
    output logic init_done_o,

    input  logic [15:0] s_axil_awaddr_i,
    // protection attributes are ignored, every access is allowed
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ 2:0] s_axil_awprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        s_axil_awvalid_i,
    output logic        s_axil_awready_o,
    input  logic [31:0] s_axil_wdata_i,
    input  logic [ 3:0] s_axil_wstrb_i,
    input  logic        s_axil_wvalid_i,
    output logic        s_axil_wready_o,
    output logic [ 1:0] s_axil_bresp_o,
    output logic        s_axil_bvalid_o,
    input  logic        s_axil_bready_i,
    input  logic [15:0] s_axil_araddr_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ 2:0] s_axil_arprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        s_axil_arvalid_i,
    output logic        s_axil_arready_o,
    output logic [31:0] s_axil_rdata_o,
    output logic [ 1:0] s_axil_rresp_o,
    output logic        s_axil_rvalid_o,
    input  logic        s_axil_rready_i,
    output logic        irq_o,

    output hg_cfg_t cfg_o,

    output logic          table_req_valid_o,
    input  logic          table_req_ready_i,
    output hg_table_req_t table_req_o,
    input  logic          table_rsp_valid_i,
    input  hg_table_rsp_t table_rsp_i,

    input  hg_timebus_t timebus_i,
    output logic        time_set_valid_o,
    output hg_ns_t      time_set_ns_o,

    output logic       control_valid_o,
    output logic       control_active_bank_o,
    output logic       control_started_o,
    input  logic       active_bank_i,
    input  logic       schedule_started_i,
    input  logic [1:0] bank_writable_i,
    output logic [1:0] bank_written_o,
    output logic [1:0] bank_writing_o,

    output logic        sched_req_valid_o,
    input  logic        sched_req_ready_i,
    output hg_reg_req_t sched_req_o,
    input  logic        sched_rsp_valid_i,
    input  hg_reg_rsp_t sched_rsp_i,
    output logic        sync_req_valid_o,
    input  logic        sync_req_ready_i,
    output hg_reg_req_t sync_req_o,
    input  logic        sync_rsp_valid_i,
    input  hg_reg_rsp_t sync_rsp_i,
    input  logic        sched_write_refused_i,
    input  logic        validate_done_i,
    input  logic        commit_activated_i,
    input  logic        commit_refused_i,
    input  logic        sync_state_i,

    input  logic                                in_event_valid_i,
    output logic                                in_event_ready_o,
    input  hg_in_event_t                        in_event_i,
    input  logic                                stream_event_valid_i,
    output logic                                stream_event_ready_o,
    input  hg_stream_event_t                    stream_event_i,
    input  logic             [    HG_PORTS-1:0] eg_event_valid_i,
    output logic             [    HG_PORTS-1:0] eg_event_ready_o,
    input  hg_eg_event_t     [    HG_PORTS-1:0] eg_event_i,
    input  logic             [HG_MAC_PORTS-1:0] dispatch_event_valid_i,
    output logic             [HG_MAC_PORTS-1:0] dispatch_event_ready_o,
    input  hg_eg_event_t     [HG_MAC_PORTS-1:0] dispatch_event_i,
    input  logic             [HG_MAC_PORTS-1:0] mac_rx_dropped_i,
    input  logic             [    HG_PORTS-1:0] queue_discard_valid_i,
    input  hg_len_t          [    HG_PORTS-1:0] queue_discard_frames_i,

    input  logic          [         2:0] bm_ecc_valid_i,
    input  hg_ecc_event_t [         2:0] bm_ecc_event_i,
    input  logic          [HG_PORTS-1:0] qm_ecc_valid_i,
    input  hg_ecc_event_t [HG_PORTS-1:0] qm_ecc_event_i,
    output logic          [         2:0] bm_inject_arm_o,
    output logic                         qm_inject_arm_o,
    output logic                         inject_double_o,
    input  logic          [         2:0] bm_inject_done_i,
    input  logic                         qm_inject_done_i,

    input logic [HG_CELL_W:0] free_cells_i,
    input logic [HG_CELL_W:0] lost_cells_i
);

  `include "hg_assert.svh"

  // initialization
  logic init_done_q;
  logic sweep_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else if (sweep_done && units_done_i) begin
      init_done_q <= 1'b1;
    end
  end

  assign init_done_o = init_done_q;

  // bus
  logic        write_valid;
  logic        write_ready;
  logic [15:0] write_addr;
  logic [31:0] write_data;
  logic [ 3:0] write_strb;
  logic        write_error;
  logic        read_valid;
  logic        read_ready;
  logic [15:0] read_addr;
  logic [31:0] read_data;
  logic        read_error;

  hg_axil_slave u_axil_slave (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (init_done_q),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .write_valid_o   (write_valid),
      .write_ready_i   (write_ready),
      .write_addr_o    (write_addr),
      .write_data_o    (write_data),
      .write_strb_o    (write_strb),
      .write_error_i   (write_error),
      .read_valid_o    (read_valid),
      .read_ready_i    (read_ready),
      .read_addr_o     (read_addr),
      .read_data_i     (read_data),
      .read_error_i    (read_error)
  );

  // table commands
  logic                   table_start;
  hg_table_req_t          table_command;
  logic                   table_busy;
  logic                   table_done;
  logic                   table_refused;
  hg_table_status_e       table_status;
  hg_stream_t             table_stream;
  hg_stream_rec_t         table_result;
  logic             [1:0] table_written;

  hg_table_cmd u_table_cmd (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (table_start),
      .command_i        (table_command),
      .bank_writable_i  (bank_writable_i),
      .bank_written_o   (table_written),
      .bank_writing_o   (bank_writing_o),
      .busy_o           (table_busy),
      .done_o           (table_done),
      .refused_o        (table_refused),
      .status_o         (table_status),
      .stream_o         (table_stream),
      .result_o         (table_result),
      .table_req_valid_o(table_req_valid_o),
      .table_req_ready_i(table_req_ready_i),
      .table_req_o      (table_req_o),
      .table_rsp_valid_i(table_rsp_valid_i),
      .table_rsp_i      (table_rsp_i)
  );

  // statistics
  logic                  select_valid;
  logic   [         1:0] select_block;
  logic   [        11:0] select_row;
  logic                  counter_busy;
  logic   [        63:0] counter_frames;
  logic   [        63:0] counter_bytes;
  logic   [        63:0] counter_drops;
  hg_ns_t [HG_PORTS-1:0] arrival;

  hg_counters #(
      .STREAMS(STREAMS)
  ) u_counters (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .sweep_done_o          (sweep_done),
      .in_event_valid_i      (in_event_valid_i),
      .in_event_ready_o      (in_event_ready_o),
      .in_event_i            (in_event_i),
      .stream_event_valid_i  (stream_event_valid_i),
      .stream_event_ready_o  (stream_event_ready_o),
      .stream_event_i        (stream_event_i),
      .eg_event_valid_i      (eg_event_valid_i),
      .eg_event_ready_o      (eg_event_ready_o),
      .eg_event_i            (eg_event_i),
      .dispatch_event_valid_i(dispatch_event_valid_i),
      .dispatch_event_ready_o(dispatch_event_ready_o),
      .dispatch_event_i      (dispatch_event_i),
      .mac_rx_dropped_i      (mac_rx_dropped_i),
      .queue_discard_valid_i (queue_discard_valid_i),
      .queue_discard_frames_i(queue_discard_frames_i),
      .select_valid_i        (select_valid),
      .select_block_i        (select_block),
      .select_row_i          (select_row),
      .busy_o                (counter_busy),
      .frames_o              (counter_frames),
      .bytes_o               (counter_bytes),
      .drops_o               (counter_drops),
      .arrival_o             (arrival)
  );

  // ecc events, registered once for the four logs
  localparam int unsigned ECC_SOURCES = 3 + HG_PORTS;
  localparam int unsigned ECC_RAMS = 4;

  logic          [ECC_SOURCES-1:0] ecc_valid_q;
  hg_ecc_event_t [ECC_SOURCES-1:0] ecc_event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_valid_q <= '0;
      ecc_event_q <= '0;
    end else begin
      ecc_valid_q <= {qm_ecc_valid_i, bm_ecc_valid_i};
      ecc_event_q <= {qm_ecc_event_i, bm_ecc_event_i};
    end
  end

  logic [ECC_RAMS-1:0]       ecc_correctable;
  logic [ECC_RAMS-1:0]       ecc_uncorrectable;
  logic [ECC_RAMS-1:0][31:0] ecc_correctable_count;
  logic [ECC_RAMS-1:0][31:0] ecc_uncorrectable_count;
  logic [ECC_RAMS-1:0][31:0] ecc_first;
  logic [ECC_RAMS-1:0][31:0] ecc_last;
  logic [ECC_RAMS-1:0]       ecc_clear;

  for (genvar ram = 0; ram < ECC_RAMS; ram++) begin : g_ecc_log
    hg_ecc_log #(
        .RAM    (hg_ram_id_e'(ram)),
        .SOURCES(ECC_SOURCES)
    ) u_ecc_log (
        .clk_i                (clk_i),
        .rst_ni               (rst_ni),
        .event_valid_i        (ecc_valid_q),
        .event_i              (ecc_event_q),
        .clear_i              (ecc_clear[ram]),
        .correctable_o        (ecc_correctable[ram]),
        .uncorrectable_o      (ecc_uncorrectable[ram]),
        .correctable_count_o  (ecc_correctable_count[ram]),
        .uncorrectable_count_o(ecc_uncorrectable_count[ram]),
        .first_o              (ecc_first[ram]),
        .last_o               (ecc_last[ram])
    );
  end

  // registers
  logic [ECC_RAMS-1:0] inject_arm;
  logic [         1:0] rate_written;

  hg_regfile #(
      .STREAMS(STREAMS)
  ) u_regfile (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .init_done_i              (init_done_q),
      .write_valid_i            (write_valid),
      .write_ready_o            (write_ready),
      .write_addr_i             (write_addr),
      .write_data_i             (write_data),
      .write_strb_i             (write_strb),
      .write_error_o            (write_error),
      .read_valid_i             (read_valid),
      .read_ready_o             (read_ready),
      .read_addr_i              (read_addr),
      .read_data_o              (read_data),
      .read_error_o             (read_error),
      .irq_o                    (irq_o),
      .cfg_o                    (cfg_o),
      .timebus_i                (timebus_i),
      .time_set_valid_o         (time_set_valid_o),
      .time_set_ns_o            (time_set_ns_o),
      .control_valid_o          (control_valid_o),
      .control_active_bank_o    (control_active_bank_o),
      .control_started_o        (control_started_o),
      .active_bank_i            (active_bank_i),
      .schedule_started_i       (schedule_started_i),
      .bank_writable_i          (bank_writable_i),
      .bank_written_o           (rate_written),
      .table_start_o            (table_start),
      .table_command_o          (table_command),
      .table_busy_i             (table_busy),
      .table_done_i             (table_done),
      .table_refused_i          (table_refused),
      .table_status_i           (table_status),
      .table_stream_i           (table_stream),
      .table_result_i           (table_result),
      .select_valid_o           (select_valid),
      .select_block_o           (select_block),
      .select_row_o             (select_row),
      .counter_busy_i           (counter_busy),
      .counter_frames_i         (counter_frames),
      .counter_bytes_i          (counter_bytes),
      .counter_drops_i          (counter_drops),
      .arrival_i                (arrival),
      .ecc_correctable_i        (ecc_correctable),
      .ecc_uncorrectable_i      (ecc_uncorrectable),
      .ecc_correctable_count_i  (ecc_correctable_count),
      .ecc_uncorrectable_count_i(ecc_uncorrectable_count),
      .ecc_first_i              (ecc_first),
      .ecc_last_i               (ecc_last),
      .ecc_clear_o              (ecc_clear),
      .inject_arm_o             (inject_arm),
      .inject_double_o          (inject_double_o),
      .inject_done_i            ({qm_inject_done_i, bm_inject_done_i}),
      .queue_discard_i          (queue_discard_valid_i != '0),
      .free_cells_i             (free_cells_i),
      .lost_cells_i             (lost_cells_i),
      .sched_req_valid_o        (sched_req_valid_o),
      .sched_req_ready_i        (sched_req_ready_i),
      .sched_req_o              (sched_req_o),
      .sched_rsp_valid_i        (sched_rsp_valid_i),
      .sched_rsp_i              (sched_rsp_i),
      .sync_req_valid_o         (sync_req_valid_o),
      .sync_req_ready_i         (sync_req_ready_i),
      .sync_req_o               (sync_req_o),
      .sync_rsp_valid_i         (sync_rsp_valid_i),
      .sync_rsp_i               (sync_rsp_i),
      .sched_write_refused_i    (sched_write_refused_i),
      .validate_done_i          (validate_done_i),
      .commit_activated_i       (commit_activated_i),
      .commit_refused_i         (commit_refused_i),
      .sync_state_i             (sync_state_i)
  );

  // a table command can complete in the cycle of a rate register write
  assign bank_written_o  = rate_written | table_written;

  assign bm_inject_arm_o = inject_arm[2:0];
  assign qm_inject_arm_o = inject_arm[3];

  `HG_INVARIANT(a_mgmt_init_sticky_ready, clk_i, rst_ni, init_done_q || !s_axil_awready_o)
  `HG_ASSERT(a_mgmt_init_stays, clk_i, rst_ni, init_done_q |=> init_done_q)

endmodule
