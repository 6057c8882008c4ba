module hg_buffer_admission
  import hg_pkg::*;
#(
    parameter int unsigned CELLS = HG_CELLS
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input hg_share_cfg_t [HG_PORTS-1:0][HG_CLASSES-1:0] share_i,
    input logic          [ HG_CELL_W:0]                 lost_cells_i,

    input hg_port_t  lookup_port_i,
    input hg_class_e lookup_class_i,

    input  logic      request_i,
    input  hg_port_t  request_port_i,
    input  hg_class_e request_class_i,
    output logic      grant_o,

    input logic                    return_valid_i,
    input logic                    return_lost_i,
    input hg_port_t                return_port_i,
    input hg_class_e               return_class_i,
    input logic      [HG_CELL_W:0] return_cells_i
);

  `include "hg_assert.svh"

  localparam int unsigned COUNT_W = HG_CELL_W + 1;
  localparam int unsigned SUM_W = COUNT_W + 8;
  localparam int unsigned ENTRIES = HG_PORTS * HG_CLASSES;
  localparam int unsigned GROUPS = (ENTRIES + 2) / 3;
  localparam int unsigned PORT_GROUPS = (GROUPS + 2) / 3;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [SUM_W-1:0] sum_t;

  // cells charged to the reserved share and to the shared pool, kept apart so
  // that a change of configuration never makes a return go negative
  count_t [   HG_PORTS-1:0][HG_CLASSES-1:0] reserved_used_q;
  count_t [   HG_PORTS-1:0][HG_CLASSES-1:0] shared_used_q;
  count_t                                   shared_total_q;
  count_t                                   shared_size_q;

  // reservation total, a registered tree of three-input adds
  sum_t   [     GROUPS-1:0]                 group_sum_q;
  sum_t   [PORT_GROUPS-1:0]                 port_group_sum_q;
  sum_t                                     reserved_total_q;

  sum_t   [     GROUPS-1:0]                 group_sum_d;
  sum_t   [PORT_GROUPS-1:0]                 port_group_sum_d;
  sum_t                                     reserved_total_d;

  always_comb begin
    for (int unsigned group = 0; group < GROUPS; group++) begin
      group_sum_d[group] = '0;
      for (int unsigned member = 0; member < 3; member++) begin
        if (group * 3 + member < ENTRIES) begin
          group_sum_d[group] += sum_t'(share_i[(group*3+member)/HG_CLASSES][(group*3+member)%HG_CLASSES].reserved);
        end
      end
    end

    for (int unsigned port_group = 0; port_group < PORT_GROUPS; port_group++) begin
      port_group_sum_d[port_group] = '0;
      for (int unsigned member = 0; member < 3; member++) begin
        if (port_group * 3 + member < GROUPS) begin
          port_group_sum_d[port_group] += group_sum_q[port_group*3+member];
        end
      end
    end

    reserved_total_d = '0;
    for (int unsigned port_group = 0; port_group < PORT_GROUPS; port_group++) begin
      reserved_total_d += port_group_sum_q[port_group];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_sum_q      <= '0;
      port_group_sum_q <= '0;
      reserved_total_q <= '0;
      shared_size_q    <= '0;
    end else begin
      group_sum_q      <= group_sum_d;
      port_group_sum_q <= port_group_sum_d;
      reserved_total_q <= reserved_total_d;
      if (sum_t'(CELLS) > reserved_total_q + sum_t'(lost_cells_i)) begin
        shared_size_q <= count_t'(sum_t'(CELLS) - reserved_total_q - sum_t'(lost_cells_i));
      end else begin
        shared_size_q <= '0;
      end
    end
  end

  // The compares are made a cycle ahead, once as the counters stand and once
  // with one more cell, because the request in progress may charge the same
  // entry before the next one is decided. Every entry keeps both results in
  // flops beside its counters, and the lookup only selects the entry's flags,
  // so no share or count passes the 81-way select. The flags see a share
  // write one cycle late and a return two cycles later than a direct compare
  // would, which keeps the return's subtraction out of the flag path.
  logic [HG_PORTS-1:0][HG_CLASSES-1:0][1:0] entry_reserved_below_q;
  logic [HG_PORTS-1:0][HG_CLASSES-1:0][1:0] entry_shared_below_q;
  logic                                     lookup_same_entry;

  assign lookup_same_entry = lookup_port_i == request_port_i && lookup_class_i == request_class_i;

  logic [1:0] reserved_below_q;
  logic [1:0] shared_below_q;
  logic [1:0] pool_below_q;
  logic       same_entry_q;
  logic       charged_reserved_q;
  logic       charged_shared_q;
  logic       charge_reserved;
  logic       charge_shared;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_below_q   <= '0;
      shared_below_q     <= '0;
      pool_below_q       <= '0;
      same_entry_q       <= 1'b0;
      charged_reserved_q <= 1'b0;
      charged_shared_q   <= 1'b0;
    end else begin
      reserved_below_q   <= entry_reserved_below_q[lookup_port_i][lookup_class_i];
      shared_below_q     <= entry_shared_below_q[lookup_port_i][lookup_class_i];
      pool_below_q[0]    <= shared_total_q < shared_size_q;
      pool_below_q[1]    <= shared_total_q + 1'b1 < shared_size_q;
      same_entry_q       <= lookup_same_entry;
      charged_reserved_q <= charge_reserved;
      charged_shared_q   <= charge_shared;
    end
  end

  // grant
  logic reserved_ok;
  logic shared_ok;
  logic reserved_again;
  logic shared_again;

  assign reserved_again = same_entry_q && charged_reserved_q;
  assign shared_again = same_entry_q && charged_shared_q;
  assign reserved_ok = reserved_below_q[reserved_again];
  assign shared_ok = shared_below_q[shared_again] && pool_below_q[charged_shared_q];

  assign grant_o = request_i && (reserved_ok || shared_ok);
  assign charge_reserved = request_i && reserved_ok;
  assign charge_shared = request_i && !reserved_ok && shared_ok;

  // returns are taken from the shared charge first. A return is applied two
  // cycles after it arrives: the entry's shared count is selected on arrival,
  // corrected a cycle later for the charges and returns that land in between,
  // and the split is registered before it reaches the counters. This keeps
  // the 81-way select and the split arithmetic away from the counter bits.
  logic      return_q;
  hg_port_t  return_port_q;
  hg_class_e return_class_q;
  count_t    return_cells_q;
  count_t    return_selected_q;
  logic      return_charged_q;
  logic      return_repeated_q;
  count_t    return_earlier_q;
  logic      return_charged_now;
  count_t    return_shared_used;

  logic      apply_q;
  hg_port_t  apply_port_q;
  hg_class_e apply_class_q;
  count_t    apply_from_shared_q;
  count_t    apply_from_reserved_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      return_q          <= 1'b0;
      return_port_q     <= '0;
      return_class_q    <= HG_TC_BE0;
      return_cells_q    <= '0;
      return_selected_q <= '0;
      return_charged_q  <= 1'b0;
      return_repeated_q <= 1'b0;
      return_earlier_q  <= '0;
    end else begin
      return_q <= return_valid_i;
      return_port_q <= return_port_i;
      return_class_q <= return_class_i;
      return_cells_q <= count_t'(return_cells_i);
      return_selected_q <= shared_used_q[return_port_i][return_class_i];
      return_charged_q  <= charge_shared && request_port_i == return_port_i
                        && request_class_i == return_class_i;
      return_repeated_q <= return_q && return_port_q == return_port_i
                        && return_class_q == return_class_i;
      if (apply_q && apply_port_q == return_port_i && apply_class_q == return_class_i) begin
        return_earlier_q <= apply_from_shared_q;
      end else begin
        return_earlier_q <= '0;
      end
    end
  end

  // split, once as the count stands and once with the charge of this cycle
  count_t [1:0] split_shared;
  count_t [1:0] split_reserved;

  assign return_shared_used = return_selected_q + count_t'(return_charged_q) - return_earlier_q
                            - (return_repeated_q ? apply_from_shared_q : count_t'(0));
  assign return_charged_now = charge_shared && request_port_i == return_port_q
                           && request_class_i == return_class_q;

  always_comb begin
    for (int unsigned variant = 0; variant < 2; variant++) begin
      count_t available;
      available = return_shared_used + count_t'(variant);
      split_shared[variant] = (return_cells_q < available) ? return_cells_q : available;
      split_reserved[variant] = return_cells_q - split_shared[variant];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apply_q               <= 1'b0;
      apply_port_q          <= '0;
      apply_class_q         <= HG_TC_BE0;
      apply_from_shared_q   <= '0;
      apply_from_reserved_q <= '0;
    end else begin
      apply_q               <= return_q;
      apply_port_q          <= return_port_q;
      apply_class_q         <= return_class_q;
      apply_from_shared_q   <= split_shared[return_charged_now];
      apply_from_reserved_q <= split_reserved[return_charged_now];
    end
  end

  // checks of the split. Once a lost charge has come back, a frame may have
  // been counted twice, and any later return may exceed the reserved charge.
  logic lost_returned_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_returned_q <= 1'b0;
    end else if (return_valid_i && return_lost_i) begin
      lost_returned_q <= 1'b1;
    end
  end

  logic   apply_same_entry;
  count_t return_entry_shared;
  count_t apply_shared_used;
  count_t apply_reserved_used;

  assign apply_shared_used = shared_used_q[apply_port_q][apply_class_q];
  assign apply_reserved_used = reserved_used_q[apply_port_q][apply_class_q];
  assign apply_same_entry = apply_q && apply_port_q == return_port_q
                         && apply_class_q == return_class_q;
  assign return_entry_shared = shared_used_q[return_port_q][return_class_q]
                             - (apply_same_entry ? apply_from_shared_q : count_t'(0));

  `HG_INVARIANT(a_return_selection, clk_i, rst_ni,
                !return_q || return_shared_used == return_entry_shared)
  `HG_INVARIANT(a_apply_shared_covered, clk_i, rst_ni,
                !apply_q || apply_from_shared_q <= apply_shared_used)
  `HG_INVARIANT(a_apply_reserved_covered, clk_i, rst_ni,
                !apply_q || lost_returned_q || apply_from_reserved_q <= apply_reserved_used)

  // counters and entry flags. The return is taken off first, from registers
  // only, so the late request select just picks the count and the flags with
  // or without one more cell. The reserved count stops at zero because a
  // frame discarded in two queues returns its lost charge twice. The flags
  // are taken from the count before the return, so they may refuse for one
  // cycle what the count after it would grant.
  count_t [HG_PORTS-1:0][HG_CLASSES-1:0]      reserved_used_d;
  count_t [HG_PORTS-1:0][HG_CLASSES-1:0]      shared_used_d;
  logic   [HG_PORTS-1:0][HG_CLASSES-1:0][1:0] entry_reserved_below_d;
  logic   [HG_PORTS-1:0][HG_CLASSES-1:0][1:0] entry_shared_below_d;

  always_comb begin
    for (int unsigned port = 0; port < HG_PORTS; port++) begin
      for (int unsigned tclass = 0; tclass < HG_CLASSES; tclass++) begin
        logic               requested;
        logic               returned;
        logic   [COUNT_W:0] reserved_difference;
        count_t             reserved_left;
        count_t             shared_left;
        logic   [COUNT_W:0] reserved_margin;
        logic   [COUNT_W:0] shared_margin;
        logic   [      2:0] reserved_room;
        logic   [      2:0] shared_room;
        requested = request_port_i == hg_port_t'(port) && request_class_i == hg_class_e'(tclass);
        returned  = apply_q && apply_port_q == hg_port_t'(port)
                 && apply_class_q == hg_class_e'(tclass);
        reserved_difference = {1'b0, reserved_used_q[port][tclass]} - {1'b0, apply_from_reserved_q};
        reserved_left = !returned ? reserved_used_q[port][tclass]
                      : reserved_difference[COUNT_W] ? '0 : reserved_difference[COUNT_W-1:0];
        shared_left = returned ? shared_used_q[port][tclass] - apply_from_shared_q
                               : shared_used_q[port][tclass];
        reserved_used_d[port][tclass] = (requested && charge_reserved) ? reserved_left + 1'b1
                                                                       : reserved_left;
        shared_used_d[port][tclass] = (requested && charge_shared) ? shared_left + 1'b1
                                                                   : shared_left;

        // room for more than 0, 1 and 2 cells, the margin being signed
        reserved_margin = {1'b0, count_t'(share_i[port][tclass].reserved)}
                        - {1'b0, reserved_used_q[port][tclass]};
        shared_margin = {1'b0, count_t'(share_i[port][tclass].threshold)}
                      - {1'b0, shared_used_q[port][tclass]};
        for (int unsigned cells = 0; cells < 3; cells++) begin
          reserved_room[cells] = !reserved_margin[COUNT_W]
                              && reserved_margin[COUNT_W-1:0] > count_t'(cells);
          shared_room[cells] = !shared_margin[COUNT_W] && shared_margin[COUNT_W-1:0] > count_t'(cells);
        end
        entry_reserved_below_d[port][tclass] = (requested && charge_reserved) ? reserved_room[2:1]
                                                                              : reserved_room[1:0];
        entry_shared_below_d[port][tclass] = (requested && charge_shared) ? shared_room[2:1]
                                                                          : shared_room[1:0];
      end
    end
  end

  count_t shared_total_left;

  assign shared_total_left = shared_total_q - (apply_q ? apply_from_shared_q : count_t'(0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_used_q        <= '0;
      shared_used_q          <= '0;
      shared_total_q         <= '0;
      entry_reserved_below_q <= '0;
      entry_shared_below_q   <= '0;
    end else begin
      reserved_used_q        <= reserved_used_d;
      shared_used_q          <= shared_used_d;
      shared_total_q         <= charge_shared ? shared_total_left + 1'b1 : shared_total_left;
      entry_reserved_below_q <= entry_reserved_below_d;
      entry_shared_below_q   <= entry_shared_below_d;
    end
  end

  // The flags are checked against a direct compare with the share of the
  // previous cycle. They agree except at the entry of the last cycle's
  // return, where they may only refuse more, and hold their reset value for
  // the first cycle.
`ifndef SYNTHESIS
  hg_share_cfg_t [HG_PORTS-1:0][HG_CLASSES-1:0] share_last_q;
  logic                                         flags_valid_q;
  logic                                         applied_q;
  hg_port_t                                     applied_port_q;
  hg_class_e                                    applied_class_q;
  logic                                         flags_match;

  always_ff @(posedge clk_i) begin
    share_last_q    <= share_i;
    applied_q       <= apply_q;
    applied_port_q  <= apply_port_q;
    applied_class_q <= apply_class_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_valid_q <= 1'b0;
    end else begin
      flags_valid_q <= 1'b1;
    end
  end

  always_comb begin
    flags_match = 1'b1;
    for (int unsigned port = 0; port < HG_PORTS; port++) begin
      for (int unsigned tclass = 0; tclass < HG_CLASSES; tclass++) begin
        logic returned;
        returned = applied_q && applied_port_q == hg_port_t'(port)
                && applied_class_q == hg_class_e'(tclass);
        for (int unsigned cells = 0; cells < 2; cells++) begin
          logic reserved_below;
          logic shared_below;
          reserved_below = 32'(reserved_used_q[port][tclass]) + cells
                         < 32'(share_last_q[port][tclass].reserved);
          shared_below = 32'(shared_used_q[port][tclass]) + cells
                       < 32'(share_last_q[port][tclass].threshold);
          if (returned ? (entry_reserved_below_q[port][tclass][cells] && !reserved_below)
                      || (entry_shared_below_q[port][tclass][cells] && !shared_below)
                       : entry_reserved_below_q[port][tclass][cells] != reserved_below
                      || entry_shared_below_q[port][tclass][cells] != shared_below)
            flags_match = 1'b0;
        end
      end
    end
  end

  `HG_INVARIANT(a_entry_flags, clk_i, rst_ni, !flags_valid_q || flags_match)
`endif

  `HG_ASSERT(a_request_class_legal, clk_i, rst_ni,
             !request_i || (request_class_i <= HG_TC_TT && 32'(request_port_i) < HG_PORTS))
  `HG_ASSERT(a_shared_total_bounded, clk_i, rst_ni, shared_total_q <= count_t'(CELLS))

endmodule
