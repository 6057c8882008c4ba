module hg_ingress_lookup
  import hg_pkg::*;
  import hg_ingress_pkg::*;
#(
    parameter hg_port_t    PORT     = '0,
    parameter bit          IS_HOST  = 1'b0,
    parameter int unsigned FRAMES   = 8,
    parameter int unsigned REQUESTS = 2,
    parameter int unsigned LANES    = 2
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  hg_timebus_t timebus_i,
    input  hg_obs_t     rx_obs_i,
    input  logic        rx_active_i,
    output logic        observed_o,
    input  hg_epoch_t   epoch_i,

    input  logic           start_i,
    input  hg_stamp_t      stamp_i,
    input  hg_host_stamp_t host_stamp_i,
    output logic           lane_room_o,

    input  logic                request_i,
    input  hg_ingress_request_t request_data_i,
    output logic                request_room_o,

    output logic        arrival_valid_o,
    output hg_arrival_t arrival_o,
    output logic        bank_valid_o,
    output logic        bank_o,

    output logic           lookup_valid_o,
    input  logic           lookup_ready_i,
    output hg_lookup_req_t lookup_req_o
);

  `include "hg_assert.svh"

  localparam int unsigned REQUEST_COUNT_W = $clog2(REQUESTS + 1);

  typedef struct packed {
    logic running;
    logic active;
    logic pending;
    logic since_held;
    logic after_pending;
    logic before_since;
  } bank_terms_t;

  // Since is compared only while it is held. Outside a retire interval it
  // trails the cycle number of the time bus, which means nothing while the
  // position is invalid.
  function automatic logic choose_bank(bank_terms_t terms);
    if (terms.running && terms.pending && terms.after_pending) begin
      return !terms.active;
    end else if (terms.running && terms.since_held && terms.before_since) begin
      return !terms.active;
    end
    return terms.active;
  endfunction

  // arrival time of each frame, in start order
  logic        converted_valid;
  hg_arrival_t converted;
  logic        arrival_valid;
  hg_arrival_t arrival;

  hg_stamp_to_time #(
      .IS_HOST(IS_HOST)
  ) u_stamp (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .valid_i             (start_i),
      .stamp_i             (stamp_i),
      .obs_i               (rx_obs_i),
      .obs_active_i        (rx_active_i),
      .observed_o          (observed_o),
      .timebus_i           (timebus_i),
      .host_current_i      (host_stamp_i.current),
      .host_stepped_i      (host_stamp_i.stepped),
      .host_ns_i           (host_stamp_i.ns),
      .host_continuous_ns_i(host_stamp_i.continuous_ns),
      .valid_o             (converted_valid),
      .arrival_o           (converted)
  );

  // cycle position of each arrival, released in start order
  hg_arrival_cycle #(
      .LANES   (LANES),
      .ARRIVALS(REQUESTS)
  ) u_place (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cycle_len_ns_i (timebus_i.cycle_len_ns),
      .invalid_start_i(start_i && !timebus_i.cycle_valid),
      .lane_room_o    (lane_room_o),
      .valid_i        (converted_valid),
      .arrival_i      (converted),
      .valid_o        (arrival_valid),
      .arrival_o      (arrival)
  );

  // bank of the arrival cycle
  hg_cycle_num_t from_pending;
  hg_cycle_num_t from_since;
  logic          bank_valid_q;
  bank_terms_t   bank_terms_q;

  assign from_pending = arrival.cycle_num - epoch_i.pending_cycle;
  assign from_since   = arrival.cycle_num - epoch_i.since_cycle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_valid_q <= 1'b0;
    end else begin
      bank_valid_q <= arrival_valid;
    end
  end

  // the two differences fill a cycle, so the choice is made behind them
  always_ff @(posedge clk_i) begin
    if (arrival_valid) begin
      bank_terms_q.running       <= epoch_i.running;
      bank_terms_q.active        <= epoch_i.active;
      bank_terms_q.pending       <= epoch_i.pending;
      bank_terms_q.since_held    <= epoch_i.since_held;
      bank_terms_q.after_pending <= !from_pending[HG_CYCLE_NUM_W-1];
      bank_terms_q.before_since  <= from_since[HG_CYCLE_NUM_W-1];
    end
  end

  // lookup requests, each sent with the bank of its frame
  hg_ingress_request_t                       request_head;
  logic                                      requests_empty;
  logic                                      bank_choice;
  logic                                      bank_push;
  logic                                      lookup_banks_empty;
  logic                                      queued_bank;
  logic                                      lookup_bank;
  logic                                      lookup_taken;
  logic                [REQUEST_COUNT_W-1:0] requests_q;

  hg_ingress_fifo #(
      .WIDTH($bits(hg_ingress_request_t)),
      .DEPTH(REQUESTS)
  ) u_requests (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (request_i),
      .data_i (request_data_i),
      .pop_i  (lookup_taken),
      .data_o (request_head),
      .empty_o(requests_empty)
  );

  // A bank chosen while none waits goes out in the same cycle, which takes a
  // cycle off every lookup request entry's turn.
  assign bank_choice = choose_bank(bank_terms_q);
  assign bank_push   = bank_valid_q && !(lookup_banks_empty && lookup_taken);

  hg_ingress_fifo #(
      .WIDTH(1),
      .DEPTH(FRAMES)
  ) u_lookup_banks (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (bank_push),
      .data_i (bank_choice),
      .pop_i  (lookup_taken && !lookup_banks_empty),
      .data_o (queued_bank),
      .empty_o(lookup_banks_empty)
  );

  assign lookup_bank    = lookup_banks_empty ? bank_choice : queued_bank;
  assign lookup_valid_o = !requests_empty && (!lookup_banks_empty || bank_valid_q);
  assign lookup_taken   = lookup_valid_o && lookup_ready_i;

  always_comb begin
    lookup_req_o.port         = PORT;
    lookup_req_o.header       = request_head.header;
    lookup_req_o.header_bytes = request_head.header_bytes;
    lookup_req_o.default_vid  = request_head.default_vid;
    lookup_req_o.epoch        = lookup_bank;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      requests_q <= '0;
    end else begin
      requests_q <= requests_q + REQUEST_COUNT_W'(request_i) - REQUEST_COUNT_W'(lookup_taken);
    end
  end

  assign request_room_o  = 32'(requests_q) < REQUESTS;
  assign arrival_valid_o = arrival_valid;
  assign arrival_o       = arrival;
  assign bank_valid_o    = lookup_taken;
  assign bank_o          = lookup_bank;

  `HG_ASSERT(a_request_stable, clk_i, rst_ni,
             lookup_valid_o && !lookup_ready_i |=> lookup_valid_o && $stable(lookup_req_o))
  `HG_INVARIANT(a_requests_bounded, clk_i, rst_ni, 32'(requests_q) <= REQUESTS)

endmodule
