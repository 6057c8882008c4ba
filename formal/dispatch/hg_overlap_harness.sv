module hg_overlap_harness
  import hg_pkg::*;
#(
    parameter int unsigned DISPATCH_ENTRIES = 8,
    // 0 keeps the schedule started once it has started
    parameter bit          ALLOW_STOP       = 1'b1,
    // 1 narrows the environment of the cover run to one RC queue, 2 ns
    // steps, a 1,024 ns cycle with two entries, frames in their slots, no
    // scrubbing and a port that always takes, so that the deep witness is
    // found quickly
    parameter bit          NARROW           = 1'b0,
    // 1 also starts time and the cycle count at zero, for the cover run only
    parameter bit          ZERO_TIME        = 1'b0,
    // 1 makes the port take no fetch in the cycle after one it took, as the
    // egress port does, which the lower-class selector relies on
    parameter bit          SPACED_FETCH     = 1'b0
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic                               time_step_i,
    input logic                               running_i,
    input logic         [          1:0][15:0] drr_quantum_i,
    input logic                               scrub_valid_i,
    input hg_stream_t                         scrub_stream_i,
    input hg_qhead_t    [HG_QUEUES-1:0]       qhead_i,
    input logic                               fetch_ready_i,
    input logic                               slot_rsp_valid_i,
    input hg_slot_rsp_t                       slot_rsp_i,
    input logic                               event_ready_i
);

  `include "hg_assert.svh"

  localparam int unsigned INDEX_W = $clog2(DISPATCH_ENTRIES);
  localparam logic [31:0] GUARD_NS = 32'((HG_MAX_GAP_BYTES * 4 + 4) / 5 + HG_LAUNCH_ERROR_NS);

  // Time base model. The registers have no reset, so a proof starts from any
  // time, cycle position, cycle length and active bank. Synchronized and
  // continuous time advance together by 1 or 2 ns per core cycle and never
  // step, and the cycle position follows synchronized time.
  hg_ns_t                            sync_ns_q;
  hg_ns_t                            cont_ns_q;
  hg_cycle_num_t                     cycle_num_q;
  hg_cycle_ns_t                      cycle_ns_q;
  hg_cycle_ns_t                      cycle_len_q;
  logic                              active_q;
  hg_cycle_ns_t                      largest_gap_q;
  hg_entry_count_t [            1:0] length_q;
  hg_ns_t                            advance;
  logic            [HG_CYCLE_NS_W:0] position;

  assign advance  = time_step_i ? 64'd2 : 64'd1;
  assign position = {1'b0, cycle_ns_q} + (HG_CYCLE_NS_W + 1)'(advance);

  always_ff @(posedge clk_i) begin
    sync_ns_q     <= sync_ns_q + advance;
    cont_ns_q     <= cont_ns_q + advance;
    cycle_len_q   <= cycle_len_q;
    active_q      <= active_q;
    largest_gap_q <= largest_gap_q;
    length_q      <= length_q;
    if (position >= {1'b0, cycle_len_q}) begin
      cycle_ns_q  <= hg_cycle_ns_t'(position - {1'b0, cycle_len_q});
      cycle_num_q <= cycle_num_q + 1'b1;
    end else begin
      cycle_ns_q <= hg_cycle_ns_t'(position);
    end
  end

  hg_timebus_t timebus;

  always_comb begin
    timebus               = '0;
    timebus.now.ns        = sync_ns_q;
    timebus.continuous_ns = cont_ns_q;
    timebus.cycle_num     = cycle_num_q;
    timebus.cycle_ns      = cycle_ns_q;
    timebus.cycle_len_ns  = cycle_len_q;
    timebus.cycle_valid   = 1'b1;
    timebus.synced        = 1'b1;
    timebus.stepped       = 1'b0;
  end

  // No commit is pending and the active bank has been in use for 2^30
  // cycles. Bank changes are left out to keep the proof short, and their
  // timing is the reconfiguration proof's.
  hg_epoch_t epoch;

  always_comb begin
    epoch               = '0;
    epoch.running       = running_i;
    epoch.active        = active_q;
    epoch.since_cycle   = cycle_num_q - 32'd1073741824;
    epoch.pending       = 1'b0;
    epoch.pending_cycle = '0;
  end

  hg_table_info_t [1:0] table_info;

  for (genvar bank = 0; bank < 2; bank++) begin : g_info
    assign table_info[bank].length      = length_q[bank];
    assign table_info[bank].largest_gap = largest_gap_q;
  end

  // slot pipeline stand-in: one answer per request, at least a cycle later
  logic          slot_req_valid;
  hg_slot_req_t  slot_req;
  logic          asked_q;
  hg_cycle_num_t asked_cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asked_q <= 1'b0;
    end else if (slot_req_valid) begin
      asked_q <= 1'b1;
    end else if (slot_rsp_valid_i) begin
      asked_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_req_valid) asked_cycle_q <= slot_req.cycle;
  end

  // queue manager stand-in: a head holds until it is popped and is hidden
  // for two cycles after a pop while the next link word is read
  logic                      deq_valid;
  hg_queue_t                 deq_queue;
  hg_qhead_t [HG_QUEUES-1:0] qhead_q;
  logic      [HG_QUEUES-1:0] popped_q;
  logic      [HG_QUEUES-1:0] hidden_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qhead_q  <= '0;
      popped_q <= '0;
      hidden_q <= '0;
    end else begin
      qhead_q  <= qhead_i;
      hidden_q <= popped_q;
      for (int q = 0; q < HG_QUEUES; q++) begin
        popped_q[q] <= deq_valid && deq_queue == hg_queue_t'(q);
      end
    end
  end

  // One dispatcher is enough, because the guard, walker, projection and
  // slot service of a port read nothing of another port. The ports share
  // only the time bus and the epoch, which are free here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic         entry_req_ready;
  logic         entry_rsp_valid;
  hg_entry_t    entry_rsp;
  logic         scrub_ready;
  logic         event_valid;
  hg_eg_event_t event_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         fetch_valid;
  hg_fetch_t    fetch;

  hg_dispatch #(
      .PORT            (hg_port_t'(0)),
      .HAS_TT          (1'b1),
      .DISPATCH_ENTRIES(DISPATCH_ENTRIES)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .timebus_i        (timebus),
      .drr_quantum_i    (drr_quantum_i),
      .epoch_i          (epoch),
      .table_info_i     (table_info),
      .entry_req_valid_i(1'b0),
      .entry_req_ready_o(entry_req_ready),
      .entry_req_i      ('0),
      .entry_rsp_valid_o(entry_rsp_valid),
      .entry_rsp_o      (entry_rsp),
      .scrub_valid_i    (scrub_valid_i),
      .scrub_ready_o    (scrub_ready),
      .scrub_stream_i   (scrub_stream_i),
      .qhead_i          (qhead_i),
      .deq_valid_o      (deq_valid),
      .deq_queue_o      (deq_queue),
      .fetch_valid_o    (fetch_valid),
      .fetch_ready_i    (fetch_ready_i),
      .fetch_o          (fetch),
      .slot_req_valid_o (slot_req_valid),
      .slot_req_o       (slot_req),
      .slot_rsp_valid_i (slot_rsp_valid_i),
      .slot_rsp_i       (slot_rsp_i),
      .event_valid_o    (event_valid),
      .event_ready_i    (event_ready_i),
      .event_o          (event_data)
  );

  // dispatcher signals the properties read
  logic        lower_commit;
  logic        tt_send;
  logic        guard_closed;
  logic        guard_known;
  logic [31:0] guard_time;
  logic        resolved;
  logic [31:0] resolved_time;
  logic [31:0] frame_end;

  assign lower_commit = fetch_valid && fetch_ready_i && !fetch.discard && fetch.tclass != HG_TC_TT;
  assign tt_send = fetch_valid && fetch_ready_i && !fetch.discard && fetch.tclass == HG_TC_TT;
  assign guard_closed = u_dut.running || u_dut.pending;
  assign guard_known = u_dut.pending || u_dut.next_known;
  assign guard_time = u_dut.pending ? u_dut.pending_time : u_dut.next_time;
  assign resolved = u_dut.resolve || u_dut.empty;
  assign resolved_time = tt_send ? fetch.launch_cont_ns[31:0] : u_dut.pending_time;

  // a lower-class frame's projected start is its continuous launch time
  assign frame_end = fetch.launch_cont_ns[31:0] + 32'(hg_wire_ns(fetch.length)) + GUARD_NS;

  // latest projected end of the guarded lower-class frames since the last
  // resolved entry
  logic        tracked_q;
  logic [31:0] tracked_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q     <= 1'b0;
      tracked_end_q <= '0;
    end else if (!guard_closed || resolved) begin
      tracked_q <= 1'b0;
    end else if (lower_commit) begin
      tracked_q <= 1'b1;
      if (!tracked_q || $signed(frame_end - tracked_end_q) > 0) begin
        tracked_end_q <= frame_end;
      end
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;
  logic running_q;

  logic fetch_taken_q;

  always_ff @(posedge clk_i) begin
    started_q     <= 1'b1;
    running_q     <= rst_ni && running_i;
    fetch_taken_q <= rst_ni && fetch_valid && fetch_ready_i;
  end

  // the table of the active bank: sorted offsets inside the cycle, as the
  // validator leaves it, and no writes while the proof runs
  hg_entry_t [DISPATCH_ENTRIES-1:0] active_entries;

  for (genvar index = 0; index < DISPATCH_ENTRIES; index++) begin : g_entries
    assign active_entries[index] = u_dut.g_tt.u_table.u_entries.mem[{active_q, INDEX_W'(index)}];
  end

  always_comb begin
    assume (rst_ni == started_q);
    assume (ALLOW_STOP || !running_q || running_i);
    assume (!SPACED_FETCH || !fetch_taken_q || !fetch_ready_i);
    assume (cycle_len_q >= hg_cycle_ns_t'(512) && cycle_ns_q < cycle_len_q);
    assume (length_q[0] <= hg_entry_count_t'(DISPATCH_ENTRIES));
    assume (length_q[1] <= hg_entry_count_t'(DISPATCH_ENTRIES));
    for (int index = 0; index < DISPATCH_ENTRIES; index++) begin
      if (hg_entry_count_t'(index) < length_q[active_q]) begin
        assume (active_entries[index].offset < cycle_len_q);
      end
      if (index > 0 && hg_entry_count_t'(index) < length_q[active_q]) begin
        assume (active_entries[index-1].offset <= active_entries[index].offset);
      end
    end

    if (ZERO_TIME && !started_q) begin
      assume (sync_ns_q == '0 && cont_ns_q == '0 && cycle_num_q == '0 && cycle_ns_q == '0);
    end

    if (NARROW) begin
      assume (time_step_i && !scrub_valid_i && fetch_ready_i && event_ready_i);
      assume (cycle_len_q == hg_cycle_ns_t'(1024) && length_q[active_q] == hg_entry_count_t'(2));
      assume (!slot_rsp_valid_i || (slot_rsp_i.present && !slot_rsp_i.late));
      for (int q = 0; q < HG_QUEUES; q++) begin
        assume (q == int'(HG_TC_RC0) || !qhead_i[q].valid);
      end
    end

    // slot answers as the slot pipeline gives them
    assume (!slot_rsp_valid_i || asked_q);
    assume (!slot_rsp_i.late || slot_rsp_i.present);
    assume (!slot_rsp_valid_i || !slot_rsp_i.late || $signed(
        slot_rsp_i.target_cycle - asked_cycle_q
    ) < 0);
    assume (!slot_rsp_valid_i || !slot_rsp_i.present || slot_rsp_i.late
            || slot_rsp_i.target_cycle == asked_cycle_q);
    assume (slot_rsp_i.length >= hg_len_t'(HG_MIN_FRAME - HG_FCS_BYTES)
            && slot_rsp_i.length <= hg_len_t'(HG_MAX_FRAME - HG_FCS_BYTES));

    // queue heads of legal length, held until popped, hidden after a pop
    for (int q = 0; q < HG_QUEUES; q++) begin
      assume (!qhead_i[q].valid || (qhead_i[q].length >= hg_len_t'(HG_MIN_FRAME - HG_FCS_BYTES)
              && qhead_i[q].length <= hg_len_t'(HG_MAX_FRAME - HG_FCS_BYTES)));
      assume (!(popped_q[q] || hidden_q[q]) || !qhead_i[q].valid);
      assume (!(qhead_q[q].valid && !popped_q[q]) || qhead_i[q] == qhead_q[q]);
    end
  end
`endif

  // Every guarded lower-class commit ends, with its wire time, the largest
  // gap and the launch error, by the time of the next unresolved entry.
  `HG_INVARIANT(p_commit_before_entry, clk_i, rst_ni,
                !(lower_commit && guard_closed) || (guard_known && $signed(frame_end - guard_time)
                <= 0))
  // The entry that is resolved next, by its TT frame or as empty, lies at or
  // after the end of every lower-class frame committed while it was ahead.
  `HG_INVARIANT(p_entry_after_lower, clk_i, rst_ni, !(resolved && tracked_q) || $signed
                (resolved_time - tracked_end_q) >= 0)
  // a sent TT frame resolves its entry at the entry time
  `HG_INVARIANT(p_send_resolves, clk_i, rst_ni,
                !tt_send || (u_dut.resolve && fetch.launch_cont_ns[31:0] == u_dut.pending_time))

  // launch time of the served entry
  `HG_INVARIANT(h_pending_launch, clk_i, rst_ni,
                !u_dut.pending || u_dut.g_tt.u_service.launch_cont_ns_q[31:0] == u_dut.pending_time)

`ifdef FORMAL
  // a guarded commit, and the whole scenario: a guarded lower-class frame
  // that ends on the wire by the entry resolved after it
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (lower_commit && guard_closed);
      cover (tt_send);
      cover (resolved && tracked_q);
      cover (tt_send && tracked_q);
    end
  end
`endif

endmodule
