module hg_buffer_formal
  import hg_pkg::*;
#(
    parameter int unsigned CELLS   = 16,
    parameter int unsigned ENTRIES = 4
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic      [1:0]      offer_i,
    input logic      [1:0][1:0] offer_beats_i,
    input hg_class_e [1:0]      offer_class_i,
    input logic      [1:0]      release_go_i,
    input logic                 free_go_i,
    input logic                 drop_i,
    input logic      [1:0]      copies_i,
    input logic      [2:0]      inject_arm_i,
    input logic                 inject_double_i
);

  `include "hg_assert.svh"

  localparam int unsigned ACTIVE = 2;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned CELL_AW = $clog2(CELLS);

  typedef logic [ENTRY_W-1:0] entry_t;

  typedef struct packed {
    logic           valid;
    logic           drop;
    logic [1:0]     owed;
    hg_cell_t       head;
    hg_cell_t       tail;
    hg_cell_count_t cells;
    hg_port_t       port;
    hg_class_e      tclass;
    logic [3:0]     destinations;
  } frame_t;

  // device under test, ports 2 to 8 idle
  logic          [HG_PORTS-1:0]                 beat_valid;
  logic          [HG_PORTS-1:0]                 beat_ready;
  hg_beat_wr_t   [HG_PORTS-1:0]                 beat;
  logic          [HG_PORTS-1:0]                 chain_valid;
  hg_chain_t                                    chain;
  logic                                         free_valid;
  logic                                         free_ready;
  hg_free_t                                     free_request;
  logic          [HG_PORTS-1:0]                 release_valid;
  logic          [HG_PORTS-1:0]                 release_ready;
  hg_release_t   [HG_PORTS-1:0]                 release_request;
  hg_share_cfg_t [HG_PORTS-1:0][HG_CLASSES-1:0] share;
  logic                                         init_done;
  logic          [ HG_CELL_W:0]                 free_cells;
  logic          [ HG_CELL_W:0]                 lost_cells;

  always_comb begin
    for (int unsigned port = 0; port < HG_PORTS; port++) begin
      for (int unsigned tclass = 0; tclass < HG_CLASSES; tclass++) begin
        share[port][tclass].reserved  = (port == 0 && tclass == 0) ? 14'd2 : 14'd0;
        share[port][tclass].threshold = 14'(CELLS - 4);
      end
    end
  end

  hg_buffer_manager #(
      .CELLS(CELLS)
  ) u_buffer (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .init_done_o        (init_done),
      .share_i            (share),
      .beat_valid_i       (beat_valid),
      .beat_ready_o       (beat_ready),
      .beat_i             (beat),
      .chain_valid_o      (chain_valid),
      .chain_o            (chain),
      .desc_wr_valid_i    (1'b0),
      .desc_wr_handle_i   ('0),
      .desc_wr_i          ('0),
      .free_valid_i       (free_valid),
      .free_ready_o       (free_ready),
      .free_i             (free_request),
      .desc_rd_valid_i    ('0),
      .desc_rd_ready_o    (),
      .desc_rd_handle_i   ('0),
      .desc_rd_rsp_valid_o(),
      .desc_rd_rsp_o      (),
      .link_rd_valid_i    ('0),
      .link_rd_ready_o    (),
      .link_rd_cell_i     ('0),
      .link_rd_rsp_valid_o(),
      .link_rd_next_o     (),
      .link_rd_broken_o   (),
      .data_rd_valid_i    ('0),
      .data_rd_ready_o    (),
      .data_rd_addr_i     ('0),
      .data_rd_rsp_valid_o(),
      .data_rd_data_o     (),
      .data_rd_error_o    (),
      .release_valid_i    (release_valid),
      .release_ready_o    (release_ready),
      .release_i          (release_request),
      .ecc_valid_o        (),
      .ecc_event_o        (),
      .inject_arm_i       (inject_arm_i & 3'b110),
      .inject_double_i    (inject_double_i),
      .inject_done_o      (),
      .lost_valid_i       (1'b0),
      .lost_ready_o       (),
      .lost_i             ('0),
      .free_cells_o       (free_cells),
      .lost_cells_o       (lost_cells)
  );

  // frames of one or two cells, so that head and tail name every cell; the
  // class of each port is fixed for the run because chains return late
  logic      [ ACTIVE-1:0]      in_frame_q;
  logic      [ ACTIVE-1:0][1:0] left_q;
  logic      [ ACTIVE-1:0]      holding_q;
  hg_class_e [ ACTIVE-1:0]      class_q;
  logic      [        2:0]      awaiting_q;
  frame_t    [ENTRIES-1:0]      frame_q;
  logic      [  CELLS-1:0]      owned_q;

  logic      [ENTRIES-1:0]      open_entries;
  logic      [        2:0]      open_count;
  logic      [        2:0]      committed;
  logic      [ ACTIVE-1:0]      start_allowed;
  logic      [ ACTIVE-1:0]      eof_taken;

  always_comb begin
    open_count = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      open_entries[entry] = !frame_q[entry].valid;
      open_count += 3'(open_entries[entry]);
    end
    committed = 3'(in_frame_q[0] || holding_q[0]) + 3'(in_frame_q[1] || holding_q[1]) + awaiting_q;
    start_allowed[0] = open_count > committed;
    start_allowed[1] = open_count > committed
                     + 3'(offer_i[0] && !in_frame_q[0] && !holding_q[0] && start_allowed[0]);
  end

  always_comb begin
    beat_valid = '0;
    beat       = '0;
    for (int unsigned port = 0; port < ACTIVE; port++) begin
      if (in_frame_q[port] || holding_q[port]) begin
        beat_valid[port] = holding_q[port] || offer_i[port];
        beat[port].eof   = left_q[port] == 2'd0;
      end else begin
        beat_valid[port] = offer_i[port] && start_allowed[port];
        beat[port].eof   = offer_beats_i[port] == 2'd0;
      end
      beat[port].sof    = !in_frame_q[port];
      beat[port].tclass = class_q[port];
      eof_taken[port]   = beat_valid[port] && beat_ready[port] && beat[port].eof;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) class_q <= offer_class_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frame_q <= '0;
      left_q     <= '0;
      holding_q  <= '0;
      awaiting_q <= '0;
    end else begin
      for (int unsigned port = 0; port < ACTIVE; port++) begin
        if (beat_valid[port] && !holding_q[port] && !in_frame_q[port]) begin
          left_q[port] <= offer_beats_i[port];
        end
        holding_q[port] <= beat_valid[port] && !beat_ready[port];
        if (beat_valid[port] && beat_ready[port]) begin
          in_frame_q[port] <= !beat[port].eof;
          if (in_frame_q[port] || holding_q[port]) begin
            left_q[port] <= left_q[port] - 1'b1;
          end else begin
            left_q[port] <= offer_beats_i[port] - 1'b1;
          end
        end
      end
      awaiting_q <= awaiting_q + 3'(eof_taken[0]) + 3'(eof_taken[1]) - 3'(chain_valid[1:0] != '0);
    end
  end

  // admission: drop the frame or send it to one or both egress ports
  entry_t chain_entry;
  logic   chain_any;
  logic   chain_stored;

  always_comb begin
    chain_entry = '0;
    for (int unsigned entry = ENTRIES; entry >= 1; entry--) begin
      if (open_entries[entry-1]) chain_entry = entry_t'(entry - 1);
    end
  end

  assign chain_any    = chain_valid[1:0] != '0;
  assign chain_stored = chain_any && chain.cells != '0;

  // egress releases and admission frees, held until taken
  entry_t [ACTIVE-1:0] release_entry;
  logic   [ACTIVE-1:0] release_found;
  entry_t              free_entry;
  logic                free_found;
  logic   [ACTIVE-1:0] releasing_q;
  entry_t [ACTIVE-1:0] releasing_entry_q;
  logic                freeing_q;
  entry_t              freeing_entry_q;

  always_comb begin
    release_found = '0;
    release_entry = '0;
    free_found    = 1'b0;
    free_entry    = '0;
    for (int unsigned entry = ENTRIES; entry >= 1; entry--) begin
      for (int unsigned port = 0; port < ACTIVE; port++) begin
        if (frame_q[entry-1].valid && !frame_q[entry-1].drop && frame_q[entry-1].owed[port]) begin
          release_found[port] = 1'b1;
          release_entry[port] = entry_t'(entry - 1);
        end
      end
      if (frame_q[entry-1].valid && frame_q[entry-1].drop) begin
        free_found = 1'b1;
        free_entry = entry_t'(entry - 1);
      end
    end
  end

  entry_t [ACTIVE-1:0] release_pick;
  entry_t              free_pick;

  always_comb begin
    release_valid   = '0;
    release_request = '0;
    for (int unsigned port = 0; port < ACTIVE; port++) begin
      frame_t frame;
      release_pick[port] = releasing_q[port] ? releasing_entry_q[port] : release_entry[port];
      frame = frame_q[release_pick[port]];
      release_valid[port] = releasing_q[port] || (release_go_i[port] && release_found[port]);
      release_request[port].handle = frame.head;
      release_request[port].tail = frame.tail;
      release_request[port].cells = frame.cells;
      release_request[port].destinations = frame.destinations;
      release_request[port].in_port = frame.port;
      release_request[port].tclass = frame.tclass;
    end
    free_pick            = freeing_q ? freeing_entry_q : free_entry;
    free_valid           = freeing_q || (free_go_i && free_found);
    free_request.head    = frame_q[free_pick].head;
    free_request.tail    = frame_q[free_pick].tail;
    free_request.cells   = frame_q[free_pick].cells;
    free_request.in_port = frame_q[free_pick].port;
    free_request.tclass  = frame_q[free_pick].tclass;
  end

  // frame table and cell ownership
  logic [1:0] copy_mask;

  assign copy_mask = (copies_i == 2'b00) ? 2'b01 : copies_i;

  frame_t [ENTRIES-1:0] frame_d;
  logic   [  CELLS-1:0] owned_d;

  always_comb begin
    frame_d = frame_q;
    owned_d = owned_q;

    for (int unsigned port = 0; port < ACTIVE; port++) begin
      if (release_valid[port] && release_ready[port]) begin
        frame_d[release_pick[port]].owed[port] = 1'b0;
        if (frame_d[release_pick[port]].owed == '0) begin
          frame_d[release_pick[port]].valid = 1'b0;
          owned_d[frame_q[release_pick[port]].head[CELL_AW-1:0]] = 1'b0;
          owned_d[frame_q[release_pick[port]].tail[CELL_AW-1:0]] = 1'b0;
        end
      end
    end

    if (free_valid && free_ready) begin
      frame_d[free_pick].valid = 1'b0;
      owned_d[frame_q[free_pick].head[CELL_AW-1:0]] = 1'b0;
      owned_d[frame_q[free_pick].tail[CELL_AW-1:0]] = 1'b0;
    end

    if (chain_stored) begin
      frame_d[chain_entry].valid        = 1'b1;
      frame_d[chain_entry].drop         = drop_i || chain.denied;
      frame_d[chain_entry].owed         = copy_mask;
      frame_d[chain_entry].head         = chain.head;
      frame_d[chain_entry].tail         = chain.tail;
      frame_d[chain_entry].cells        = chain.cells;
      frame_d[chain_entry].port         = chain_valid[1] ? hg_port_t'(1) : hg_port_t'(0);
      frame_d[chain_entry].tclass       = chain_valid[1] ? class_q[1] : class_q[0];
      frame_d[chain_entry].destinations = 4'($countones(copy_mask));
      owned_d[chain.head[CELL_AW-1:0]]  = 1'b1;
      owned_d[chain.tail[CELL_AW-1:0]]  = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q           <= '0;
      owned_q           <= '0;
      releasing_q       <= '0;
      releasing_entry_q <= '0;
      freeing_q         <= 1'b0;
      freeing_entry_q   <= '0;
    end else begin
      for (int unsigned port = 0; port < ACTIVE; port++) begin
        releasing_q[port]       <= release_valid[port] && !release_ready[port];
        releasing_entry_q[port] <= release_pick[port];
      end
      freeing_q       <= free_valid && !free_ready;
      freeing_entry_q <= free_pick;
      frame_q         <= frame_d;
      owned_q         <= owned_d;
    end
  end

  // properties
  logic [4:0] owned_count;

  always_comb begin
    owned_count = '0;
    for (int unsigned index = 0; index < CELLS; index++) owned_count += 5'(owned_q[index]);
  end

  `HG_INVARIANT(
      a_chain_cells_unowned, clk_i, rst_ni,
      !chain_stored || (!owned_q[chain.head[CELL_AW-1:0]] && !owned_q[chain.tail[CELL_AW-1:0]]))
  `HG_INVARIANT(a_two_cells_distinct, clk_i, rst_ni,
                !chain_stored || chain.cells != 8'd2 || chain.head != chain.tail)
  `HG_INVARIANT(
      a_chain_shape, clk_i, rst_ni,
      !chain_stored || chain.cells <= 8'd2 && (chain.cells == 8'd2 || chain.head == chain.tail))
  `HG_INVARIANT(a_cells_in_range, clk_i, rst_ni,
                !chain_stored || (32'(chain.head) < CELLS && 32'(chain.tail) < CELLS))
  `HG_INVARIANT(a_free_and_owned_fit, clk_i, rst_ni,
                32'(free_cells) + 32'(lost_cells) + 32'(owned_count) <= CELLS)
  `HG_INVARIANT(a_entry_for_chain, clk_i, rst_ni, !chain_stored || open_count != '0)

`ifdef FORMAL
  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
    for (int unsigned port = 0; port < ACTIVE; port++) begin
      assume (offer_class_i[port] <= HG_TC_TT);
    end
  end

  // a splice onto a list and a pop of that list in adjacent cycles
  logic splice_q;
  logic [1:0] splice_list_q;

  // the last release of a two-destination frame, and its count completing
  logic [ACTIVE-1:0] last_release;

  always_comb begin
    for (int unsigned port = 0; port < ACTIVE; port++) begin
      last_release[port] = release_valid[port] && release_ready[port]
                        && frame_q[release_pick[port]].owed == (2'b01 << port);
    end
  end

  always_ff @(posedge clk_i) begin
    splice_q      <= u_buffer.u_free_lists.splice_wr_o;
    splice_list_q <= u_buffer.u_free_lists.splice_list;
    if (rst_ni) begin
      cover (last_release[1] && frame_q[release_pick[1]].destinations == 4'd2);
      cover (u_buffer.u_release.complete
             && u_buffer.u_release.stage2_q.request.destinations == 4'd2);
      cover (splice_q && u_buffer.u_free_lists.pop_fire
             && u_buffer.u_free_lists.pop_list == splice_list_q);
      cover (free_valid && free_ready && frame_q[free_pick].cells == 8'd2);
      cover (lost_cells != '0);
    end
  end
`endif

endmodule
