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

    output hg_qhead_t [HG_QUEUES-1:0] qhead_o,
    input  logic                      deq_valid_i,
    input  hg_queue_t                 deq_queue_i,

    output logic          discard_valid_o,
    output hg_len_t       discard_frames_o,
    output logic          ecc_valid_o,
    output hg_ecc_event_t ecc_event_o,

    output logic link_write_o,
    input  logic inject_i,
    input  logic inject_double_i
);

  `include "hg_assert.svh"

  typedef struct packed {
    hg_cell_t handle;
    hg_len_t  length;
    logic     is_sync;
  } link_t;

  localparam int unsigned LINK_W = $bits(link_t);
  localparam int unsigned CHECK_W = hg_secded_pkg::check_bits(LINK_W);
  localparam int unsigned CODE_W = LINK_W + CHECK_W + 1;
  localparam int unsigned ADDR_W = (CELLS > 1) ? $clog2(CELLS) : 1;

  // queue state
  hg_qhead_t [HG_QUEUES-1:0] head_q;
  hg_qhead_t [HG_QUEUES-1:0] head_d;
  hg_cell_t  [HG_QUEUES-1:0] tail_q;
  hg_cell_t  [HG_QUEUES-1:0] tail_d;
  hg_len_t   [HG_QUEUES-1:0] count_q;
  hg_len_t   [HG_QUEUES-1:0] count_d;

  // link read pipeline, one pop per cycle
  logic                      read_valid;
  logic                      fetch_valid_q;
  hg_queue_t                 fetch_queue_q;
  hg_cell_t                  fetch_handle_q;
  hg_queue_t                 decode_queue_q;
  hg_cell_t                  decode_handle_q;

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
    tail_d        = tail_q;
    count_d       = count_q;
    write_valid   = 1'b0;
    write_address = '0;
    write_link    = '{handle: enq_handle_i, length: enq_length_i, is_sync: enq_sync_i};

    for (int unsigned queue = 0; queue < HG_QUEUES; queue++) begin
      logic pop;
      logic push;
      logic fill;
      logic lost;
      logic direct;

      pop    = deq_valid_i && (deq_queue_i == hg_queue_t'(queue));
      push   = enq_valid_i && (enq_queue_i == hg_queue_t'(queue));
      fill   = decode_valid && (decode_queue_q == hg_queue_t'(queue));
      lost   = fill && decode_uncorrectable;

      // a push that becomes the head needs no link word
      direct = (count_q[queue] == '0)
            || ((count_q[queue] == hg_len_t'(1)) && pop)
            || lost;

      if (lost) begin
        count_d[queue] = hg_len_t'(push);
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
        end else begin
          write_valid   = 1'b1;
          write_address = tail_q[queue];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      head_q  <= head_d;
      tail_q  <= tail_d;
      count_q <= count_d;
    end
  end

  // link RAM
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q <= 1'b0;
    end else begin
      fetch_valid_q <= read_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    fetch_queue_q   <= deq_queue_i;
    fetch_handle_q  <= head_q[deq_queue_i].handle;
    decode_queue_q  <= fetch_queue_q;
    decode_handle_q <= fetch_handle_q;
  end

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

  for (genvar queue = 0; queue < HG_QUEUES; queue++) begin : g_check
    logic pending;
    assign pending = (fetch_valid_q && (fetch_queue_q == hg_queue_t'(queue)))
                  || (decode_valid && (decode_queue_q == hg_queue_t'(queue)));

    `HG_INVARIANT(empty_when_zero, clk_i, rst_ni,
                  (count_q[queue] == '0) == (!head_q[queue].valid && !pending))
    `HG_INVARIANT(pending_hides_head, clk_i, rst_ni, !(pending && head_q[queue].valid))
    `HG_INVARIANT(single_is_tail, clk_i, rst_ni,
                  !(head_q[queue].valid && (count_q[queue] == hg_len_t'(1)))
                  || (head_q[queue].handle == tail_q[queue]))
    `HG_INVARIANT(count_in_range, clk_i, rst_ni, 32'(count_q[queue]) <= CELLS)
  end

endmodule
