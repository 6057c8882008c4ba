module hg_policer
  import hg_pkg::*;
#(
    parameter int unsigned STREAMS = HG_STREAMS
) (
    input  logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input  logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    output logic init_done_o,

    // only the synchronized flag and the low 32 bits of continuous time are used
    /* verilator lint_off UNUSEDSIGNAL */
    input hg_timebus_t                      timebus_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input hg_rate_cfg_t [1:0][HG_PORTS-1:0] be_rate_i,
    input logic                             active_bank_i,

    input  logic        [HG_PORTS-1:0] eof_valid_i,
    output logic        [HG_PORTS-1:0] eof_ready_o,
    input  hg_eof_rec_t [HG_PORTS-1:0] eof_i,

    output logic     desc_wr_valid_o,
    output hg_cell_t desc_wr_handle_o,
    output hg_desc_t desc_wr_o,
    output logic     free_valid_o,
    input  logic     free_ready_i,
    output hg_free_t free_o,

    output logic                          enq_valid_o,
    output hg_enq_t                       enq_o,
    output logic                          tt_enq_valid_o,
    output hg_tt_enq_t                    tt_enq_o,
    input  logic                          tt_enq_rsp_valid_i,
    input  logic       [HG_MAC_PORTS-1:0] tt_enq_refused_i,

    output logic             in_event_valid_o,
    input  logic             in_event_ready_i,
    output hg_in_event_t     in_event_o,
    output logic             stream_event_valid_o,
    input  logic             stream_event_ready_i,
    output hg_stream_event_t stream_event_o
);

  `include "hg_assert.svh"

  localparam int unsigned DEPTH = 4;
  localparam int unsigned POINTER_W = $clog2(DEPTH);

  typedef logic [POINTER_W-1:0] pointer_t;
  typedef logic [POINTER_W:0] fill_t;

  typedef struct packed {
    hg_port_t      port;
    hg_in_reason_e reason;
    logic          hit;
    hg_stream_t    stream;
    hg_class_e     tclass;
    hg_port_mask_t port_mask;
    logic          pcp_rewrite;
    logic [2:0]    pcp;
    logic          is_sync;
    logic          epoch;
    hg_len_t       length;
    hg_chain_t     chain;
    hg_ns_t        arrival_ns;
  } frame_t;

  function automatic logic [3:0] count_ports(hg_port_mask_t mask);
    logic [3:0] total;
    total = '0;
    for (int unsigned port = 0; port < HG_PORTS; port++) begin
      total = total + 4'(mask[port]);
    end
    return total;
  endfunction

  logic                       init_done;
  logic                       sweep_urgent;
  logic                       s1_advance;
  logic                       s2_advance;
  logic                       s3_advance;

  // arbitration, round robin over the ingress ports
  logic                       s1_valid_q;
  // the stream record supplies the PCP, and policing needs only the low 32
  // bits of continuous time
  /* verilator lint_off UNUSEDSIGNAL */
  hg_eof_rec_t                s1_rec_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [HG_PORTS-1:0] grant;
  logic        [HG_PORTS-1:0] priority_q;
  logic                       s1_load;

  always_comb begin
    grant = '0;
    for (int unsigned port = 0; port < HG_PORTS; port++) begin
      if (eof_valid_i[port] && priority_q[port] && (grant == '0)) begin
        grant[port] = 1'b1;
      end
    end
    for (int unsigned port = 0; port < HG_PORTS; port++) begin
      if (eof_valid_i[port] && !priority_q[port] && (grant == '0)) begin
        grant[port] = 1'b1;
      end
    end
  end

  assign s1_load     = init_done && (!s1_valid_q || s1_advance) && (eof_valid_i != '0);
  assign eof_ready_o = s1_load ? grant : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      priority_q <= '1;
    end else begin
      if (s1_load) begin
        s1_valid_q <= 1'b1;
        // the ports above the granted one go first next time
        priority_q <= ~((grant << 1) - 1'b1);
        if (grant[HG_PORTS-1]) begin
          priority_q <= '1;
        end
      end else if (s1_advance) begin
        s1_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_load) begin
      for (int unsigned port = 0; port < HG_PORTS; port++) begin
        if (grant[port]) begin
          s1_rec_q <= eof_i[port];
        end
      end
    end
  end

  // receive status, lookup and TT checks
  hg_stream_rec_t s1_stream;
  hg_in_reason_e  s1_reason;
  logic           s1_invalid;
  logic           s1_tt;

  assign s1_stream = s1_rec_q.rec;
  assign s1_tt = s1_stream.tclass == HG_TC_TT;
  assign s1_invalid = !s1_stream.valid
                   || (s1_stream.port_mask == '0)
                   || (s1_tt && s1_stream.port_mask[HG_HOST_PORT])
                   || (s1_stream.tclass > HG_TC_TT);

  always_comb begin
    case (s1_rec_q.status)
      HG_RX_OK:        s1_reason = HG_IN_FORWARDED;
      HG_RX_FCS:       s1_reason = HG_IN_FCS;
      HG_RX_RUNT:      s1_reason = HG_IN_RUNT;
      HG_RX_OVERSIZE:  s1_reason = HG_IN_OVERSIZE;
      HG_RX_CODE:      s1_reason = HG_IN_CODE;
      HG_RX_TRUNCATED: s1_reason = HG_IN_TRUNCATED;
      default:         s1_reason = HG_IN_CODE;
    endcase
    if (s1_reason == HG_IN_FORWARDED) begin
      if (!s1_rec_q.hit) begin
        s1_reason = HG_IN_MISS;
      end else if (s1_invalid) begin
        s1_reason = HG_IN_STREAM_INVALID;
      end else if (s1_tt) begin
        if (!timebus_i.synced) begin
          s1_reason = HG_IN_TT_UNSYNC;
        end else if (17'(s1_rec_q.length) + 17'(HG_FCS_BYTES) > 17'(s1_stream.max_len)) begin
          s1_reason = HG_IN_TT_LENGTH;
        end else if ((s1_rec_q.arrival.cycle_ns < s1_stream.window_open)
                  || (s1_rec_q.arrival.cycle_ns > s1_stream.window_close)) begin
          s1_reason = HG_IN_TT_WINDOW;
        end
      end
    end
  end

  // RC state and BE buckets
  logic          rc_conform;
  logic          rc_update;
  logic          be_pass;
  logic          be_blocked;
  logic          be_debit;

  logic          s2_valid_q;
  frame_t        s2_q;
  hg_cycle_num_t s2_target_q;
  logic          s3_valid_q;
  frame_t        s3_q;
  hg_cycle_num_t s3_target_q;
  logic          s3_rc;
  logic          s3_be;
  logic          s3_checked;

  hg_rc_policer #(
      .STREAMS(STREAMS)
  ) u_rc_policer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_o    (init_done),
      .now_i          (timebus_i.continuous_ns[31:0]),
      .sweep_urgent_o (sweep_urgent),
      .read_valid_i   (s1_advance),
      .read_stream_i  (s1_rec_q.stream),
      .read_arrival_i (s1_rec_q.arrival.continuous_ns[31:0]),
      .read_jitter_i  (s1_stream.rc_jitter),
      .read_interval_i(s1_stream.rc_interval),
      .check_i        (s2_advance),
      .conform_o      (rc_conform),
      .update_i       (rc_update)
  );

  hg_rate_limiter u_rate_limiter (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rate_i         (be_rate_i),
      .active_bank_i  (active_bank_i),
      .query_port_i   (s3_q.port),
      .query_bank_i   (s3_q.epoch),
      .query_length_i (s3_q.length),
      .query_pass_o   (be_pass),
      .query_blocked_o(be_blocked),
      .debit_valid_i  (be_debit),
      .debit_port_i   (s3_q.port),
      .debit_bank_i   (s3_q.epoch),
      .debit_length_i (s3_q.length)
  );

  // policing, rate limit and buffer checks
  fill_t         queue_fill_q;
  hg_in_reason_e s3_reason;

  assign s3_rc      = (s3_q.tclass == HG_TC_RC0) || (s3_q.tclass == HG_TC_RC1);
  assign s3_be      = s3_q.tclass <= HG_TC_BE5;
  assign s3_checked = s3_q.reason == HG_IN_FORWARDED;

  always_comb begin
    s3_reason = s3_q.reason;
    if (s3_checked) begin
      if (s3_rc && !rc_conform) begin
        s3_reason = HG_IN_RC_POLICED;
      end else if (s3_be && !be_pass) begin
        s3_reason = HG_IN_BE_RATE;
      end else if (s3_q.chain.denied) begin
        s3_reason = HG_IN_BUFFER;
      end
    end
  end

  // A frame waits in s2 while its RC state word lands and is registered, and
  // is judged in s3. The sweep gets the state RAM ports, which s1 and s3
  // use, whenever it has waited too long.
  assign s3_advance = s3_valid_q && (queue_fill_q != fill_t'(DEPTH)) && !(s3_be && be_blocked)
                   && !sweep_urgent;
  assign s2_advance = s2_valid_q && (!s3_valid_q || s3_advance);
  assign s1_advance = s1_valid_q && (!s2_valid_q || s2_advance) && !sweep_urgent;
  assign rc_update = s3_advance && s3_checked && s3_rc && rc_conform;
  assign be_debit = s3_advance && s3_checked && s3_be && be_pass;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else begin
      if (s1_advance) begin
        s2_valid_q <= 1'b1;
      end else if (s2_advance) begin
        s2_valid_q <= 1'b0;
      end
      if (s2_advance) begin
        s3_valid_q <= 1'b1;
      end else if (s3_advance) begin
        s3_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_advance) begin
      s2_q <= '{
          port: s1_rec_q.port,
          reason: s1_reason,
          hit: s1_rec_q.hit,
          stream: s1_rec_q.stream,
          tclass: s1_stream.tclass,
          port_mask: s1_stream.port_mask,
          pcp_rewrite: s1_stream.pcp_rewrite,
          pcp: s1_stream.pcp,
          is_sync: s1_rec_q.is_sync,
          epoch: s1_rec_q.epoch,
          length: s1_rec_q.length,
          chain: s1_rec_q.chain,
          arrival_ns: s1_rec_q.arrival.ns
      };
      s2_target_q <= s1_rec_q.arrival.cycle_num;
    end
    if (s2_advance) begin
      s3_q        <= s2_q;
      s3_target_q <= s2_target_q;
    end
  end

  // TT frames ask for their slots on the way into the completion queue
  logic       tt_enq_valid_q;
  hg_tt_enq_t tt_enq_q;
  logic       s3_tt_forward;

  assign s3_tt_forward = (s3_q.tclass == HG_TC_TT) && (s3_reason == HG_IN_FORWARDED);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tt_enq_valid_q <= 1'b0;
    end else begin
      tt_enq_valid_q <= s3_advance && s3_tt_forward;
    end
  end

  always_ff @(posedge clk_i) begin
    tt_enq_q <= '{
        port_mask: s3_q.port_mask[HG_MAC_PORTS-1:0],
        stream: s3_q.stream,
        handle: s3_q.chain.head,
        length: s3_q.length,
        is_sync: s3_q.is_sync,
        target_cycle: s3_target_q
    };
  end

  assign tt_enq_valid_o = tt_enq_valid_q;
  assign tt_enq_o       = tt_enq_q;

  // completion queue, in admission order
  frame_t   queue_q       [DEPTH];
  pointer_t queue_write_q;
  pointer_t queue_read_q;
  logic     queue_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_fill_q  <= '0;
      queue_write_q <= '0;
      queue_read_q  <= '0;
    end else begin
      queue_fill_q <= queue_fill_q + fill_t'(s3_advance) - fill_t'(queue_pop);
      if (s3_advance) begin
        queue_write_q <= queue_write_q + 1'b1;
      end
      if (queue_pop) begin
        queue_read_q <= queue_read_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_advance) begin
      queue_q[queue_write_q]        <= s3_q;
      queue_q[queue_write_q].reason <= s3_reason;
    end
  end

  // slot responses, one per TT request and in the same order
  logic     [HG_MAC_PORTS-1:0] response_q       [DEPTH];
  pointer_t                    response_write_q;
  pointer_t                    response_read_q;
  fill_t                       response_fill_q;
  logic                        response_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      response_fill_q  <= '0;
      response_write_q <= '0;
      response_read_q  <= '0;
    end else begin
      response_fill_q <= response_fill_q + fill_t'(tt_enq_rsp_valid_i) - fill_t'(response_pop);
      if (tt_enq_rsp_valid_i) begin
        response_write_q <= response_write_q + 1'b1;
      end
      if (response_pop) begin
        response_read_q <= response_read_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (tt_enq_rsp_valid_i) begin
      response_q[response_write_q] <= tt_enq_refused_i;
    end
  end

  // completion of the oldest frame
  frame_t                           head;
  logic                             head_valid;
  logic                             head_tt;
  logic                             head_waiting;
  logic          [HG_MAC_PORTS-1:0] head_slots;
  hg_in_reason_e                    head_reason;
  logic                             head_forward;
  logic                             head_free;
  logic          [             3:0] head_destinations;
  logic                             desc_done_q;
  logic                             free_done_q;
  logic                             in_done_q;
  logic                             stream_done_q;
  logic                             free_finished;
  logic                             in_finished;
  logic                             stream_finished;

  assign head         = queue_q[queue_read_q];
  assign head_valid   = queue_fill_q != '0;
  assign head_tt      = (head.tclass == HG_TC_TT) && (head.reason == HG_IN_FORWARDED);
  assign head_waiting = head_tt && (response_fill_q == '0);
  assign head_slots   = head.port_mask[HG_MAC_PORTS-1:0] & ~response_q[response_read_q];

  always_comb begin
    head_reason       = head.reason;
    head_destinations = count_ports(head.port_mask);
    if (head_tt) begin
      head_destinations = count_ports(hg_port_mask_t'(head_slots));
      if (head_slots == '0) begin
        head_reason = HG_IN_TT_SLOT_FULL;
      end
    end
  end

  assign head_forward = head_reason == HG_IN_FORWARDED;
  assign head_free = !head_forward && (head.chain.cells != '0);

  assign desc_wr_valid_o = head_valid && !head_waiting && head_forward && !desc_done_q;
  assign desc_wr_handle_o = head.chain.head;
  assign desc_wr_o = '{
          length: head.length,
          tail: head.chain.tail,
          cells: head.chain.cells,
          in_port: head.port,
          tclass: head.tclass,
          epoch: head.epoch,
          stream: head.stream,
          pcp_rewrite: head.pcp_rewrite,
          pcp: head.pcp,
          is_sync: head.is_sync,
          destinations: head_destinations
      };

  assign enq_valid_o = desc_wr_valid_o && !head_tt;
  assign enq_o = '{
          port_mask: head.port_mask,
          queue_index: hg_queue_t'(head.tclass),
          handle: head.chain.head,
          length: head.length,
          is_sync: head.is_sync,
          in_port: head.port
      };

  assign free_valid_o = head_valid && !head_waiting && head_free && !free_done_q;
  assign free_o = '{
          head: head.chain.head,
          tail: head.chain.tail,
          cells: head.chain.cells,
          in_port: head.port,
          tclass: head.tclass
      };

  assign in_event_valid_o = head_valid && !head_waiting && !in_done_q;
  assign in_event_o = '{
          port: head.port,
          reason: head_reason,
          length: head.length,
          arrival_ns: head.arrival_ns
      };

  assign stream_event_valid_o = head_valid && !head_waiting && head.hit && !stream_done_q;
  assign stream_event_o = '{stream: head.stream, accepted: head_forward, length: head.length};

  assign free_finished = !head_free || free_done_q || free_ready_i;
  assign in_finished = in_done_q || in_event_ready_i;
  assign stream_finished = !head.hit || stream_done_q || stream_event_ready_i;

  assign queue_pop = head_valid && !head_waiting && free_finished && in_finished && stream_finished;
  assign response_pop = queue_pop && head_tt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_done_q   <= 1'b0;
      free_done_q   <= 1'b0;
      in_done_q     <= 1'b0;
      stream_done_q <= 1'b0;
    end else if (queue_pop) begin
      desc_done_q   <= 1'b0;
      free_done_q   <= 1'b0;
      in_done_q     <= 1'b0;
      stream_done_q <= 1'b0;
    end else begin
      desc_done_q   <= desc_done_q || desc_wr_valid_o;
      free_done_q   <= free_done_q || (free_valid_o && free_ready_i);
      in_done_q     <= in_done_q || (in_event_valid_o && in_event_ready_i);
      stream_done_q <= stream_done_q || (stream_event_valid_o && stream_event_ready_i);
    end
  end

  assign init_done_o = init_done;

  // handshakes
  for (genvar port = 0; port < HG_PORTS; port++) begin : g_eof_check
    `HG_ASSERT(eof_held, clk_i, rst_ni,
               eof_valid_i[port] && !eof_ready_o[port] |=> eof_valid_i[port])
  end

  logic free_stalled;
  logic in_stalled;
  logic stream_stalled;

  assign free_stalled   = free_valid_o && !free_ready_i;
  assign in_stalled     = in_event_valid_o && !in_event_ready_i;
  assign stream_stalled = stream_event_valid_o && !stream_event_ready_i;

  `HG_ASSERT(free_held, clk_i, rst_ni, free_stalled |=> free_valid_o && $stable(free_o))
  `HG_ASSERT(in_event_held, clk_i, rst_ni, in_stalled |=> in_event_valid_o && $stable(in_event_o))
  `HG_ASSERT(stream_event_held, clk_i, rst_ni, stream_stalled |=> stream_event_valid_o)
  `HG_ASSERT(stream_event_stable, clk_i, rst_ni, stream_stalled |=> $stable(stream_event_o))
  `HG_ASSERT(single_grant, clk_i, rst_ni, $onehot0(eof_ready_o))
  `HG_ASSERT(desc_once, clk_i, rst_ni, desc_wr_valid_o |=> !desc_wr_valid_o || $past(queue_pop))

  // queues
  `HG_INVARIANT(queue_bounded, clk_i, rst_ni, queue_fill_q <= fill_t'(DEPTH))
  `HG_INVARIANT(responses_bounded, clk_i, rst_ni, response_fill_q <= fill_t'(DEPTH))
  `HG_ASSERT(response_expected, clk_i, rst_ni,
             tt_enq_rsp_valid_i |-> response_fill_q != fill_t'(DEPTH))
  `HG_ASSERT(forward_has_cells, clk_i, rst_ni, desc_wr_valid_o |-> head.chain.cells != '0)
  `HG_ASSERT(ports_in_range, clk_i, rst_ni, s1_valid_q |-> 32'(s1_rec_q.port) < HG_PORTS)
  // the window check and the admission cycle take the arrival's position
  `HG_ASSERT_IMPLIES(tt_position_valid, clk_i, rst_ni,
                     s1_valid_q && s1_rec_q.status == HG_RX_OK && s1_rec_q.hit && !s1_invalid
                     && s1_tt, s1_rec_q.arrival.cycle_valid)

endmodule
