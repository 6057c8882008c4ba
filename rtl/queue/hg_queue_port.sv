module hg_queue_port
  import hg_pkg::*;
#(
    parameter int unsigned CELLS = HG_CELLS,
    parameter hg_port_t PORT = '0
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic      enq_valid_i,
    input hg_queue_t enq_queue_i,
    input hg_cell_t  enq_handle_i,
    input hg_len_t   enq_length_i,
    input logic      enq_sync_i,
    input hg_port_t  enq_in_port_i,

    output hg_qhead_t [HG_QUEUES-1:0] qhead_o,
    input  logic                      deq_valid_i,
    input  hg_queue_t                 deq_queue_i,

    output logic          discard_valid_o,
    output hg_len_t       discard_frames_o,
    output logic          ecc_valid_o,
    output hg_ecc_event_t ecc_event_o,

    output logic            lost_valid_o,
    input  logic            lost_ready_i,
    output hg_lost_charge_t lost_o,

    output logic link_write_o,
    input  logic inject_i,
    input  logic inject_double_i
);

  `include "hg_assert.svh"

  typedef struct packed {
    hg_cell_t handle;
    hg_len_t  length;
    logic     is_sync;
    hg_port_t in_port;
  } link_t;

  localparam int unsigned COUNT_W = $clog2(CELLS + 1);
  localparam int unsigned LINK_W = $bits(link_t);
  localparam int unsigned CHECK_W = hg_secded_pkg::check_bits(LINK_W);
  localparam int unsigned CODE_W = LINK_W + CHECK_W + 1;
  localparam int unsigned ADDR_W = (CELLS > 1) ? $clog2(CELLS) : 1;
  typedef logic [COUNT_W-1:0] count_t;

  function automatic count_t cells_of(hg_len_t length);
    logic [HG_LEN_W:0] rounded;
    rounded = {1'b0, length} + (HG_LEN_W + 1)'(HG_CELL_BYTES - 1);
    return count_t'(rounded >> $clog2(HG_CELL_BYTES));
  endfunction

  // queue state
  hg_qhead_t [HG_QUEUES-1:0] head_q;
  hg_qhead_t [HG_QUEUES-1:0] head_d;
  hg_port_t  [HG_QUEUES-1:0] head_port_q;
  hg_port_t  [HG_QUEUES-1:0] head_port_d;
  count_t    [HG_QUEUES-1:0] head_cells_q;
  count_t    [HG_QUEUES-1:0] head_cells_d;
  hg_cell_t  [HG_QUEUES-1:0] tail_q;
  hg_cell_t  [HG_QUEUES-1:0] tail_d;
  hg_len_t   [HG_QUEUES-1:0] count_q;
  hg_len_t   [HG_QUEUES-1:0] count_d;
  logic      [HG_QUEUES-1:0] discarded;

  // link read pipeline, one pop per cycle
  logic                      read_valid;
  logic                      fetch_valid_q;
  hg_queue_t                 fetch_queue_q;
  hg_cell_t                  fetch_handle_q;
  hg_queue_t                 decode_queue_q;
  hg_cell_t                  decode_handle_q;
  logic      [HG_QUEUES-1:0] fetch_hot;
  logic      [HG_QUEUES-1:0] fill_q;

  logic      [   CODE_W-1:0] read_code;
  logic                      decode_valid;
  logic      [   LINK_W-1:0] decode_data;
  logic      [    CHECK_W:0] decode_syndrome;
  logic                      decode_corrected;
  logic                      decode_uncorrectable;
  link_t                     decode_link;

  // link write
  logic                      write_valid;
  hg_cell_t                  write_address;
  link_t                     write_link;
  logic      [   CODE_W-1:0] write_code;
  logic      [   CODE_W-1:0] flip_mask;

  assign read_valid  = deq_valid_i && (count_q[deq_queue_i] > hg_len_t'(1));
  assign decode_link = link_t'(decode_data);

  always_comb begin
    head_d        = head_q;
    head_port_d   = head_port_q;
    head_cells_d  = head_cells_q;
    tail_d        = tail_q;
    count_d       = count_q;
    discarded     = '0;
    write_valid   = 1'b0;
    write_address = '0;

    for (int unsigned queue = 0; queue < HG_QUEUES; queue++) begin
      logic pop;
      logic push;
      logic fill;
      logic lost;
      logic direct;

      pop    = deq_valid_i && (deq_queue_i == hg_queue_t'(queue));
      push   = enq_valid_i && (enq_queue_i == hg_queue_t'(queue));
      fill   = fill_q[queue];
      lost   = fill && decode_uncorrectable;

      // a push that becomes the head needs no link word
      direct = (count_q[queue] == '0)
            || ((count_q[queue] == hg_len_t'(1)) && pop)
            || lost;

      if (lost) begin
        discarded[queue] = 1'b1;
        count_d[queue]   = hg_len_t'(push);
      end else begin
        count_d[queue] = count_q[queue] + hg_len_t'(push) - hg_len_t'(pop);
      end

      if (pop || lost) begin
        head_d[queue].valid = 1'b0;
      end
      if (fill && !lost) begin
        head_d[queue] = '{
            valid: 1'b1,
            handle: decode_link.handle,
            length: decode_link.length,
            is_sync: decode_link.is_sync
        };
        head_port_d[queue] = decode_link.in_port;
        head_cells_d[queue] = cells_of(decode_link.length);
      end

      if (push) begin
        tail_d[queue] = enq_handle_i;
        if (direct) begin
          head_d[queue] = '{
              valid: 1'b1,
              handle: enq_handle_i,
              length: enq_length_i,
              is_sync: enq_sync_i
          };
          head_port_d[queue] = enq_in_port_i;
          head_cells_d[queue] = cells_of(enq_length_i);
        end else begin
          write_valid   = 1'b1;
          write_address = tail_q[queue];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q       <= '0;
      head_port_q  <= '0;
      head_cells_q <= '0;
      tail_q       <= '0;
      count_q      <= '0;
    end else begin
      head_q       <= head_d;
      head_port_q  <= head_port_d;
      head_cells_q <= head_cells_d;
      tail_q       <= tail_d;
      count_q      <= count_d;
    end
  end

  // link RAM
  assign write_link = '{
          handle: enq_handle_i,
          length: enq_length_i,
          is_sync: enq_sync_i,
          in_port: enq_in_port_i
      };

  hg_secded_enc #(
      .DATA_W(LINK_W)
  ) u_encoder (
      .data_i(write_link),
      .code_o(write_code)
  );

  assign flip_mask = inject_i ? CODE_W'({inject_double_i, 1'b1}) : '0;

  hg_ram_1r1w #(
      .DEPTH(CELLS),
      .WIDTH(CODE_W)
  ) u_link_ram (
      .clk_i    (clk_i),
      .wr_en_i  (write_valid),
      .wr_addr_i(write_address[ADDR_W-1:0]),
      .wr_data_i(write_code ^ flip_mask),
      .rd_en_i  (read_valid),
      .rd_addr_i(head_q[deq_queue_i].handle[ADDR_W-1:0]),
      .rd_data_o(read_code)
  );

  hg_secded_dec #(
      .DATA_W(LINK_W)
  ) u_decoder (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .valid_i        (fetch_valid_q),
      .code_i         (read_code),
      .valid_o        (decode_valid),
      .data_o         (decode_data),
      .syndrome_o     (decode_syndrome),
      .corrected_o    (decode_corrected),
      .uncorrectable_o(decode_uncorrectable)
  );

  // The queue of the word in decode is decoded a cycle early, so that the
  // fill and discard selects come straight from flops.
  always_comb begin
    for (int unsigned queue = 0; queue < HG_QUEUES; queue++) begin
      fetch_hot[queue] = (fetch_queue_q == hg_queue_t'(queue));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q <= 1'b0;
      fill_q        <= '0;
    end else begin
      fetch_valid_q <= read_valid;
      fill_q        <= fetch_hot & {HG_QUEUES{fetch_valid_q}};
    end
  end

  always_ff @(posedge clk_i) begin
    fetch_queue_q   <= deq_queue_i;
    fetch_handle_q  <= head_q[deq_queue_i].handle;
    decode_queue_q  <= fetch_queue_q;
    decode_handle_q <= fetch_handle_q;
  end

  // cells of every frame held, per queue and ingress port. Pushes and pops
  // reach the counters a cycle late, as one-hot selects registered per
  // counter, so that no counter waits on a decode of the queue and port. A
  // discard takes the count with the push still in flight (no pop of the
  // discarded queue can be in flight).
  typedef logic [HG_QUEUES-1:0][HG_PORTS-1:0] entry_mask_t;

  function automatic entry_mask_t entry_of(logic valid, hg_queue_t queue, hg_port_t port);
    entry_mask_t mask;
    mask              = '0;
    mask[queue][port] = valid;
    return mask;
  endfunction

  count_t      [HG_QUEUES-1:0][HG_PORTS-1:0] held_q;
  count_t      [HG_QUEUES-1:0][HG_PORTS-1:0] held_d;
  entry_mask_t                               give_q;
  count_t                                    give_cells_q;
  entry_mask_t                               take_q;
  count_t                                    take_cells_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      give_q       <= '0;
      give_cells_q <= '0;
      take_q       <= '0;
      take_cells_q <= '0;
    end else begin
      give_q       <= entry_of(enq_valid_i, enq_queue_i, enq_in_port_i);
      give_cells_q <= cells_of(enq_length_i);
      take_q       <= entry_of(deq_valid_i, deq_queue_i, head_port_q[deq_queue_i]);
      take_cells_q <= head_cells_q[deq_queue_i];
    end
  end

  // charge of discarded frames waiting to be returned
  count_t [HG_QUEUES-1:0][ HG_PORTS-1:0] pending_q;
  count_t [HG_QUEUES-1:0][ HG_PORTS-1:0] pending_d;
  logic   [HG_QUEUES-1:0][ HG_PORTS-1:0] pending_set_q;
  logic   [HG_QUEUES-1:0][ HG_PORTS-1:0] pending_set_d;
  logic   [ HG_PORTS-1:0][HG_QUEUES-1:0] lost_hot_q;
  logic                                  lost_any;
  count_t [ HG_PORTS-1:0]                lost_held_cells;
  logic   [ HG_PORTS-1:0]                lost_give;
  count_t [ HG_PORTS-1:0]                lost_pending;
  count_t [ HG_PORTS-1:0]                lost_cells;

  // Every ingress port keeps its own copy of the discarded queue's select. A
  // single select register fans out to all held and pending counts, which
  // pre-placement buffering turns into a long buffer chain.
  for (genvar port = 0; port < HG_PORTS; port++) begin : g_lost_select
    hg_replica_reg #(
        .WIDTH(HG_QUEUES)
    ) u_select (
        .clk_i (clk_i),
        .en_i  (1'b1),
        .data_i(fetch_hot),
        .data_o(lost_hot_q[port])
    );
  end

  always_comb begin
    lost_any = |discarded;
    for (int unsigned port = 0; port < HG_PORTS; port++) begin
      lost_held_cells[port] = '0;
      lost_give[port]       = 1'b0;
      lost_pending[port]    = '0;
      for (int unsigned queue = 0; queue < HG_QUEUES; queue++) begin
        lost_held_cells[port] |= held_q[queue][port] & {COUNT_W{lost_hot_q[port][queue]}};
        lost_give[port] |= give_q[queue][port] & lost_hot_q[port][queue];
        lost_pending[port] |= pending_q[queue][port] & {COUNT_W{lost_hot_q[port][queue]}};
      end
      lost_cells[port] = lost_held_cells[port] + (lost_give[port] ? give_cells_q : count_t'(0));
    end
  end

  // return, lowest entry first, through an output register
  logic            out_valid_q;
  hg_lost_charge_t out_q;
  logic            out_load;
  logic            out_found;
  hg_queue_t       out_queue;
  hg_port_t        out_port;

  always_comb begin
    out_found = 1'b0;
    out_queue = '0;
    out_port  = '0;
    for (int queue = HG_QUEUES - 1; queue >= 0; queue--) begin
      for (int port = HG_PORTS - 1; port >= 0; port--) begin
        if (pending_set_q[queue][port]) begin
          out_found = 1'b1;
          out_queue = hg_queue_t'(queue);
          out_port  = hg_port_t'(port);
        end
      end
    end
  end

  assign out_load = out_found && (!out_valid_q || lost_ready_i);

  // The sums are taken on the registered counts, and the late out_load only
  // picks between them, because lost_ready_i arrives through the arbiter.
  count_t [HG_PORTS-1:0] lost_sum;

  always_comb begin
    for (int unsigned port = 0; port < HG_PORTS; port++) begin
      lost_sum[port] = lost_pending[port] + lost_cells[port];
    end
  end

  always_comb begin
    pending_d     = pending_q;
    pending_set_d = pending_set_q;

    for (int unsigned queue = 0; queue < HG_QUEUES; queue++) begin
      for (int unsigned port = 0; port < HG_PORTS; port++) begin
        held_d[queue][port] = held_q[queue][port]
                            + (give_q[queue][port] ? give_cells_q : count_t'(0))
                            - (take_q[queue][port] ? take_cells_q : count_t'(0));
      end
    end

    if (out_load) begin
      pending_d[out_queue][out_port] = '0;
      pending_set_d[out_queue][out_port] = 1'b0;
    end

    for (int unsigned queue = 0; queue < HG_QUEUES; queue++) begin
      for (int unsigned port = 0; port < HG_PORTS; port++) begin
        if (lost_any && lost_hot_q[port][queue]) begin
          held_d[queue][port] = '0;
          if (lost_cells[port] != '0) begin
            if (out_load && out_queue == hg_queue_t'(queue) && out_port == hg_port_t'(port)) begin
              pending_d[queue][port] = lost_cells[port];
            end else begin
              pending_d[queue][port] = lost_sum[port];
            end
            pending_set_d[queue][port] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q        <= '0;
      pending_q     <= '0;
      pending_set_q <= '0;
      out_valid_q   <= 1'b0;
      out_q         <= '0;
    end else begin
      held_q        <= held_d;
      pending_q     <= pending_d;
      pending_set_q <= pending_set_d;
      if (out_load) begin
        out_valid_q <= 1'b1;
        out_q <= '{
            in_port: out_port,
            tclass: hg_class_e'(out_queue),
            cells: (HG_CELL_W + 1)'(pending_q[out_queue][out_port])
        };
      end else if (lost_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  assign lost_valid_o = out_valid_q;
  assign lost_o       = out_q;

  // discard and ECC reports
  logic          discard_valid_q;
  hg_len_t       discard_frames_q;
  logic          ecc_valid_q;
  hg_ecc_event_t ecc_event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      discard_valid_q <= 1'b0;
      ecc_valid_q     <= 1'b0;
    end else begin
      discard_valid_q <= decode_uncorrectable;
      ecc_valid_q     <= decode_corrected || decode_uncorrectable;
    end
  end

  always_ff @(posedge clk_i) begin
    discard_frames_q <= count_q[decode_queue_q];
    ecc_event_q <= '{
        ram: HG_RAM_QLINK,
        uncorrectable: decode_uncorrectable,
        address: 18'({PORT, decode_handle_q}),
        syndrome: 8'(decode_syndrome)
    };
  end

  assign qhead_o          = head_q;
  assign discard_valid_o  = discard_valid_q;
  assign discard_frames_o = discard_frames_q;
  assign ecc_valid_o      = ecc_valid_q;
  assign ecc_event_o      = ecc_event_q;
  assign link_write_o     = write_valid;

  // handshake and list invariants
  `HG_ASSERT(pop_needs_head, clk_i, rst_ni, deq_valid_i |-> head_q[deq_queue_i].valid)
  `HG_ASSERT(fill_without_pop, clk_i, rst_ni,
             decode_valid |-> !(deq_valid_i && (deq_queue_i == decode_queue_q)))
  `HG_ASSERT(inject_on_write, clk_i, rst_ni, inject_i |-> write_valid)
  `HG_ASSERT(lost_held, clk_i, rst_ni, lost_valid_o && !lost_ready_i |=> lost_valid_o && $stable
                                       (lost_o))

  // charge invariants
  `HG_INVARIANT(no_take_at_discard, clk_i, rst_ni, !(lost_any && take_q[decode_queue_q] != '0))
  `HG_INVARIANT(one_give, clk_i, rst_ni, $onehot0(give_q))
  `HG_INVARIANT(one_take, clk_i, rst_ni, $onehot0(take_q))
  `HG_INVARIANT(out_not_empty, clk_i, rst_ni, !out_valid_q || out_q.cells != '0)

  // early decodes
  `HG_INVARIANT(fill_decoded, clk_i, rst_ni,
                fill_q == (decode_valid ? HG_QUEUES'(1) << decode_queue_q : '0))

  for (genvar port = 0; port < HG_PORTS; port++) begin : g_select_check
    `HG_INVARIANT(lost_select_decoded, clk_i, rst_ni,
                  lost_hot_q[port] == (HG_QUEUES'(1) << decode_queue_q))
  end

  for (genvar queue = 0; queue < HG_QUEUES; queue++) begin : g_check
    logic pending;
    logic in_flight;
    assign pending = (fetch_valid_q && (fetch_queue_q == hg_queue_t'(queue)))
                  || (decode_valid && (decode_queue_q == hg_queue_t'(queue)));
    assign in_flight = give_q[queue] != '0 || take_q[queue] != '0;

    `HG_INVARIANT(empty_when_zero, clk_i, rst_ni,
                  (count_q[queue] == '0) == (!head_q[queue].valid && !pending))
    `HG_INVARIANT(pending_hides_head, clk_i, rst_ni, !(pending && head_q[queue].valid))
    `HG_INVARIANT(single_is_tail, clk_i, rst_ni,
                  !(head_q[queue].valid && (count_q[queue] == hg_len_t'(1)))
                  || (head_q[queue].handle == tail_q[queue]))
    `HG_INVARIANT(count_in_range, clk_i, rst_ni, 32'(count_q[queue]) <= CELLS)
    `HG_INVARIANT(empty_holds_nothing, clk_i, rst_ni,
                  count_q[queue] != '0 || in_flight || held_q[queue] == '0)
  end

  for (genvar queue = 0; queue < HG_QUEUES; queue++) begin : g_pending_queue
    for (genvar port = 0; port < HG_PORTS; port++) begin : g_pending_port
      `HG_INVARIANT(pending_flag, clk_i, rst_ni,
                    pending_set_q[queue][port] == (pending_q[queue][port] != '0))
      `HG_INVARIANT(take_covered, clk_i, rst_ni,
                    !take_q[queue][port] || 32'(held_q[queue][port])
                    + (give_q[queue][port] ? 32'(give_cells_q) : 32'd0) >= 32'(take_cells_q))
    end
  end

endmodule
