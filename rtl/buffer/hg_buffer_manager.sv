module hg_buffer_manager
  import hg_pkg::*;
#(
    parameter int unsigned CELLS = HG_CELLS
) (
    input  logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input  logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    output logic init_done_o,

    input hg_share_cfg_t [HG_PORTS-1:0][HG_CLASSES-1:0] share_i,

    input  logic        [HG_PORTS-1:0] beat_valid_i,
    output logic        [HG_PORTS-1:0] beat_ready_o,
    input  hg_beat_wr_t [HG_PORTS-1:0] beat_i,
    output logic        [HG_PORTS-1:0] chain_valid_o,
    output hg_chain_t                  chain_o,

    input  logic     desc_wr_valid_i,
    input  hg_cell_t desc_wr_handle_i,
    input  hg_desc_t desc_wr_i,
    input  logic     free_valid_i,
    output logic     free_ready_o,
    input  hg_free_t free_i,

    input  logic     [HG_PORTS-1:0] desc_rd_valid_i,
    output logic     [HG_PORTS-1:0] desc_rd_ready_o,
    input  hg_cell_t [HG_PORTS-1:0] desc_rd_handle_i,
    output logic     [HG_PORTS-1:0] desc_rd_rsp_valid_o,
    output hg_desc_t                desc_rd_rsp_o,

    input  logic     [HG_PORTS-1:0] link_rd_valid_i,
    output logic     [HG_PORTS-1:0] link_rd_ready_o,
    input  hg_cell_t [HG_PORTS-1:0] link_rd_cell_i,
    output logic     [HG_PORTS-1:0] link_rd_rsp_valid_o,
    output hg_cell_t                link_rd_next_o,
    output logic                    link_rd_broken_o,

    input  logic          [ HG_PORTS-1:0] data_rd_valid_i,
    output logic          [ HG_PORTS-1:0] data_rd_ready_o,
    input  hg_beat_addr_t [ HG_PORTS-1:0] data_rd_addr_i,
    output logic          [ HG_PORTS-1:0] data_rd_rsp_valid_o,
    output logic          [HG_BEAT_W-1:0] data_rd_data_o,
    output logic                          data_rd_error_o,

    input  logic        [HG_PORTS-1:0] release_valid_i,
    output logic        [HG_PORTS-1:0] release_ready_o,
    input  hg_release_t [HG_PORTS-1:0] release_i,

    output logic          [2:0] ecc_valid_o,
    output hg_ecc_event_t [2:0] ecc_event_o,
    input  logic          [2:0] inject_arm_i,
    input  logic                inject_double_i,
    output logic          [2:0] inject_done_o,

    input  logic            lost_valid_i,
    output logic            lost_ready_o,
    input  hg_lost_charge_t lost_i,

    output logic [HG_CELL_W:0] free_cells_o,
    output logic [HG_CELL_W:0] lost_cells_o
);

  `include "hg_assert.svh"

  localparam int unsigned LISTS = 4;
  localparam int unsigned LIST_W = 2;
  localparam int unsigned PREFETCH = 8;
  localparam int unsigned CELL_AW = $clog2(CELLS);
  localparam int unsigned BEAT_AW = CELL_AW + 1;

  // initialization sweep over every cell
  logic     init_active_q;
  logic     init_done_q;
  hg_cell_t init_cell_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_active_q <= 1'b1;
      init_done_q   <= 1'b0;
      init_cell_q   <= '0;
    end else if (init_active_q) begin
      init_cell_q <= init_cell_q + 1'b1;
      if (init_cell_q == hg_cell_t'(CELLS - 1)) begin
        init_active_q <= 1'b0;
        init_done_q   <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // write path and admission
  hg_port_t                       admit_lookup_port;
  hg_class_e                      admit_lookup_class;
  logic                           admit_request;
  hg_port_t                       admit_port;
  hg_class_e                      admit_class;
  logic                           admit_grant;
  logic      [$clog2(PREFETCH):0] alloc_count;
  hg_cell_t                       alloc_cell;
  logic                           alloc_take;
  logic                           alloc_link_wr;
  hg_cell_t                       alloc_link_cell;
  hg_cell_t                       alloc_link_next;
  logic                           data_wr;
  logic      [       BEAT_AW-1:0] data_wr_addr;
  logic      [ HG_ECC_BEAT_W-1:0] data_wr_word;
  logic                           splice_valid;
  logic                           splice_ready;
  hg_free_t                       splice;

  hg_buffer_write #(
      .CELLS   (CELLS),
      .PREFETCH(PREFETCH)
  ) u_write (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .init_done_i         (init_done_q),
      .beat_valid_i        (beat_valid_i),
      .beat_ready_o        (beat_ready_o),
      .beat_i              (beat_i),
      .chain_valid_o       (chain_valid_o),
      .chain_o             (chain_o),
      .admit_lookup_port_o (admit_lookup_port),
      .admit_lookup_class_o(admit_lookup_class),
      .admit_request_o     (admit_request),
      .admit_port_o        (admit_port),
      .admit_class_o       (admit_class),
      .admit_grant_i       (admit_grant),
      .alloc_count_i       (alloc_count),
      .free_cells_i        (free_cells_o),
      .alloc_cell_i        (alloc_cell),
      .alloc_take_o        (alloc_take),
      .link_wr_o           (alloc_link_wr),
      .link_wr_cell_o      (alloc_link_cell),
      .link_wr_next_o      (alloc_link_next),
      .data_wr_o           (data_wr),
      .data_wr_addr_o      (data_wr_addr),
      .data_wr_word_o      (data_wr_word),
      .inject_arm_i        (inject_arm_i[HG_RAM_DATA]),
      .inject_double_i     (inject_double_i),
      .inject_done_o       (inject_done_o[HG_RAM_DATA])
  );

  // charge of discarded queues, taken in a cycle with no splice waiting. The
  // choice does not wait for splice_ready, which would lengthen the path to
  // the admission's entry select.
  logic                          splice_taken;
  logic                          lost_held_q;
  hg_lost_charge_t               lost_q;
  logic                          lost_taken;
  logic                          return_valid;
  hg_port_t                      return_port;
  hg_class_e                     return_class;
  logic            [HG_CELL_W:0] return_cells;

  assign splice_taken = splice_valid && splice_ready;
  assign lost_taken   = lost_held_q && !splice_valid;
  assign lost_ready_o = !lost_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_held_q <= 1'b0;
      lost_q      <= '0;
    end else if (!lost_held_q) begin
      lost_held_q <= lost_valid_i;
      lost_q      <= lost_i;
    end else if (lost_taken) begin
      lost_held_q <= 1'b0;
    end
  end

  assign return_valid = splice_taken || lost_taken;
  assign return_port  = splice_valid ? splice.in_port : lost_q.in_port;
  assign return_class = splice_valid ? splice.tclass : lost_q.tclass;
  assign return_cells = splice_valid ? (HG_CELL_W + 1)'(splice.cells) : lost_q.cells;

  hg_buffer_admission #(
      .CELLS(CELLS)
  ) u_admission (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .share_i        (share_i),
      .lost_cells_i   (lost_cells_o),
      .lookup_port_i  (admit_lookup_port),
      .lookup_class_i (admit_lookup_class),
      .request_i      (admit_request),
      .request_port_i (admit_port),
      .request_class_i(admit_class),
      .grant_o        (admit_grant),
      .return_valid_i (return_valid),
      .return_lost_i  (lost_taken),
      .return_port_i  (return_port),
      .return_class_i (return_class),
      .return_cells_i (return_cells)
  );

  // free lists and cell links
  logic                   pop_rd_valid;
  logic                   pop_rd_ready;
  hg_cell_t               pop_rd_cell;
  logic     [ LIST_W-1:0] pop_rd_list;
  logic                   pop_rsp_valid;
  logic     [ LIST_W-1:0] pop_rsp_list;
  hg_cell_t               pop_rsp_cell;
  hg_cell_t               pop_rsp_next;
  logic                   pop_rsp_broken;
  logic                   splice_wr_free;
  logic                   splice_wr;
  hg_cell_t               splice_wr_cell;
  hg_cell_t               splice_wr_next;
  hg_cell_t               init_next;
  logic     [CELL_AW-1:0] init_wrapped;

  assign init_wrapped = init_cell_q[CELL_AW-1:0] + CELL_AW'(LISTS);
  assign init_next    = hg_cell_t'(init_wrapped);

  hg_free_lists #(
      .CELLS   (CELLS),
      .LISTS   (LISTS),
      .PREFETCH(PREFETCH)
  ) u_free_lists (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_i     (init_done_q),
      .pop_rd_valid_o  (pop_rd_valid),
      .pop_rd_ready_i  (pop_rd_ready),
      .pop_rd_cell_o   (pop_rd_cell),
      .pop_rd_list_o   (pop_rd_list),
      .pop_rsp_valid_i (pop_rsp_valid),
      .pop_rsp_list_i  (pop_rsp_list),
      .pop_rsp_cell_i  (pop_rsp_cell),
      .pop_rsp_next_i  (pop_rsp_next),
      .pop_rsp_broken_i(pop_rsp_broken),
      .splice_valid_i  (splice_valid),
      .splice_ready_o  (splice_ready),
      .splice_head_i   (splice.head),
      .splice_tail_i   (splice.tail),
      .splice_cells_i  (splice.cells),
      .link_wr_free_i  (splice_wr_free),
      .splice_wr_o     (splice_wr),
      .splice_wr_cell_o(splice_wr_cell),
      .splice_wr_next_o(splice_wr_next),
      .alloc_count_o   (alloc_count),
      .alloc_cell_o    (alloc_cell),
      .alloc_take_i    (alloc_take),
      .lost_add_i      (lost_taken ? lost_q.cells : '0),
      .free_cells_o    (free_cells_o),
      .lost_cells_o    (lost_cells_o)
  );

  hg_cell_links #(
      .CELLS (CELLS),
      .LIST_W(LIST_W)
  ) u_links (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .init_wr_i        (init_active_q),
      .init_cell_i      (init_cell_q),
      .init_next_i      (init_next),
      .alloc_wr_i       (alloc_link_wr),
      .alloc_cell_i     (alloc_link_cell),
      .alloc_next_i     (alloc_link_next),
      .splice_wr_free_o (splice_wr_free),
      .splice_wr_i      (splice_wr),
      .splice_cell_i    (splice_wr_cell),
      .splice_next_i    (splice_wr_next),
      .pop_rd_valid_i   (pop_rd_valid),
      .pop_rd_ready_o   (pop_rd_ready),
      .pop_rd_cell_i    (pop_rd_cell),
      .pop_rd_list_i    (pop_rd_list),
      .pop_rsp_valid_o  (pop_rsp_valid),
      .pop_rsp_list_o   (pop_rsp_list),
      .pop_rsp_cell_o   (pop_rsp_cell),
      .pop_rsp_next_o   (pop_rsp_next),
      .pop_rsp_broken_o (pop_rsp_broken),
      .walk_valid_i     (link_rd_valid_i),
      .walk_ready_o     (link_rd_ready_o),
      .walk_cell_i      (link_rd_cell_i),
      .walk_rsp_valid_o (link_rd_rsp_valid_o),
      .walk_rsp_next_o  (link_rd_next_o),
      .walk_rsp_broken_o(link_rd_broken_o),
      .ecc_valid_o      (ecc_valid_o[HG_RAM_LINK_B:HG_RAM_LINK_A]),
      .ecc_event_o      (ecc_event_o[HG_RAM_LINK_B:HG_RAM_LINK_A]),
      .inject_arm_i     (inject_arm_i[HG_RAM_LINK_B:HG_RAM_LINK_A]),
      .inject_double_i  (inject_double_i),
      .inject_done_o    (inject_done_o[HG_RAM_LINK_B:HG_RAM_LINK_A])
  );

  // cell data
  logic                     data_rd;
  logic [      BEAT_AW-1:0] data_rd_addr;
  logic [HG_ECC_BEAT_W-1:0] data_rd_word;

  hg_ram_1r1w #(
      .DEPTH(2 * CELLS),
      .WIDTH(HG_ECC_BEAT_W)
  ) u_data_ram (
      .clk_i    (clk_i),
      .wr_en_i  (data_wr),
      .wr_addr_i(data_wr_addr),
      .wr_data_i(data_wr_word),
      .rd_en_i  (data_rd),
      .rd_addr_i(data_rd_addr),
      .rd_data_o(data_rd_word)
  );

  hg_buffer_read #(
      .CELLS(CELLS)
  ) u_read (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .init_wr_i          (init_active_q),
      .init_cell_i        (init_cell_q),
      .desc_wr_valid_i    (desc_wr_valid_i),
      .desc_wr_handle_i   (desc_wr_handle_i),
      .desc_wr_i          (desc_wr_i),
      .desc_rd_valid_i    (desc_rd_valid_i & {HG_PORTS{init_done_q}}),
      .desc_rd_ready_o    (desc_rd_ready_o),
      .desc_rd_handle_i   (desc_rd_handle_i),
      .desc_rd_rsp_valid_o(desc_rd_rsp_valid_o),
      .desc_rd_rsp_o      (desc_rd_rsp_o),
      .data_rd_valid_i    (data_rd_valid_i & {HG_PORTS{init_done_q}}),
      .data_rd_ready_o    (data_rd_ready_o),
      .data_rd_addr_i     (data_rd_addr_i),
      .data_rd_rsp_valid_o(data_rd_rsp_valid_o),
      .data_rd_data_o     (data_rd_data_o),
      .data_rd_error_o    (data_rd_error_o),
      .ram_rd_o           (data_rd),
      .ram_rd_addr_o      (data_rd_addr),
      .ram_rd_word_i      (data_rd_word),
      .ecc_valid_o        (ecc_valid_o[HG_RAM_DATA]),
      .ecc_event_o        (ecc_event_o[HG_RAM_DATA])
  );

  // releases and drops
  hg_buffer_release #(
      .CELLS(CELLS)
  ) u_release (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_i    (init_done_q),
      .init_wr_i      (init_active_q),
      .init_cell_i    (init_cell_q),
      .release_valid_i(release_valid_i),
      .release_ready_o(release_ready_o),
      .release_i      (release_i),
      .free_valid_i   (free_valid_i),
      .free_ready_o   (free_ready_o),
      .free_i         (free_i),
      .splice_valid_o (splice_valid),
      .splice_ready_i (splice_ready),
      .splice_o       (splice)
  );

  // cells outside the free structures and not lost, for the conservation check
`ifndef SYNTHESIS
  logic [HG_CELL_W:0] cells_out_q;
  logic [HG_CELL_W:0] cells_out_allocated;
  logic [HG_CELL_W:0] cells_out_spliced;
  logic [HG_CELL_W:0] cells_out_lost;

  always_comb begin
    cells_out_allocated = cells_out_q + (HG_CELL_W + 1)'(alloc_take);
    cells_out_spliced   = '0;
    cells_out_lost      = '0;
    if (splice_taken) begin
      cells_out_spliced = ((HG_CELL_W + 1)'(splice.cells) < cells_out_allocated)
                        ? (HG_CELL_W + 1)'(splice.cells) : cells_out_allocated;
    end
    if (lost_taken) begin
      cells_out_lost = (lost_q.cells < cells_out_q) ? lost_q.cells : cells_out_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cells_out_q <= '0;
    end else begin
      cells_out_q <= cells_out_allocated - cells_out_spliced - cells_out_lost;
    end
  end

  `HG_INVARIANT(a_cell_conservation, clk_i, rst_ni,
                32'(free_cells_o) + 32'(lost_cells_o) + 32'(cells_out_q) == CELLS)
`endif

  `HG_ASSERT(a_lost_not_empty, clk_i, rst_ni, !lost_valid_i || lost_i.cells != '0)
  `HG_ASSERT(a_no_desc_write_during_init, clk_i, rst_ni, !(init_active_q && desc_wr_valid_i))
  `HG_ASSERT(a_cells_legal, clk_i, rst_ni,
             CELLS % LISTS == 0 && CELLS >= 2 * LISTS && (1 << CELL_AW) == CELLS)

endmodule
