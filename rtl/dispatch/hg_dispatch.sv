module hg_dispatch
  import hg_pkg::*;
#(
    parameter hg_port_t    PORT             = '0,
    parameter bit          HAS_TT           = 1'b1,
    parameter int unsigned DISPATCH_ENTRIES = HG_DISPATCH_ENTRIES
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input hg_timebus_t                timebus_i,
    input logic           [1:0][15:0] drr_quantum_i,
    // the host instance has no schedule
    /* verilator lint_off UNUSEDSIGNAL */
    input hg_epoch_t                  epoch_i,
    input hg_table_info_t [1:0]       table_info_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic          entry_req_valid_i,
    output logic          entry_req_ready_o,
    input  hg_entry_req_t entry_req_i,
    output logic          entry_rsp_valid_o,
    output hg_entry_t     entry_rsp_o,

    input  logic       scrub_valid_i,
    output logic       scrub_ready_o,
    input  hg_stream_t scrub_stream_i,

    input  hg_qhead_t [HG_QUEUES-1:0] qhead_i,
    output logic                      deq_valid_o,
    output hg_queue_t                 deq_queue_o,

    output logic      fetch_valid_o,
    input  logic      fetch_ready_i,
    output hg_fetch_t fetch_o,

    output logic         slot_req_valid_o,
    output hg_slot_req_t slot_req_o,
    input  logic         slot_rsp_valid_i,
    input  hg_slot_rsp_t slot_rsp_i,

    output logic         event_valid_o,
    input  logic         event_ready_i,
    output hg_eg_event_t event_o
);

  `include "hg_assert.svh"

  // schedule side
  logic             running;
  logic             position_hold;
  logic             next_known;
  logic      [31:0] next_time;
  logic             tt_hold;
  logic             tt_fetch_valid;
  hg_fetch_t        tt_fetch;
  logic             pending;
  logic      [31:0] pending_time;
  logic             resolve;
  hg_len_t          resolve_length;
  logic             resolve_ready;
  logic             empty;

  if (HAS_TT) begin : g_tt
    logic                 walk_read;
    logic                 walk_bank;
    hg_entry_idx_t        walk_index;
    logic                 walk_data_valid;
    hg_entry_t            walk_data;
    logic                 entry_valid;
    logic                 entry_ready;
    hg_stream_t           entry_stream;
    hg_cycle_num_t        entry_target;
    hg_ns_t               entry_launch_ns;
    hg_ns_t               entry_launch_cont_ns;
    logic          [31:0] entry_time;

    hg_dispatch_table #(
        .DISPATCH_ENTRIES(DISPATCH_ENTRIES)
    ) u_table (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .walk_read_i       (walk_read),
        .walk_bank_i       (walk_bank),
        .walk_index_i      (walk_index),
        .walk_data_valid_o (walk_data_valid),
        .walk_data_o       (walk_data),
        .access_valid_i    (entry_req_valid_i),
        .access_ready_o    (entry_req_ready_o),
        .access_i          (entry_req_i),
        .access_rsp_valid_o(entry_rsp_valid_o),
        .access_rsp_o      (entry_rsp_o)
    );

    hg_table_walker u_walker (
        .clk_i                 (clk_i),
        .rst_ni                (rst_ni),
        .timebus_i             (timebus_i),
        .epoch_i               (epoch_i),
        .table_info_i          (table_info_i),
        .read_o                (walk_read),
        .read_bank_o           (walk_bank),
        .read_index_o          (walk_index),
        .read_valid_i          (walk_data_valid),
        .read_entry_i          (walk_data),
        .entry_valid_o         (entry_valid),
        .entry_ready_i         (entry_ready),
        .entry_stream_o        (entry_stream),
        .entry_target_o        (entry_target),
        .entry_launch_ns_o     (entry_launch_ns),
        .entry_launch_cont_ns_o(entry_launch_cont_ns),
        .entry_time_o          (entry_time),
        .running_o             (running),
        .hold_o                (position_hold),
        .next_known_o          (next_known),
        .next_time_o           (next_time)
    );

    hg_slot_service #(
        .PORT(PORT)
    ) u_service (
        .clk_i                 (clk_i),
        .rst_ni                (rst_ni),
        .entry_valid_i         (entry_valid),
        .entry_ready_o         (entry_ready),
        .entry_stream_i        (entry_stream),
        .entry_target_i        (entry_target),
        .entry_launch_ns_i     (entry_launch_ns),
        .entry_launch_cont_ns_i(entry_launch_cont_ns),
        .entry_time_i          (entry_time),
        .scrub_valid_i         (scrub_valid_i),
        .scrub_ready_o         (scrub_ready_o),
        .scrub_stream_i        (scrub_stream_i),
        .slot_req_valid_o      (slot_req_valid_o),
        .slot_req_o            (slot_req_o),
        .slot_rsp_valid_i      (slot_rsp_valid_i),
        .slot_rsp_i            (slot_rsp_i),
        .fetch_hold_o          (tt_hold),
        .fetch_valid_o         (tt_fetch_valid),
        .fetch_ready_i         (fetch_ready_i && tt_hold),
        .fetch_o               (tt_fetch),
        .commit_ready_i        (resolve_ready),
        .pending_o             (pending),
        .pending_time_o        (pending_time),
        .resolve_o             (resolve),
        .resolve_length_o      (resolve_length),
        .empty_o               (empty),
        .event_valid_o         (event_valid_o),
        .event_ready_i         (event_ready_i),
        .event_o               (event_o)
    );
  end else begin : g_no_tt
    // requests to a host table are answered never and must not be made
    assign entry_req_ready_o = 1'b0;
    assign entry_rsp_valid_o = 1'b0;
    assign entry_rsp_o       = '0;
    assign scrub_ready_o     = 1'b1;
    assign slot_req_valid_o  = 1'b0;
    assign slot_req_o        = '0;
    assign event_valid_o     = 1'b0;
    assign event_o           = '0;
    assign running           = 1'b0;
    assign position_hold     = 1'b0;
    assign next_known        = 1'b0;
    assign next_time         = '0;
    assign tt_hold           = 1'b0;
    assign tt_fetch_valid    = 1'b0;
    assign tt_fetch          = '0;
    assign pending           = 1'b0;
    assign pending_time      = '0;
    assign resolve           = 1'b0;
    assign resolve_length    = '0;
    assign empty             = 1'b0;

    // a host dispatcher has no slots and no table
    logic unused_host;
    assign unused_host = ^{entry_req_valid_i, entry_req_i, scrub_valid_i, scrub_stream_i,
                           slot_rsp_valid_i, slot_rsp_i, event_ready_i, resolve_ready};
  end

  // lower classes
  logic               commit_ready;
  logic signed [15:0] limit;
  logic               floor;
  hg_ns_t             launch_cont_ns;
  logic        [31:0] sync_offset_q;
  logic        [31:0] lower_launch;
  logic               lower_valid;
  hg_fetch_t          lower_fetch;
  logic               commit;
  logic               commit_launch;
  hg_len_t            commit_length;

  // An empty table still keeps lower classes from crossing the next cycle
  // start, because a commit can give that cycle entries. Its usable gap is
  // taken as the cycle length less a margin for the projection, so no head
  // frame waits for a gap that never comes.
  localparam hg_cycle_ns_t EMPTY_MARGIN_NS = hg_cycle_ns_t'(128);

  hg_cycle_ns_t largest_gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      largest_gap_q <= '1;
    end else if (table_info_i[epoch_i.active].length != '0) begin
      largest_gap_q <= table_info_i[epoch_i.active].largest_gap;
    end else if (timebus_i.cycle_len_ns > EMPTY_MARGIN_NS) begin
      largest_gap_q <= timebus_i.cycle_len_ns - EMPTY_MARGIN_NS;
    end else begin
      largest_gap_q <= '0;
    end
  end

  hg_wire_projection u_projection (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .timebus_i       (timebus_i),
      .commit_i        (commit),
      .commit_launch_i (commit_launch),
      .commit_length_i (commit_length),
      .resolve_i       (resolve || empty),
      .resolve_empty_i (empty),
      .resolve_time_i  (pending_time),
      .resolve_length_i(resolve_length),
      .guard_open_i    (!running && !pending && !position_hold),
      .guard_known_i   ((pending || next_known) && !position_hold),
      .guard_time_i    (pending ? pending_time : next_time),
      .commit_ready_o  (commit_ready),
      .resolve_ready_o (resolve_ready),
      .limit_o         (limit),
      .floor_o         (floor),
      .launch_cont_ns_o(launch_cont_ns)
  );

  // A lower-class launch is projected in continuous time and carried into
  // synchronized time as the egress port takes the frame. The offset comes
  // from the bus cycle that the port's transmit observation of that cycle
  // comes from, so a step between projection and fetch moves both alike.
  // Only the low 32 bits are carried, more than the conversion reads.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_offset_q <= '0;
    end else begin
      sync_offset_q <= timebus_i.now.ns[31:0] - timebus_i.continuous_ns[31:0];
    end
  end

  assign lower_launch = launch_cont_ns[31:0] + sync_offset_q;

  hg_lower_select u_lower (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .drr_quantum_i   (drr_quantum_i),
      .qhead_i         (qhead_i),
      .deq_valid_o     (deq_valid_o),
      .deq_queue_o     (deq_queue_o),
      .gap_enable_i    (running),
      .largest_gap_i   (largest_gap_q),
      .commit_ready_i  (commit_ready),
      .limit_i         (limit),
      .floor_i         (floor),
      .launch_ns_i     (hg_ns_t'(lower_launch)),
      .launch_cont_ns_i(launch_cont_ns),
      .offer_valid_o   (lower_valid),
      .offer_ready_i   (fetch_ready_i && !tt_hold),
      .offer_o         (lower_fetch),
      .commit_o        (commit),
      .commit_launch_o (commit_launch),
      .commit_length_o (commit_length)
  );

  // slot frames and discards go ahead of lower classes
  assign fetch_valid_o = tt_hold ? tt_fetch_valid : lower_valid;
  assign fetch_o       = tt_hold ? tt_fetch : lower_fetch;

  `HG_INVARIANT(a_one_source, clk_i, rst_ni, !(commit && (resolve || empty)))
  `HG_INVARIANT(a_no_commit_in_hold, clk_i, rst_ni, !(commit && position_hold))
  `HG_INVARIANT(a_host_no_tt, clk_i, rst_ni,
                HAS_TT || !(fetch_valid_o && fetch_o.tclass == HG_TC_TT))
  `HG_INVARIANT(
      a_tt_launch_tagged, clk_i, rst_ni,
      !(fetch_valid_o && fetch_o.tclass == HG_TC_TT && !fetch_o.discard) || fetch_o.launch_valid)

`ifndef SYNTHESIS
  // a lower-class frame waits while the position is invalid
  logic head_waiting;

  always_comb begin
    head_waiting = 1'b0;
    for (int q = 0; q < HG_QUEUES; q++) head_waiting |= qhead_i[q].valid;
  end

  `HG_COVER(c_position_hold, clk_i, rst_ni, position_hold && !running && head_waiting)
`endif

endmodule
