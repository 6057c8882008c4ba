module hg_stream_sweep
  import hg_pkg::*;
  import hg_reconfig_pkg::*;
#(
    parameter int unsigned MAC_PORTS = HG_MAC_PORTS,
    parameter int unsigned STREAMS   = HG_STREAMS
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic         running_i,
    input hg_cycle_ns_t cycle_len_i,
    input hg_port_t     port_i,
    input logic         old_segment_i,

    input logic       clear_i,
    input hg_stream_t clear_stream_i,

    // entry check, lookup and forwarding ahead of its verdict
    input  logic       lookup_valid_i,
    input  hg_stream_t lookup_stream_i,
    input  hg_stream_t forward_stream_i,
    input  logic       check_valid_i,
    input  hg_stream_t check_stream_i,
    input  logic       check_next_i,
    input  logic       check_old_next_i,
    output logic       duplicate_o,

    // stream reads of the sweep, issued and answered
    input logic           sweep_read_i,
    input hg_stream_t     sweep_read_stream_i,
    input logic           sweep_rsp_i,
    input hg_stream_t     sweep_rsp_stream_i,
    input hg_stream_rec_t record_i,

    output logic             sweep_valid_o,
    output hg_check_result_t sweep_result_o
);

  `include "hg_assert.svh"

  localparam int unsigned STREAM_ADDR_W = (STREAMS > 1) ? $clog2(STREAMS) : 1;
  localparam int unsigned SEEN_W = 3 * MAC_PORTS;

  typedef logic [SEEN_W-1:0] seen_t;
  typedef logic [MAC_PORTS-1:0] ports_t;

  // seen word per stream: present and next_cycle in the validated bank, then
  // next_cycle in the active bank, one bit per port each
  localparam int unsigned PRESENT = 0;
  localparam int unsigned NEXT = MAC_PORTS;
  localparam int unsigned OLD_NEXT = 2 * MAC_PORTS;

  function automatic hg_port_t lowest_port(ports_t ports);
    hg_port_t port = '0;
    for (int i = MAC_PORTS - 1; i >= 0; i--) begin
      if (ports[i]) begin
        port = hg_port_t'(i);
      end
    end
    return port;
  endfunction

  // seen bits, read-modify-write with forwarding of the two writes in flight
  logic                      seen_rd_en;
  logic  [STREAM_ADDR_W-1:0] seen_rd_addr;
  seen_t                     seen_rd_data;
  logic                      seen_wr_en;
  logic  [STREAM_ADDR_W-1:0] seen_wr_addr;
  seen_t                     seen_wr_data;

  hg_ram_1r1w #(
      .DEPTH(STREAMS),
      .WIDTH(SEEN_W)
  ) u_seen (
      .clk_i    (clk_i),
      .wr_en_i  (seen_wr_en),
      .wr_addr_i(seen_wr_addr),
      .wr_data_i(seen_wr_data),
      .rd_en_i  (seen_rd_en),
      .rd_addr_i(seen_rd_addr),
      .rd_data_o(seen_rd_data)
  );

  seen_t seen_q;
  seen_t last_wr_data_q;
  seen_t seen_merged;
  logic last_wr_valid_q;
  logic [STREAM_ADDR_W-1:0] last_wr_addr_q;
  hg_stream_t forward_stream;

  assign forward_stream = forward_stream_i;

  always_ff @(posedge clk_i) begin
    seen_q <= seen_merged;
  end

  // seen word after the checked entry
  seen_t check_wr_data;

  assign duplicate_o = seen_q[PRESENT+32'(port_i)];

  always_comb begin
    check_wr_data = seen_q;
    if (old_segment_i) begin
      check_wr_data[OLD_NEXT+32'(port_i)] = seen_q[OLD_NEXT+32'(port_i)] || check_old_next_i;
    end else begin
      check_wr_data[PRESENT+32'(port_i)] = 1'b1;
      check_wr_data[NEXT+32'(port_i)]    = seen_q[NEXT+32'(port_i)] || check_next_i;
    end
  end

  // stream sweep stage
  logic             sweep_valid_q;
  hg_stream_t       sweep_stream_q;
  /* verilator lint_off UNUSEDSIGNAL */
  hg_stream_rec_t   sweep_rec_q;
  /* verilator lint_on UNUSEDSIGNAL */
  seen_t            sweep_seen_q;
  hg_check_result_t sweep_result;
  logic             sweep_tt;
  ports_t           missing;
  ports_t           broken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_valid_q <= 1'b0;
    end else begin
      sweep_valid_q <= sweep_rsp_i;
    end
  end

  always_ff @(posedge clk_i) begin
    sweep_stream_q <= sweep_rsp_stream_i;
    sweep_rec_q    <= record_i;
    sweep_seen_q   <= seen_rd_data;
  end

  assign sweep_tt = sweep_rec_q.valid && sweep_rec_q.tclass == HG_TC_TT;
  assign missing = ports_t'(sweep_rec_q.port_mask) & ~sweep_seen_q[PRESENT+:MAC_PORTS];
  assign broken  = running_i ? sweep_seen_q[OLD_NEXT+:MAC_PORTS]
                   & ~(sweep_seen_q[PRESENT+:MAC_PORTS] & sweep_seen_q[NEXT+:MAC_PORTS]) : '0;

  always_comb begin
    sweep_result = '{code: HG_CHECK_OK, port: '0, index: sweep_stream_q};
    if (sweep_tt) begin
      if (sweep_rec_q.port_mask[HG_HOST_PORT]) begin
        sweep_result.code = HG_CHECK_HOST_ROUTED;
        sweep_result.port = hg_port_t'(HG_HOST_PORT);
      end else if (sweep_rec_q.window_open > sweep_rec_q.window_close
                   || sweep_rec_q.window_close >= cycle_len_i) begin
        sweep_result.code = HG_CHECK_WINDOW;
      end else if (missing != '0) begin
        sweep_result.code = HG_CHECK_MISSING;
        sweep_result.port = lowest_port(missing);
      end else if (broken != '0) begin
        sweep_result.code = HG_CHECK_TRANSITION;
        sweep_result.port = lowest_port(broken);
      end
    end
  end

  // seen RAM ports
  always_comb begin
    seen_rd_en = lookup_valid_i || sweep_read_i;
    seen_rd_addr = sweep_read_i ? STREAM_ADDR_W'(sweep_read_stream_i)
                                : STREAM_ADDR_W'(lookup_stream_i);
    seen_wr_en = 1'b0;
    seen_wr_addr = STREAM_ADDR_W'(check_stream_i);
    seen_wr_data = check_wr_data;
    if (clear_i) begin
      seen_wr_en   = 1'b1;
      seen_wr_addr = STREAM_ADDR_W'(clear_stream_i);
      seen_wr_data = '0;
    end else if (sweep_valid_q) begin
      seen_wr_en   = 1'b1;
      seen_wr_addr = STREAM_ADDR_W'(sweep_stream_q);
      seen_wr_data = '0;
    end else if (check_valid_i) begin
      seen_wr_en = 1'b1;
    end
  end

  always_comb begin
    seen_merged = seen_rd_data;
    if (last_wr_valid_q && last_wr_addr_q == STREAM_ADDR_W'(forward_stream)) begin
      seen_merged = seen_merged | last_wr_data_q;
    end
    if (check_valid_i && STREAM_ADDR_W'(check_stream_i) == STREAM_ADDR_W'(forward_stream)) begin
      seen_merged = seen_merged | check_wr_data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_wr_valid_q <= 1'b0;
      last_wr_addr_q  <= '0;
      last_wr_data_q  <= '0;
    end else begin
      last_wr_valid_q <= check_valid_i;
      last_wr_addr_q  <= STREAM_ADDR_W'(check_stream_i);
      last_wr_data_q  <= check_wr_data;
    end
  end

  assign sweep_valid_o  = sweep_valid_q;
  assign sweep_result_o = sweep_result;

  `HG_INVARIANT(a_val_one_sweep_write, clk_i, rst_ni, !(sweep_valid_q && check_valid_i))

endmodule
