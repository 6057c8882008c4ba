module hg_scrubber
  import hg_pkg::*;
#(
    parameter int unsigned STREAMS = HG_STREAMS
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic init_done_i,

    // only the active bank is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input hg_epoch_t epoch_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic           read_req_o,
    input  logic           read_gnt_i,
    output hg_stream_rd_t  read_o,
    input  logic           read_rsp_valid_i,
    // the record's RC, PCP and window fields are of no concern here
    /* verilator lint_off UNUSEDSIGNAL */
    input  hg_stream_rec_t read_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic       [HG_MAC_PORTS-1:0] scrub_valid_o,
    input  logic       [HG_MAC_PORTS-1:0] scrub_ready_i,
    output hg_stream_t                    scrub_stream_o
);

  `include "hg_assert.svh"

  localparam int unsigned DEPTH = 4;
  localparam int unsigned PTR_W = $clog2(DEPTH);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [PTR_W:0] fill_t;

  typedef struct packed {
    hg_stream_t              stream;
    logic                    bank;
    logic [HG_MAC_PORTS-1:0] ports;
  } record_t;

  // Records are read in stream order into a small queue, each slot taken at
  // the grant and filled by its response, so reads overlap the scrubs.
  record_t                       queue_q       [DEPTH];
  ptr_t                          grant_ptr_q;
  ptr_t                          fill_ptr_q;
  ptr_t                          head_ptr_q;
  fill_t                         taken_q;
  fill_t                         filled_q;
  hg_stream_t                    next_stream_q;
  logic                          grant;
  logic                          fill;
  logic                          pop;

  logic       [HG_MAC_PORTS-1:0] remaining_q;
  logic       [HG_MAC_PORTS-1:0] remaining;
  logic                          head_valid;
  logic                          head_current;
  record_t                       head;

  assign read_req_o     = init_done_i && taken_q != fill_t'(DEPTH);
  assign read_o         = '{bank: epoch_i.active, stream: next_stream_q};
  assign grant          = read_req_o && read_gnt_i;
  assign fill           = read_rsp_valid_i;

  // a record read from the bank that is no longer active is passed over
  assign head           = queue_q[head_ptr_q];
  assign head_valid     = filled_q != '0;
  assign head_current   = head.bank == epoch_i.active;
  assign remaining      = head_current ? remaining_q & head.ports : '0;
  assign scrub_valid_o  = head_valid ? remaining : '0;
  assign scrub_stream_o = head.stream;
  assign pop            = head_valid && (remaining & ~scrub_ready_i) == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_ptr_q   <= '0;
      fill_ptr_q    <= '0;
      head_ptr_q    <= '0;
      taken_q       <= '0;
      filled_q      <= '0;
      next_stream_q <= '0;
      remaining_q   <= '1;
    end else begin
      taken_q  <= taken_q + fill_t'(grant) - fill_t'(pop);
      filled_q <= filled_q + fill_t'(fill) - fill_t'(pop);
      if (grant) begin
        grant_ptr_q   <= grant_ptr_q + 1'b1;
        next_stream_q <= (32'(next_stream_q) == STREAMS - 1) ? '0 : next_stream_q + 1'b1;
      end
      if (fill) fill_ptr_q <= fill_ptr_q + 1'b1;

      // ports of the head record still to be scrubbed
      if (pop) begin
        head_ptr_q  <= head_ptr_q + 1'b1;
        remaining_q <= '1;
      end else if (head_valid) begin
        remaining_q <= remaining_q & ~(scrub_valid_o & scrub_ready_i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant) begin
      queue_q[grant_ptr_q].stream <= next_stream_q;
      queue_q[grant_ptr_q].bank   <= epoch_i.active;
    end
    // every port whose mask no longer holds the stream as TT
    if (fill) begin
      queue_q[fill_ptr_q].ports <= (read_rsp_i.valid && read_rsp_i.tclass == HG_TC_TT)
                                 ? ~read_rsp_i.port_mask[HG_MAC_PORTS-1:0] : '1;
    end
  end

  `HG_INVARIANT(a_response_expected, clk_i, rst_ni, !fill || taken_q != filled_q)
  `HG_INVARIANT(a_filled_within_taken, clk_i, rst_ni, filled_q <= taken_q)
  `HG_INVARIANT(a_stream_range, clk_i, rst_ni, 32'(next_stream_q) < STREAMS)
  `HG_ASSERT(
      a_scrub_held, clk_i, rst_ni,
      scrub_valid_o != '0 && (scrub_valid_o & ~scrub_ready_i) != '0 && head_current |=> (scrub_valid_o & $past
      (scrub_valid_o & ~scrub_ready_i)) == $past(scrub_valid_o & ~scrub_ready_i) || !head_current)

endmodule
