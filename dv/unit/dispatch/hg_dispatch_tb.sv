module hg_dispatch_tb;
  import hg_pkg::*;

  parameter int unsigned ENTRIES = 16;
  parameter int unsigned STREAMS = 1024;

  localparam hg_port_t PORT = 4'd2;
  localparam longint FETCH_MODEL_NS = 160;
  localparam longint MIN_GAP_NS = 7;
  localparam longint GUARD_NS = 20;
  localparam int unsigned EGRESS_COMMIT_BYTES = 248;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // time base model: synchronized time advances by the nominal increment,
  // continuous time is synchronized time less the sum of steps, which
  // cont_back_q takes in the same edge as the accumulator
  logic        [95:0] acc_q;
  longint             step_add = 0;
  longint             step_sum;
  longint             cont_back_q;
  int                 invalid_left;
  bit                 step_pulse;
  // the time base's jump, in the cycle before the bus shows the new time
  bit                 jump_now;
  longint             cycle_len;
  hg_timebus_t        timebus;

  function automatic longint now_ns();
    return longint'(acc_q[95:32]);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_q       <= '0;
      cont_back_q <= 0;
    end else begin
      acc_q       <= acc_q + 96'(HG_NOMINAL_INCREMENT) + (96'(step_add) << 32);
      cont_back_q <= cont_back_q + step_add;
      step_add = 0;
    end
  end

  always_comb begin
    longint ns;
    ns = now_ns();
    timebus = '0;
    timebus.now.ns = hg_ns_t'(ns);
    timebus.now.frac = acc_q[31:0];
    timebus.continuous_ns = hg_ns_t'(ns - cont_back_q);
    timebus.cycle_len_ns = hg_cycle_ns_t'(cycle_len);
    timebus.cycle_num = hg_cycle_num_t'(ns / cycle_len);
    timebus.cycle_ns = hg_cycle_ns_t'(ns % cycle_len);
    timebus.cycle_valid = invalid_left == 0;
    timebus.synced = 1'b1;
    timebus.stepped = step_pulse;
  end

  // schedule inputs
  hg_epoch_t                            epoch;
  hg_table_info_t [          1:0]       table_info;
  logic                                 entry_req_valid;
  logic                                 entry_req_ready;
  hg_entry_req_t                        entry_req;
  logic                                 entry_rsp_valid;
  hg_entry_t                            entry_rsp;
  logic                                 scrub_valid;
  logic                                 scrub_ready;
  hg_stream_t                           scrub_stream;
  logic                                 tb_scrub_valid;
  hg_stream_t                           tb_scrub_stream;
  logic           [          1:0][15:0] drr_quantum;

  // queues
  hg_qhead_t      [HG_QUEUES-1:0]       qhead;
  logic                                 deq_valid;
  hg_queue_t                            deq_queue;

  logic                                 fetch_valid;
  logic                                 fetch_room;
  logic                                 fetch_ready;
  hg_fetch_t                            fetch;

  logic                                 slot_req_valid;
  hg_slot_req_t                         slot_req;
  logic                                 slot_rsp_valid;
  hg_slot_rsp_t                         slot_rsp;
  logic                                 slot_init_done;
  logic                                 enq_valid;
  hg_stream_t                           enq_stream;
  hg_cell_t                             enq_handle;
  hg_len_t                              enq_length;
  hg_cycle_num_t                        enq_target;
  logic                                 enq_rsp_valid;
  logic                                 enq_refused;

  logic                                 event_valid;
  logic                                 event_ready;
  hg_eg_event_t                         event_data;

  hg_dispatch #(
      .PORT            (PORT),
      .HAS_TT          (1'b1),
      .DISPATCH_ENTRIES(ENTRIES)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .timebus_i        (timebus),
      .drr_quantum_i    (drr_quantum),
      .epoch_i          (epoch),
      .table_info_i     (table_info),
      .entry_req_valid_i(entry_req_valid),
      .entry_req_ready_o(entry_req_ready),
      .entry_req_i      (entry_req),
      .entry_rsp_valid_o(entry_rsp_valid),
      .entry_rsp_o      (entry_rsp),
      .scrub_valid_i    (scrub_valid),
      .scrub_ready_o    (scrub_ready),
      .scrub_stream_i   (scrub_stream),
      .qhead_i          (qhead),
      .deq_valid_o      (deq_valid),
      .deq_queue_o      (deq_queue),
      .fetch_valid_o    (fetch_valid),
      .fetch_ready_i    (fetch_ready),
      .fetch_o          (fetch),
      .slot_req_valid_o (slot_req_valid),
      .slot_req_o       (slot_req),
      .slot_rsp_valid_i (slot_rsp_valid),
      .slot_rsp_i       (slot_rsp),
      .event_valid_o    (event_valid),
      .event_ready_i    (event_ready),
      .event_o          (event_data)
  );

  hg_slot_pipeline #(
      .STREAMS(STREAMS)
  ) u_slots (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .init_done_o    (slot_init_done),
      .enq_valid_i    (enq_valid),
      .enq_stream_i   (enq_stream),
      .enq_handle_i   (enq_handle),
      .enq_length_i   (enq_length),
      .enq_sync_i     (1'b0),
      .enq_target_i   (enq_target),
      .enq_rsp_valid_o(enq_rsp_valid),
      .enq_refused_o  (enq_refused),
      .req_valid_i    (slot_req_valid),
      .req_i          (slot_req),
      .rsp_valid_o    (slot_rsp_valid),
      .rsp_o          (slot_rsp)
  );

  // scrubber, with a stream table read port of two cycles latency that
  // grants a random share of cycles
  bit use_scrubber = 0;
  bit scrub_active = 0;
  hg_stream_rec_t stream_rec[STREAMS];
  logic read_req;
  logic read_gnt;
  hg_stream_rd_t read_request;
  logic [1:0] read_pipe_q;
  hg_stream_t [1:0] read_stream_q;
  logic [HG_MAC_PORTS-1:0] scrubber_valid;
  logic [HG_MAC_PORTS-1:0] scrubber_ready;
  hg_stream_t scrubber_stream;

  bit grant_roll = 1'b0;

  always @(negedge clk) grant_roll <= $urandom_range(9) < 7;

  assign read_gnt = read_req && grant_roll;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_pipe_q <= '0;
    end else begin
      read_pipe_q      <= {read_pipe_q[0], read_gnt};
      read_stream_q[0] <= read_request.stream;
      read_stream_q[1] <= read_stream_q[0];
    end
  end

  hg_scrubber #(
      .STREAMS(STREAMS)
  ) u_scrubber (
      .clk_i           (clk),
      .rst_ni          (rst_n && scrub_active),
      .init_done_i     (slot_init_done && scrub_active),
      .epoch_i         (epoch),
      .read_req_o      (read_req),
      .read_gnt_i      (read_gnt),
      .read_o          (read_request),
      .read_rsp_valid_i(read_pipe_q[1]),
      .read_rsp_i      (stream_rec[read_stream_q[1]]),
      .scrub_valid_o   (scrubber_valid),
      .scrub_ready_i   (scrubber_ready),
      .scrub_stream_o  (scrubber_stream)
  );

  always_comb begin
    scrubber_ready       = '1;
    scrubber_ready[PORT] = scrub_ready;
    scrub_valid          = use_scrubber ? scrubber_valid[PORT] : tb_scrub_valid;
    scrub_stream         = use_scrubber ? scrubber_stream : tb_scrub_stream;
  end

  // Transmit side of an egress port: a transmit count of 6.4 ns cycles,
  // 60 ppm slow against continuous time, the time bridge that observes it,
  // and the conversion of launch times.
  localparam real TX_PERIOD_NS = 6.4 * 1.00006;
  localparam real TX_PHASE_NS = 2.3;

  real           cont_real;
  logic   [15:0] tx_count;
  logic   [15:0] tx_count_gray;
  hg_ns_t        now_rounded;
  hg_obs_t       tx_obs;
  logic          jump;

  always_comb begin
    cont_real = real'(now_ns() - cont_back_q) + real'(acc_q[31:0]) / 4294967296.0;
    tx_count = 16'(longint'($floor((cont_real - TX_PHASE_NS) / TX_PERIOD_NS)));
    tx_count_gray = tx_count ^ (tx_count >> 1);
    now_rounded = timebus.now.ns + hg_ns_t'(acc_q[31]);
    jump = jump_now;
  end

  hg_time_bridge u_bridge (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .count_gray_i(tx_count_gray),
      .active_i    (1'b1),
      .now_ns_i    (now_rounded),
      .jump_i      (jump),
      .obs_o       (tx_obs)
  );

  // the egress port takes a frame with a launch only with a valid observation
  assign fetch_ready = fetch_room && !(fetch_valid && fetch.launch_valid && !fetch.discard
                                       && !tx_obs.valid);

  logic        launch_req_q;
  hg_ns_t      launch_ns_q;
  logic [31:0] launch_cont_q;
  hg_obs_t     launch_obs_q;
  logic        stamp_valid;
  hg_stamp_t   stamp;

  always @(posedge clk) begin
    launch_req_q <= rst_n && fetch_valid && fetch_ready && fetch.launch_valid && !fetch.discard;
    if (fetch_valid && fetch_ready) begin
      launch_ns_q   <= fetch.launch_ns;
      launch_cont_q <= fetch.launch_cont_ns[31:0];
      launch_obs_q  <= tx_obs;
    end
  end

  hg_launch_to_tx u_launch (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .valid_i      (launch_req_q),
      .launch_ns_i  (launch_ns_q),
      .launch_cont_i(launch_cont_q),
      .tx_obs_i     (launch_obs_q),
      .restart_i    (1'b0),
      .valid_o      (stamp_valid),
      .launch_o     (stamp)
  );

  `include "hg_dispatch_tb_model.svh"
  `include "hg_dispatch_tb_tests.svh"

endmodule
