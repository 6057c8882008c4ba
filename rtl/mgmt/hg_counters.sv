module hg_counters
  import hg_pkg::*;
#(
    parameter int unsigned STREAMS = HG_STREAMS,
    localparam int unsigned STREAM_ROW_W = (STREAMS > 1) ? $clog2(STREAMS) : 1
) (
    input  logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input  logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    output logic sweep_done_o,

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

    input  logic        select_valid_i,
    input  logic [ 1:0] select_block_i,
    input  logic [11:0] select_row_i,
    output logic        busy_o,
    output logic [63:0] frames_o,
    output logic [63:0] bytes_o,
    output logic [63:0] drops_o,

    output hg_ns_t [HG_PORTS-1:0] arrival_o
);

  `include "hg_assert.svh"

  localparam int unsigned IN_ROWS = HG_PORTS * 16;
  localparam int unsigned EG_ROWS = HG_PORTS * 16;
  localparam int unsigned IN_ROW_W = $clog2(IN_ROWS);
  localparam int unsigned EG_ROW_W = $clog2(EG_ROWS);
  localparam int unsigned IN_SOURCES = 1 + HG_MAC_PORTS;
  localparam int unsigned EG_SOURCES = 2 * HG_PORTS + HG_MAC_PORTS;
  localparam int unsigned DISPATCH_BASE = 2 * HG_PORTS;
  // under 2,290 receive words in 8,400 init cycles at 200 ppm fast, a drop per two words
  localparam int unsigned RX_PENDING_MAX = 1150;
  localparam int unsigned RX_PENDING_W = $clog2(RX_PENDING_MAX + 1);
  // a port holds no more frames than cells, and discarded cells never return
  localparam int unsigned DISCARD_PENDING_MAX = HG_CELLS;
  localparam int unsigned DISCARD_PENDING_W = $clog2(DISCARD_PENDING_MAX + 1) + 1;
  localparam int unsigned IN_FIFO_DEPTH = 4;
  localparam int unsigned STREAM_FIFO_DEPTH = 4;
  localparam int unsigned EG_FIFO_DEPTH = 2;

  localparam logic [1:0] BLOCK_INGRESS = 2'd0;
  localparam logic [1:0] BLOCK_EGRESS = 2'd1;
  localparam logic [1:0] BLOCK_STREAM = 2'd2;

  // host snapshot request
  logic        pending_q;
  logic        issued_q;
  logic [ 1:0] block_q;
  logic [11:0] row_q;
  logic        host_in;
  logic        host_eg;
  logic        host_stream;
  logic        capture_in;
  logic        capture_eg;
  logic        capture_stream;
  logic        sweep_in_done;
  logic        sweep_eg_done;
  logic        sweep_stream_done;
  logic        ready;

  assign ready       = sweep_in_done && sweep_eg_done && sweep_stream_done;
  assign host_in     = ready && pending_q && !issued_q && (block_q == BLOCK_INGRESS);
  assign host_eg     = ready && pending_q && !issued_q && (block_q == BLOCK_EGRESS);
  assign host_stream = ready && pending_q && !issued_q && (block_q == BLOCK_STREAM);

  // ingress event intake
  hg_in_event_t in_head;
  logic         in_head_valid;
  logic         in_head_pop;

  hg_event_fifo #(
      .WIDTH($bits(hg_in_event_t)),
      .DEPTH(IN_FIFO_DEPTH)
  ) u_in_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(in_event_valid_i),
      .push_ready_o(in_event_ready_o),
      .push_data_i (in_event_i),
      .pop_valid_o (in_head_valid),
      .pop_ready_i (in_head_pop),
      .pop_data_o  (in_head)
  );

  // receiver drops, pulses accumulated per port
  logic [HG_MAC_PORTS-1:0][RX_PENDING_W-1:0] rx_pending_q;
  logic [  IN_SOURCES-1:0]                   in_request;
  logic [  IN_SOURCES-1:0]                   in_grant;
  logic                                      in_grant_valid;

  always_comb begin
    in_request[0] = in_head_valid;
    for (int port = 0; port < HG_MAC_PORTS; port++) begin
      in_request[1+port] = (rx_pending_q[port] != '0);
    end
  end

  hg_counter_arbiter #(
      .REQUESTS(IN_SOURCES)
  ) u_in_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (ready && !host_in),
      .request_i    (in_request),
      .grant_o      (in_grant),
      .grant_valid_o(in_grant_valid)
  );

  assign in_head_pop = in_grant[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_pending_q <= '0;
    end else begin
      for (int port = 0; port < HG_MAC_PORTS; port++) begin
        if (in_grant[1+port]) begin
          rx_pending_q[port] <= RX_PENDING_W'(mac_rx_dropped_i[port]);
        end else begin
          rx_pending_q[port] <= rx_pending_q[port] + RX_PENDING_W'(mac_rx_dropped_i[port]);
        end
      end
    end
  end

  // ingress op
  logic                      in_op_valid;
  logic [IN_ROW_W-1:0]       in_op_row;
  logic [         1:0][31:0] in_op_add;
  logic [         1:0][63:0] in_capture_value;

  always_comb begin
    in_op_valid = host_in || in_grant_valid;
    in_op_row   = '0;
    in_op_add   = '0;
    if (host_in) begin
      in_op_row = IN_ROW_W'(row_q);
    end else if (in_grant[0]) begin
      in_op_row    = IN_ROW_W'({in_head.port, in_head.reason});
      in_op_add[0] = 32'd1;
      in_op_add[1] = 32'(in_head.length);
    end else begin
      for (int port = 0; port < HG_MAC_PORTS; port++) begin
        if (in_grant[1+port]) begin
          in_op_row    = IN_ROW_W'({HG_PORT_W'(port), HG_IN_RX_DROPPED});
          in_op_add[0] = 32'(rx_pending_q[port]);
        end
      end
    end
  end

  hg_counter_ram #(
      .ROWS  (IN_ROWS),
      .FIELDS(2)
  ) u_in_counters (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .sweep_done_o   (sweep_in_done),
      .op_valid_i     (in_op_valid),
      .op_row_i       (in_op_row),
      .op_add_i       (in_op_add),
      .op_capture_i   (host_in),
      .capture_valid_o(capture_in),
      .capture_value_o(in_capture_value)
  );

  // last arrival per ingress port
  hg_ns_t [HG_PORTS-1:0] arrival_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrival_q <= '0;
    end else if (in_head_pop) begin
      arrival_q[in_head.port] <= in_head.arrival_ns;
    end
  end

  assign arrival_o = arrival_q;

  // egress event intake
  hg_eg_event_t [  HG_PORTS-1:0]                        eg_head;
  logic         [  HG_PORTS-1:0]                        eg_head_valid;
  logic         [  HG_PORTS-1:0]                        eg_head_pop;
  logic         [  HG_PORTS-1:0][DISCARD_PENDING_W-1:0] discard_pending_q;
  logic         [EG_SOURCES-1:0]                        eg_request;
  logic         [EG_SOURCES-1:0]                        eg_grant;
  logic                                                 eg_grant_valid;

  for (genvar port = 0; port < HG_PORTS; port++) begin : g_eg_fifo
    hg_event_fifo #(
        .WIDTH($bits(hg_eg_event_t)),
        .DEPTH(EG_FIFO_DEPTH)
    ) u_eg_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(eg_event_valid_i[port]),
        .push_ready_o(eg_event_ready_o[port]),
        .push_data_i (eg_event_i[port]),
        .pop_valid_o (eg_head_valid[port]),
        .pop_ready_i (eg_head_pop[port]),
        .pop_data_o  (eg_head[port])
    );
  end

  // dispatcher events, one fifo per MAC port
  hg_eg_event_t [HG_MAC_PORTS-1:0] dispatch_head;
  logic         [HG_MAC_PORTS-1:0] dispatch_head_valid;
  logic         [HG_MAC_PORTS-1:0] dispatch_head_pop;

  for (genvar port = 0; port < HG_MAC_PORTS; port++) begin : g_dispatch_fifo
    hg_event_fifo #(
        .WIDTH($bits(hg_eg_event_t)),
        .DEPTH(EG_FIFO_DEPTH)
    ) u_dispatch_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(dispatch_event_valid_i[port]),
        .push_ready_o(dispatch_event_ready_o[port]),
        .push_data_i (dispatch_event_i[port]),
        .pop_valid_o (dispatch_head_valid[port]),
        .pop_ready_i (dispatch_head_pop[port]),
        .pop_data_o  (dispatch_head[port])
    );
  end

  always_comb begin
    for (int port = 0; port < HG_PORTS; port++) begin
      eg_request[port]          = eg_head_valid[port];
      eg_request[HG_PORTS+port] = (discard_pending_q[port] != '0);
      eg_head_pop[port]         = eg_grant[port];
    end
    for (int port = 0; port < HG_MAC_PORTS; port++) begin
      eg_request[DISPATCH_BASE+port] = dispatch_head_valid[port];
      dispatch_head_pop[port]        = eg_grant[DISPATCH_BASE+port];
    end
  end

  hg_counter_arbiter #(
      .REQUESTS(EG_SOURCES)
  ) u_eg_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (ready && !host_eg),
      .request_i    (eg_request),
      .grant_o      (eg_grant),
      .grant_valid_o(eg_grant_valid)
  );

  // queue discards, frame counts accumulated per port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      discard_pending_q <= '0;
    end else begin
      for (int port = 0; port < HG_PORTS; port++) begin
        if (eg_grant[HG_PORTS+port]) begin
          discard_pending_q[port] <= queue_discard_valid_i[port] ?
              DISCARD_PENDING_W'(queue_discard_frames_i[port]) : '0;
        end else if (queue_discard_valid_i[port]) begin
          discard_pending_q[port] <= discard_pending_q[port] +
              DISCARD_PENDING_W'(queue_discard_frames_i[port]);
        end
      end
    end
  end

  // egress op
  logic                      eg_op_valid;
  logic [EG_ROW_W-1:0]       eg_op_row;
  logic [         1:0][31:0] eg_op_add;
  logic [         1:0][63:0] eg_capture_value;

  always_comb begin
    eg_op_valid = host_eg || eg_grant_valid;
    eg_op_row   = '0;
    eg_op_add   = '0;
    if (host_eg) begin
      eg_op_row = EG_ROW_W'(row_q);
    end else begin
      for (int port = 0; port < HG_PORTS; port++) begin
        if (eg_grant[port]) begin
          eg_op_row    = EG_ROW_W'({HG_PORT_W'(port), eg_head[port].kind});
          eg_op_add[0] = 32'd1;
          eg_op_add[1] = 32'(eg_head[port].length);
        end
        if (eg_grant[HG_PORTS+port]) begin
          eg_op_row    = EG_ROW_W'({HG_PORT_W'(port), HG_EG_QUEUE_DISCARD});
          eg_op_add[0] = 32'(discard_pending_q[port]);
        end
      end
      for (int port = 0; port < HG_MAC_PORTS; port++) begin
        if (eg_grant[DISPATCH_BASE+port]) begin
          eg_op_row    = EG_ROW_W'({HG_PORT_W'(port), dispatch_head[port].kind});
          eg_op_add[0] = 32'd1;
          eg_op_add[1] = 32'(dispatch_head[port].length);
        end
      end
    end
  end

  hg_counter_ram #(
      .ROWS  (EG_ROWS),
      .FIELDS(2)
  ) u_eg_counters (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .sweep_done_o   (sweep_eg_done),
      .op_valid_i     (eg_op_valid),
      .op_row_i       (eg_op_row),
      .op_add_i       (eg_op_add),
      .op_capture_i   (host_eg),
      .capture_valid_o(capture_eg),
      .capture_value_o(eg_capture_value)
  );

  // stream event intake
  hg_stream_event_t stream_head;
  logic             stream_head_valid;
  logic             stream_head_pop;

  hg_event_fifo #(
      .WIDTH($bits(hg_stream_event_t)),
      .DEPTH(STREAM_FIFO_DEPTH)
  ) u_stream_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(stream_event_valid_i),
      .push_ready_o(stream_event_ready_o),
      .push_data_i (stream_event_i),
      .pop_valid_o (stream_head_valid),
      .pop_ready_i (stream_head_pop),
      .pop_data_o  (stream_head)
  );

  assign stream_head_pop = ready && !host_stream && stream_head_valid;

  // stream op, fields are frames, bytes and drops
  logic                          stream_op_valid;
  logic [STREAM_ROW_W-1:0]       stream_op_row;
  logic [             2:0][31:0] stream_op_add;
  logic [             2:0][63:0] stream_capture_value;

  always_comb begin
    stream_op_valid = host_stream || stream_head_pop;
    stream_op_row   = '0;
    stream_op_add   = '0;
    if (host_stream) begin
      stream_op_row = STREAM_ROW_W'(row_q);
    end else if (stream_head.accepted) begin
      stream_op_row    = STREAM_ROW_W'(stream_head.stream);
      stream_op_add[0] = 32'd1;
      stream_op_add[1] = 32'(stream_head.length);
    end else begin
      stream_op_row    = STREAM_ROW_W'(stream_head.stream);
      stream_op_add[2] = 32'd1;
    end
  end

  hg_counter_ram #(
      .ROWS  (STREAMS),
      .FIELDS(3)
  ) u_stream_counters (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .sweep_done_o   (sweep_stream_done),
      .op_valid_i     (stream_op_valid),
      .op_row_i       (stream_op_row),
      .op_add_i       (stream_op_add),
      .op_capture_i   (host_stream),
      .capture_valid_o(capture_stream),
      .capture_value_o(stream_capture_value)
  );

  // snapshot
  logic [63:0] frames_q;
  logic [63:0] bytes_q;
  logic [63:0] drops_q;
  logic        captured;

  assign captured = capture_in || capture_eg || capture_stream;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      issued_q  <= 1'b0;
      block_q   <= '0;
      row_q     <= '0;
      frames_q  <= '0;
      bytes_q   <= '0;
      drops_q   <= '0;
    end else begin
      if (select_valid_i) begin
        pending_q <= 1'b1;
        issued_q  <= 1'b0;
        block_q   <= select_block_i;
        row_q     <= select_row_i;
      end else if (host_in || host_eg || host_stream) begin
        issued_q <= 1'b1;
      end else if (captured) begin
        pending_q <= 1'b0;
        issued_q  <= 1'b0;
      end
      if (capture_in) begin
        frames_q <= in_capture_value[0];
        bytes_q  <= in_capture_value[1];
        drops_q  <= '0;
      end
      if (capture_eg) begin
        frames_q <= eg_capture_value[0];
        bytes_q  <= eg_capture_value[1];
        drops_q  <= '0;
      end
      if (capture_stream) begin
        frames_q <= stream_capture_value[0];
        bytes_q  <= stream_capture_value[1];
        drops_q  <= stream_capture_value[2];
      end
    end
  end

  assign busy_o       = pending_q;
  assign frames_o     = frames_q;
  assign bytes_o      = bytes_q;
  assign drops_o      = drops_q;
  assign sweep_done_o = ready;

  // checks
  logic [HG_MAC_PORTS-1:0] rx_pending_full;
  logic [    HG_PORTS-1:0] discard_pending_high;

  always_comb begin
    for (int port = 0; port < HG_MAC_PORTS; port++) begin
      rx_pending_full[port] = (rx_pending_q[port] == '1);
    end
    for (int port = 0; port < HG_PORTS; port++) begin
      discard_pending_high[port] = discard_pending_q[port][DISCARD_PENDING_W-1];
    end
  end

  `HG_INVARIANT(a_rx_pending_no_overflow, clk_i, rst_ni, rx_pending_full == '0)
  `HG_INVARIANT(a_discard_pending_no_overflow, clk_i, rst_ni, discard_pending_high == '0)
  `HG_INVARIANT(a_select_when_idle, clk_i, rst_ni, !(select_valid_i && pending_q))
  `HG_INVARIANT(a_one_capture, clk_i, rst_ni, $onehot0({capture_in, capture_eg, capture_stream}))
  `HG_INVARIANT(a_capture_only_pending, clk_i, rst_ni, !captured || (pending_q && issued_q))
  `HG_INVARIANT(a_in_event_port, clk_i, rst_ni, !in_head_valid || 32'(in_head.port) < HG_PORTS)
  `HG_INVARIANT(a_stream_event_range, clk_i, rst_ni,
                !stream_head_valid || 32'(stream_head.stream) < STREAMS)
  logic select_in_range;

  assign select_in_range = (select_block_i == BLOCK_INGRESS && 32'(select_row_i) < IN_ROWS)
                           || (select_block_i == BLOCK_EGRESS && 32'(select_row_i) < EG_ROWS)
                           || (select_block_i == BLOCK_STREAM && 32'(select_row_i) < STREAMS);

  `HG_INVARIANT(a_select_row_range, clk_i, rst_ni, !select_valid_i || select_in_range)

  for (genvar port = 0; port < HG_PORTS; port++) begin : g_eg_check
    `HG_INVARIANT(a_eg_event_port, clk_i, rst_ni,
                  !eg_head_valid[port] || eg_head[port].port == HG_PORT_W'(port))
  end

  for (genvar port = 0; port < HG_MAC_PORTS; port++) begin : g_dispatch_check
    `HG_INVARIANT(a_dispatch_event_port, clk_i, rst_ni,
                  !dispatch_head_valid[port] || dispatch_head[port].port == HG_PORT_W'(port))
  end

endmodule
