module hg_buffer_write
  import hg_pkg::*;
#(
    parameter int unsigned CELLS = HG_CELLS,
    parameter int unsigned PREFETCH = 8,
    localparam int unsigned BEAT_AW = $clog2(2 * CELLS)
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic init_done_i,

    input  logic        [HG_PORTS-1:0] beat_valid_i,
    output logic        [HG_PORTS-1:0] beat_ready_o,
    input  hg_beat_wr_t [HG_PORTS-1:0] beat_i,
    output logic        [HG_PORTS-1:0] chain_valid_o,
    output hg_chain_t                  chain_o,

    output hg_port_t  admit_lookup_port_o,
    output hg_class_e admit_lookup_class_o,
    output logic      admit_request_o,
    output hg_port_t  admit_port_o,
    output hg_class_e admit_class_o,
    input  logic      admit_grant_i,

    input  logic     [$clog2(PREFETCH):0] alloc_count_i,
    input  logic     [       HG_CELL_W:0] free_cells_i,
    input  hg_cell_t                      alloc_cell_i,
    output logic                          alloc_take_o,

    output logic     link_wr_o,
    output hg_cell_t link_wr_cell_o,
    output hg_cell_t link_wr_next_o,

    output logic                     data_wr_o,
    output logic [      BEAT_AW-1:0] data_wr_addr_o,
    output logic [HG_ECC_BEAT_W-1:0] data_wr_word_o,

    input  logic inject_arm_i,
    input  logic inject_double_i,
    output logic inject_done_o
);

  `include "hg_assert.svh"

  localparam int unsigned CELL_AW = $clog2(CELLS);
  localparam int unsigned LANES = HG_BEAT_W / 64;
  localparam int unsigned LANE_CODE_W = HG_ECC_BEAT_W / LANES;

  typedef logic [$clog2(PREFETCH):0] fifo_count_t;

  typedef struct packed {
    logic                 valid;
    hg_port_t             port;
    logic                 sof;
    logic                 eof;
    hg_class_e            tclass;
    logic                 position;
    logic                 needs_cell;
    logic [HG_BEAT_W-1:0] data;
  } stage_t;

  // per port frame state
  logic           [HG_PORTS-1:0] half_q;
  logic           [HG_PORTS-1:0] denied_q;
  hg_class_e      [HG_PORTS-1:0] class_q;
  hg_cell_t       [HG_PORTS-1:0] head_q;
  hg_cell_t       [HG_PORTS-1:0] tail_q;
  hg_cell_count_t [HG_PORTS-1:0] cells_q;

  // accepted beats pass an admission lookup stage, then the store stage
  stage_t                        lookup_q;
  stage_t                        store_q;

  // acceptance is decided a cycle ahead so that beat_ready_o comes from a
  // flop. A port that transfers in a cycle is not offered the next one,
  // because its next beat is not known yet, while any other waiting port must
  // still hold its beat. A beat that may start a cell waits until the prefetch
  // FIFO holds a cell beyond those the offered and staged beats may still
  // take. With no free cell anywhere it goes ahead and is denied, so that a
  // frame under exhaustion still reaches its end and frees its cells.
  logic           [HG_PORTS-1:0] needs_cell;
  logic           [HG_PORTS-1:0] eligible;
  fifo_count_t                   cells_in_flight;
  logic                          cell_available;
  logic           [HG_PORTS-1:0] grant;
  hg_port_t                      grant_port;
  logic                          grant_any;
  logic           [HG_PORTS-1:0] offer_q;
  logic                          offer_any_q;
  hg_port_t                      offer_port_q;
  logic                          offer_needs_cell_q;

  assign cells_in_flight = fifo_count_t'(offer_any_q && offer_needs_cell_q)
                         + fifo_count_t'(lookup_q.valid && lookup_q.needs_cell)
                         + fifo_count_t'(store_q.valid && store_q.needs_cell);
  assign cell_available = alloc_count_i > cells_in_flight || free_cells_i == '0;

  always_comb begin
    for (int unsigned port = 0; port < HG_PORTS; port++) begin
      needs_cell[port] = beat_i[port].sof || !half_q[port];
      eligible[port] = init_done_i && beat_valid_i[port] && !offer_q[port]
                    && (!needs_cell[port] || cell_available);
    end
  end

  hg_buffer_arbiter #(
      .REQUESTS(HG_PORTS)
  ) u_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (eligible),
      .grant_o      (grant),
      .grant_index_o(grant_port),
      .grant_any_o  (grant_any)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_q            <= '0;
      offer_any_q        <= 1'b0;
      offer_port_q       <= '0;
      offer_needs_cell_q <= 1'b0;
    end else begin
      offer_q            <= grant;
      offer_any_q        <= grant_any;
      offer_port_q       <= grant_port;
      offer_needs_cell_q <= needs_cell[grant_port];
    end
  end

  assign beat_ready_o = offer_q;

  hg_beat_wr_t beat;
  logic        accept;
  logic        position;

  assign beat     = beat_i[offer_port_q];
  assign accept   = offer_any_q && beat_valid_i[offer_port_q];
  assign position = !beat.sof && half_q[offer_port_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_q   <= '0;
      class_q  <= '{default: HG_TC_BE0};
      lookup_q <= '0;
      store_q  <= '0;
    end else begin
      lookup_q.valid <= accept;
      if (accept) begin
        half_q[offer_port_q] <= !position && !beat.eof;
        if (beat.sof) class_q[offer_port_q] <= beat.tclass;
        lookup_q.port       <= offer_port_q;
        lookup_q.sof        <= beat.sof;
        lookup_q.eof        <= beat.eof;
        lookup_q.tclass     <= beat.sof ? beat.tclass : class_q[offer_port_q];
        lookup_q.position   <= position;
        lookup_q.needs_cell <= offer_needs_cell_q;
        lookup_q.data       <= beat.data;
      end
      store_q <= lookup_q;
    end
  end

  assign admit_lookup_port_o  = lookup_q.port;
  assign admit_lookup_class_o = lookup_q.tclass;

  // cell grant and frame bookkeeping. A denial is known only here, after
  // later beats of the frame may have been accepted, so acceptance treats
  // every first beat of a cell as needing one and the denied frame's beats
  // are kept from requesting here.
  logic      frame_denied;
  logic      take;
  logic      denied_now;
  logic      store;
  hg_cell_t  store_cell;
  hg_chain_t chain_now;

  assign frame_denied = !store_q.sof && denied_q[store_q.port];
  assign admit_request_o = store_q.valid && store_q.needs_cell && !frame_denied
                        && alloc_count_i != '0;
  assign admit_port_o = store_q.port;
  assign admit_class_o = store_q.tclass;
  assign take = admit_request_o && admit_grant_i;
  assign denied_now = store_q.valid && store_q.needs_cell && !take;
  assign alloc_take_o = take;

  assign store = take || (store_q.valid && !store_q.needs_cell && !denied_q[store_q.port]);
  assign store_cell = take ? alloc_cell_i : tail_q[store_q.port];

  always_comb begin
    chain_now.head = store_q.sof ? alloc_cell_i : head_q[store_q.port];
    chain_now.tail = take ? alloc_cell_i : tail_q[store_q.port];
    chain_now.cells  = store_q.sof ? hg_cell_count_t'(take)
                                   : cells_q[store_q.port] + hg_cell_count_t'(take);
    chain_now.denied = denied_now || frame_denied;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      denied_q <= '0;
      head_q   <= '0;
      tail_q   <= '0;
      cells_q  <= '0;
    end else if (store_q.valid && store_q.needs_cell) begin
      denied_q[store_q.port] <= chain_now.denied;
      head_q[store_q.port]   <= chain_now.head;
      tail_q[store_q.port]   <= chain_now.tail;
      cells_q[store_q.port]  <= chain_now.cells;
    end
  end

  // link from the previous cell, written one cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_wr_o      <= 1'b0;
      link_wr_cell_o <= '0;
      link_wr_next_o <= '0;
    end else begin
      link_wr_o      <= take && !store_q.sof;
      link_wr_cell_o <= tail_q[store_q.port];
      link_wr_next_o <= alloc_cell_i;
    end
  end

  // chain, returned after its last link and data writes are in the RAMs
  logic      chain_valid_q;
  hg_port_t  chain_port_q;
  hg_chain_t chain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_valid_q <= 1'b0;
      chain_port_q  <= '0;
      chain_q       <= '0;
      chain_valid_o <= '0;
      chain_o       <= '0;
    end else begin
      chain_valid_q <= store_q.valid && store_q.eof;
      chain_port_q  <= store_q.port;
      chain_q       <= chain_now;
      chain_valid_o <= '0;
      if (chain_valid_q) chain_valid_o[chain_port_q] <= 1'b1;
      chain_o <= chain_q;
    end
  end

  // data word with SECDED per 64-bit lane, written one cycle later because
  // the write address and enable fan out to every macro of the data RAM
  logic [HG_ECC_BEAT_W-1:0] word;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    hg_secded_enc #(
        .DATA_W(64)
    ) u_encoder (
        .data_i(store_q.data[64*lane+:64]),
        .code_o(word[LANE_CODE_W*lane+:LANE_CODE_W])
    );
  end

  logic inject_armed_q;
  logic inject_double_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_armed_q  <= 1'b0;
      inject_double_q <= 1'b0;
      inject_done_o   <= 1'b0;
    end else begin
      inject_done_o <= store && inject_armed_q;
      if (inject_arm_i) begin
        inject_armed_q  <= 1'b1;
        inject_double_q <= inject_double_i;
      end else if (store && inject_armed_q) begin
        inject_armed_q <= 1'b0;
      end
    end
  end

  logic [HG_ECC_BEAT_W-1:0] stored_word;

  always_comb begin
    stored_word = word;
    if (inject_armed_q) begin
      stored_word[0] = ~word[0];
      if (inject_double_q) stored_word[1] = ~word[1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_wr_o      <= 1'b0;
      data_wr_addr_o <= '0;
      data_wr_word_o <= '0;
    end else begin
      data_wr_o      <= store;
      data_wr_addr_o <= {store_cell[CELL_AW-1:0], store_q.position};
      data_wr_word_o <= stored_word;
    end
  end

  // framing seen at acceptance
  logic [HG_PORTS-1:0] in_frame_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frame_q <= '0;
    end else if (accept) begin
      in_frame_q[offer_port_q] <= !beat.eof;
    end
  end

  for (genvar port = 0; port < HG_PORTS; port++) begin : g_check
    `HG_ASSERT_NEXT(a_beat_held, clk_i, rst_ni, beat_valid_i[port] && !beat_ready_o[port],
                    beat_valid_i[port])
    `HG_ASSERT(
        a_sof_starts_frame, clk_i, rst_ni,
        !(beat_valid_i[port] && beat_ready_o[port]) || (beat_i[port].sof != in_frame_q[port]))
  end

  `HG_ASSERT(a_offer_has_beat, clk_i, rst_ni, !offer_any_q || beat_valid_i[offer_port_q])
  `HG_INVARIANT(a_take_has_cell, clk_i, rst_ni, !take || alloc_count_i != '0)
  `HG_ASSERT(a_chain_bounded, clk_i, rst_ni,
             !store_q.valid || cells_q[store_q.port] <= hg_cell_count_t'(HG_MAX_FRAME_CELLS))

endmodule
