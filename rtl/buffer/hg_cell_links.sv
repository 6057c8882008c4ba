module hg_cell_links
  import hg_pkg::*;
#(
    parameter int unsigned CELLS  = HG_CELLS,
    parameter int unsigned LIST_W = 2
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic     init_wr_i,
    input  hg_cell_t init_cell_i,
    input  hg_cell_t init_next_i,
    input  logic     alloc_wr_i,
    input  hg_cell_t alloc_cell_i,
    input  hg_cell_t alloc_next_i,
    output logic     splice_wr_free_o,
    input  logic     splice_wr_i,
    input  hg_cell_t splice_cell_i,
    input  hg_cell_t splice_next_i,

    input  logic                  pop_rd_valid_i,
    output logic                  pop_rd_ready_o,
    input  hg_cell_t              pop_rd_cell_i,
    input  logic     [LIST_W-1:0] pop_rd_list_i,
    output logic                  pop_rsp_valid_o,
    output logic     [LIST_W-1:0] pop_rsp_list_o,
    output hg_cell_t              pop_rsp_cell_o,
    output hg_cell_t              pop_rsp_next_o,
    output logic                  pop_rsp_broken_o,

    input  logic     [HG_PORTS-1:0] walk_valid_i,
    output logic     [HG_PORTS-1:0] walk_ready_o,
    input  hg_cell_t [HG_PORTS-1:0] walk_cell_i,
    output logic     [HG_PORTS-1:0] walk_rsp_valid_o,
    output hg_cell_t                walk_rsp_next_o,
    output logic                    walk_rsp_broken_o,

    output logic          [1:0] ecc_valid_o,
    output hg_ecc_event_t [1:0] ecc_event_o,
    input  logic          [1:0] inject_arm_i,
    input  logic                inject_double_i,
    output logic          [1:0] inject_done_o
);

  `include "hg_assert.svh"

  localparam int unsigned CELL_AW = $clog2(CELLS);
  localparam int unsigned CHECK_W = hg_secded_pkg::check_bits(HG_CELL_W);
  localparam int unsigned CODE_W = HG_CELL_W + CHECK_W + 1;
  localparam int unsigned COPY_A = 0;
  localparam int unsigned COPY_B = 1;
  localparam int unsigned REPAIR_DEPTH = 8;
  localparam int unsigned TAG_W = HG_PORT_W;

  typedef enum logic [1:0] {
    READ_POP     = 2'd0,
    READ_WALK    = 2'd1,
    READ_REPAIR  = 2'd2,
    READ_RECHECK = 2'd3
  } read_kind_e;

  typedef struct packed {
    logic             valid;
    read_kind_e       kind;
    logic [TAG_W-1:0] tag;
    hg_cell_t         address;
  } read_tag_t;

  typedef struct packed {
    logic             bad_copy;
    logic             walk;
    logic             duplicate;
    logic [TAG_W-1:0] tag;
    hg_cell_t         address;
    logic             corrected;
    hg_cell_t         value;
  } repair_t;

  typedef enum logic [2:0] {
    REPAIR_IDLE  = 3'd0,
    REPAIR_READ  = 3'd1,
    REPAIR_WAIT  = 3'd2,
    REPAIR_CHECK = 3'd3,
    REPAIR_WRITE = 3'd4
  } repair_state_e;

  repair_state_e repair_state_q;
  repair_t       repair_q;
  hg_cell_t      repair_value_q;
  logic          block_q;

  // write port, shared by both copies
  logic          write;
  logic          repair_write;
  logic          repair_answered;
  hg_cell_t      write_cell;
  hg_cell_t      write_next;

  assign repair_write = repair_state_q == REPAIR_WRITE && !repair_q.duplicate
                      && !init_wr_i && !alloc_wr_i;
  assign splice_wr_free_o = !init_wr_i && !alloc_wr_i && repair_state_q != REPAIR_WRITE;

  always_comb begin
    write      = 1'b1;
    write_cell = splice_cell_i;
    write_next = splice_next_i;
    if (init_wr_i) begin
      write_cell = init_cell_i;
      write_next = init_next_i;
    end else if (alloc_wr_i) begin
      write_cell = alloc_cell_i;
      write_next = alloc_next_i;
    end else if (repair_write) begin
      write_cell = repair_q.address;
      write_next = repair_value_q;
    end else begin
      write = splice_wr_i;
    end
  end

  logic [CODE_W-1:0] write_code;

  hg_secded_enc #(
      .DATA_W(HG_CELL_W)
  ) u_encoder (
      .data_i(write_next),
      .code_o(write_code)
  );

  // error injection, one armed flip per copy
  logic [1:0] inject_armed_q;
  logic [1:0] inject_double_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_armed_q  <= '0;
      inject_double_q <= '0;
      inject_done_o   <= '0;
    end else begin
      for (int unsigned copy = 0; copy < 2; copy++) begin
        inject_done_o[copy] <= write && inject_armed_q[copy];
        if (inject_arm_i[copy]) begin
          inject_armed_q[copy]  <= 1'b1;
          inject_double_q[copy] <= inject_double_i;
        end else if (write && inject_armed_q[copy]) begin
          inject_armed_q[copy] <= 1'b0;
        end
      end
    end
  end

  // read requests
  logic      [          1:0] read;
  hg_cell_t  [          1:0] read_cell;
  read_tag_t [          1:0] read_tag;
  logic                      pop_fire;
  logic      [ HG_PORTS-1:0] walk_outstanding_q;
  logic      [ HG_PORTS-1:0] walk_eligible;
  logic      [ HG_PORTS-1:0] walk_grant;
  logic      [HG_PORT_W-1:0] walk_grant_port;
  logic                      walk_any;
  read_tag_t                 walk_q;

  assign pop_rd_ready_o = !block_q && repair_state_q == REPAIR_IDLE;
  assign pop_fire = pop_rd_valid_i && pop_rd_ready_o;
  assign walk_eligible  = walk_valid_i & ~walk_outstanding_q
                        & {HG_PORTS{!block_q && repair_state_q == REPAIR_IDLE}};

  hg_buffer_arbiter #(
      .REQUESTS(HG_PORTS)
  ) u_walk_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (walk_eligible),
      .grant_o      (walk_grant),
      .grant_index_o(walk_grant_port),
      .grant_any_o  (walk_any)
  );

  assign walk_ready_o = walk_grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q <= '0;
    end else begin
      walk_q.valid <= walk_any;
      walk_q.kind <= READ_WALK;
      walk_q.tag <= walk_grant_port;
      walk_q.address <= walk_cell_i[walk_grant_port];
    end
  end

  always_comb begin
    read[COPY_A]             = pop_fire;
    read_cell[COPY_A]        = pop_rd_cell_i;
    read_tag[COPY_A].valid   = pop_fire;
    read_tag[COPY_A].kind    = READ_POP;
    read_tag[COPY_A].tag     = TAG_W'(pop_rd_list_i);
    read_tag[COPY_A].address = pop_rd_cell_i;

    read[COPY_B]             = walk_q.valid;
    read_cell[COPY_B]        = walk_q.address;
    read_tag[COPY_B]         = walk_q;

    if (repair_state_q == REPAIR_READ && !repair_q.corrected) begin
      for (int unsigned copy = 0; copy < 2; copy++) begin
        if (repair_q.bad_copy != copy[0]) begin
          read[copy]             = 1'b1;
          read_cell[copy]        = repair_q.address;
          read_tag[copy].valid   = 1'b1;
          read_tag[copy].kind    = repair_q.duplicate ? READ_RECHECK : READ_REPAIR;
          read_tag[copy].tag     = repair_q.tag;
          read_tag[copy].address = repair_q.address;
        end
      end
    end
  end

  // both copies: RAM, decoder and tag pipeline
  read_tag_t [1:0]            stage1_q;
  read_tag_t [1:0]            stage2_q;
  hg_cell_t  [1:0]            decoded;
  logic      [1:0][CHECK_W:0] syndrome;
  logic      [1:0]            corrected;
  logic      [1:0]            uncorrectable;

  for (genvar copy = 0; copy < 2; copy++) begin : g_copy
    logic [CODE_W-1:0] stored;
    logic [CODE_W-1:0] fetched;
    logic              decoded_valid;

    always_comb begin
      stored = write_code;
      if (inject_armed_q[copy]) begin
        stored[0] = ~stored[0];
        if (inject_double_q[copy]) stored[1] = ~stored[1];
      end
    end

    hg_ram_1r1w #(
        .DEPTH(CELLS),
        .WIDTH(CODE_W)
    ) u_ram (
        .clk_i    (clk_i),
        .wr_en_i  (write),
        .wr_addr_i(write_cell[CELL_AW-1:0]),
        .wr_data_i(stored),
        .rd_en_i  (read[copy]),
        .rd_addr_i(read_cell[copy][CELL_AW-1:0]),
        .rd_data_o(fetched)
    );

    hg_secded_dec #(
        .DATA_W(HG_CELL_W)
    ) u_decoder (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .valid_i        (stage1_q[copy].valid),
        .code_i         (fetched),
        .valid_o        (decoded_valid),
        .data_o         (decoded[copy]),
        .syndrome_o     (syndrome[copy]),
        .corrected_o    (corrected[copy]),
        .uncorrectable_o(uncorrectable[copy])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage1_q[copy] <= '0;
        stage2_q[copy] <= '0;
      end else begin
        stage1_q[copy] <= read_tag[copy];
        stage2_q[copy] <= stage1_q[copy];
      end
    end

    `HG_INVARIANT(a_decoder_aligned, clk_i, rst_ni, decoded_valid == stage2_q[copy].valid)
  end

  // A word can fail again in the reads already in flight when its repair was
  // queued, until the block stops new reads. Such a failure is answered
  // after the first but neither reported nor repaired again.
  localparam int unsigned QUEUE_PTR_W = $clog2(REPAIR_DEPTH);

  repair_t [REPAIR_DEPTH-1:0] queue_q;
  logic    [REPAIR_DEPTH-1:0] queue_valid_q;
  logic    [             1:0] normal_read;
  logic    [             1:0] duplicate;
  logic    [             1:0] report;

  always_comb begin
    for (int unsigned copy = 0; copy < 2; copy++) begin
      normal_read[copy] = stage2_q[copy].kind == READ_POP || stage2_q[copy].kind == READ_WALK;
      duplicate[copy] = repair_state_q != REPAIR_IDLE && repair_q.bad_copy == copy[0]
                     && repair_q.address == stage2_q[copy].address;
      for (int unsigned slot = 0; slot < REPAIR_DEPTH; slot++) begin
        if (queue_valid_q[slot] && queue_q[slot].bad_copy == copy[0]
            && queue_q[slot].address == stage2_q[copy].address) begin
          duplicate[copy] = 1'b1;
        end
      end
      report[copy] = (corrected[copy] || uncorrectable[copy])
                  && (stage2_q[copy].kind == READ_REPAIR || (normal_read[copy] && !duplicate[copy]));
    end
  end

  // error reports
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_valid_o <= '0;
      ecc_event_o <= '0;
    end else begin
      for (int unsigned copy = 0; copy < 2; copy++) begin
        ecc_valid_o[copy]               <= report[copy];
        ecc_event_o[copy].ram           <= (copy == COPY_A) ? HG_RAM_LINK_A : HG_RAM_LINK_B;
        ecc_event_o[copy].uncorrectable <= uncorrectable[copy];
        ecc_event_o[copy].address       <= 18'(stage2_q[copy].address);
        ecc_event_o[copy].syndrome      <= 8'(syndrome[copy]);
      end
    end
  end

  // Normal reads that failed or were corrected wait for the repair engine.
  // A corrected word is written back to both copies before the read is
  // answered, so a second flip in the same word stays correctable.
  logic [1:0] failed;
  repair_t [1:0] failed_entry;

  always_comb begin
    for (int unsigned copy = 0; copy < 2; copy++) begin
      failed[copy] = stage2_q[copy].valid && normal_read[copy]
                  && (uncorrectable[copy] || corrected[copy]);
      failed_entry[copy].bad_copy = copy[0];
      failed_entry[copy].walk = stage2_q[copy].kind == READ_WALK;
      failed_entry[copy].duplicate = duplicate[copy];
      failed_entry[copy].tag = stage2_q[copy].tag;
      failed_entry[copy].address = stage2_q[copy].address;
      failed_entry[copy].corrected = corrected[copy];
      failed_entry[copy].value = decoded[copy];
    end
  end

  // repair queue, up to one failure per copy each cycle
  logic [ QUEUE_PTR_W-1:0] queue_read_q;
  logic [ QUEUE_PTR_W-1:0] queue_write_q;
  logic [   QUEUE_PTR_W:0] queue_count_q;
  logic                    queue_take;
  logic [   QUEUE_PTR_W:0] queue_count_d;
  logic [REPAIR_DEPTH-1:0] queue_valid_d;

  assign queue_take = repair_state_q == REPAIR_IDLE && queue_count_q != '0;
  assign queue_count_d = queue_count_q + (QUEUE_PTR_W + 1)'(failed[0])
                       + (QUEUE_PTR_W + 1)'(failed[1]) - (QUEUE_PTR_W + 1)'(queue_take);

  always_comb begin
    queue_valid_d = queue_valid_q;
    if (queue_take) queue_valid_d[queue_read_q] = 1'b0;
    if (failed[0]) queue_valid_d[queue_write_q] = 1'b1;
    if (failed[1]) queue_valid_d[queue_write_q+QUEUE_PTR_W'(failed[0])] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_read_q  <= '0;
      queue_write_q <= '0;
      queue_count_q <= '0;
      queue_valid_q <= '0;
    end else begin
      queue_read_q  <= queue_read_q + QUEUE_PTR_W'(queue_take);
      queue_write_q <= queue_write_q + QUEUE_PTR_W'(failed[0]) + QUEUE_PTR_W'(failed[1]);
      queue_count_q <= queue_count_d;
      queue_valid_q <= queue_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (failed[0]) queue_q[queue_write_q] <= failed_entry[0];
    if (failed[1]) queue_q[queue_write_q+QUEUE_PTR_W'(failed[0])] <= failed_entry[1];
  end

  // repair engine; a repaired pop is answered only once both copies are
  // rewritten, since the cell could otherwise be linked by the write path
  // before the repair write lands on it. A corrected word is not read again.
  // It still passes through the read and wait states, so the reads in flight
  // when the block was raised are answered before it. A duplicate comes after
  // the repair of its word and is answered without a write, its uncorrectable
  // copy from a silent read of the rewritten word.
  logic     repair_check;
  logic     repair_good;
  hg_cell_t repair_fetched;
  logic     repair_respond;
  logic     repair_broken;

  assign repair_check = repair_state_q == REPAIR_CHECK;

  always_comb begin
    if (repair_q.corrected) begin
      repair_fetched = repair_q.value;
      repair_good    = 1'b1;
    end else if (repair_q.bad_copy) begin
      repair_fetched = decoded[COPY_A];
      repair_good    = !uncorrectable[COPY_A];
    end else begin
      repair_fetched = decoded[COPY_B];
      repair_good    = !uncorrectable[COPY_B];
    end
  end

  assign repair_answered = repair_write || (repair_state_q == REPAIR_WRITE && repair_q.duplicate);
  assign repair_broken   = repair_check && !repair_good;
  assign repair_respond  = repair_broken || repair_answered;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      repair_state_q <= REPAIR_IDLE;
      repair_q       <= '0;
      repair_value_q <= '0;
      block_q        <= 1'b0;
    end else begin
      case (repair_state_q)
        REPAIR_IDLE: begin
          if (queue_take) begin
            repair_q       <= queue_q[queue_read_q];
            repair_state_q <= REPAIR_READ;
          end
        end
        REPAIR_READ: repair_state_q <= REPAIR_WAIT;
        REPAIR_WAIT: repair_state_q <= REPAIR_CHECK;
        REPAIR_CHECK: begin
          repair_value_q <= repair_fetched;
          repair_state_q <= repair_good ? REPAIR_WRITE : REPAIR_IDLE;
        end
        REPAIR_WRITE: begin
          if (repair_answered) repair_state_q <= REPAIR_IDLE;
        end
        default: repair_state_q <= REPAIR_IDLE;
      endcase
      block_q <= queue_count_d != '0 || (repair_state_q != REPAIR_IDLE && !repair_respond)
              || queue_take;
    end
  end

  // pop responses
  logic pop_normal;

  assign pop_normal = stage2_q[COPY_A].valid && stage2_q[COPY_A].kind == READ_POP
                   && !uncorrectable[COPY_A] && !corrected[COPY_A];

  always_comb begin
    pop_rsp_valid_o  = pop_normal;
    pop_rsp_list_o   = LIST_W'(stage2_q[COPY_A].tag);
    pop_rsp_cell_o   = stage2_q[COPY_A].address;
    pop_rsp_next_o   = decoded[COPY_A];
    pop_rsp_broken_o = 1'b0;
    if (repair_respond && !repair_q.walk) begin
      pop_rsp_valid_o  = 1'b1;
      pop_rsp_list_o   = LIST_W'(repair_q.tag);
      pop_rsp_cell_o   = repair_q.address;
      pop_rsp_next_o   = repair_value_q;
      pop_rsp_broken_o = repair_broken;
    end
  end

  // walk responses, registered
  logic walk_normal;

  assign walk_normal = stage2_q[COPY_B].valid && stage2_q[COPY_B].kind == READ_WALK
                    && !uncorrectable[COPY_B] && !corrected[COPY_B];

  logic [HG_PORTS-1:0] walk_done;
  logic                walk_repaired;

  assign walk_repaired = repair_respond && repair_q.walk;

  always_comb begin
    walk_done = '0;
    if (walk_normal) begin
      walk_done[stage2_q[COPY_B].tag] = 1'b1;
    end else if (walk_repaired) begin
      walk_done[repair_q.tag] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_rsp_valid_o   <= '0;
      walk_rsp_next_o    <= '0;
      walk_rsp_broken_o  <= 1'b0;
      walk_outstanding_q <= '0;
    end else begin
      walk_rsp_valid_o   <= walk_done;
      walk_rsp_next_o    <= walk_repaired ? repair_value_q : decoded[COPY_B];
      walk_rsp_broken_o  <= walk_repaired && repair_broken;
      walk_outstanding_q <= (walk_outstanding_q | walk_grant) & ~walk_done;
    end
  end

  `HG_INVARIANT(a_repair_queue_bounded, clk_i, rst_ni,
                queue_count_q <= (QUEUE_PTR_W + 1)'(REPAIR_DEPTH))
  `HG_INVARIANT(a_repair_read_port_idle, clk_i, rst_ni,
                repair_state_q != REPAIR_READ || (!pop_fire && !walk_q.valid))
  `HG_INVARIANT(a_one_pop_response, clk_i, rst_ni,
                !(pop_normal && repair_respond && !repair_q.walk))
  `HG_INVARIANT(a_one_walk_response, clk_i, rst_ni,
                !(walk_normal && repair_respond && repair_q.walk))
  `HG_INVARIANT(a_splice_write_allowed, clk_i, rst_ni, !splice_wr_i || splice_wr_free_o)
  `HG_INVARIANT(a_init_alone, clk_i, rst_ni, !(init_wr_i && alloc_wr_i))
  `HG_ASSERT(a_walk_one_outstanding, clk_i, rst_ni, (walk_grant & walk_outstanding_q) == '0)
  `HG_INVARIANT(a_queue_valid, clk_i, rst_ni, $countones(queue_valid_q) == 32'(queue_count_q))

  // a repair write leaves no other repair of the same cell queued
`ifndef SYNTHESIS
  logic repair_again;

  always_comb begin
    repair_again = 1'b0;
    for (int unsigned slot = 0; slot < REPAIR_DEPTH; slot++) begin
      if (queue_valid_q[slot] && !queue_q[slot].duplicate
          && queue_q[slot].address == repair_q.address) begin
        repair_again = 1'b1;
      end
    end
  end

  `HG_INVARIANT(a_one_repair_per_error, clk_i, rst_ni, !repair_write || !repair_again)
`endif

endmodule
