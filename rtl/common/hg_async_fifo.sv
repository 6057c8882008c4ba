module hg_async_fifo #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 64,
    parameter bit MARK_COUNT = 1'b0,
    localparam int unsigned ADDR_W = $clog2(DEPTH),
    localparam int unsigned PTR_W = ADDR_W + 1
) (
    input  logic             clk_wr_i,
    input  logic             rst_wr_ni,
    input  logic             wr_valid_i,
    output logic             wr_ready_o,
    input  logic [WIDTH-1:0] wr_data_i,
    input  logic             wr_mark_i,
    output logic             wr_active_o,

    input  logic             clk_rd_i,
    input  logic             rst_rd_ni,
    output logic             rd_valid_o,
    input  logic             rd_ready_i,
    output logic [WIDTH-1:0] rd_data_o,
    output logic             rd_active_o,
    output logic [PTR_W-1:0] rd_level_o,
    output logic [PTR_W-1:0] rd_marks_o
);

  `include "hg_assert.svh"

  // The link state crosses in fewer stages than the pointers, so a side
  // always sees its peer go down no later than the peer's pointer reset.
  localparam int unsigned LINK_STAGES = 2;
  localparam int unsigned PTR_STAGES = 3;
  localparam int unsigned MARK_STAGES = PTR_STAGES + 1;

  function automatic logic [PTR_W-1:0] to_gray(logic [PTR_W-1:0] value);
    return value ^ (value >> 1);
  endfunction

  function automatic logic [PTR_W-1:0] from_gray(logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] value;
    value[PTR_W-1] = gray[PTR_W-1];
    for (int i = PTR_W - 2; i >= 0; i--) begin
      value[i] = value[i+1] ^ gray[i];
    end
    return value;
  endfunction

  // two-sided reset
  logic [1:0] wr_link_state;
  logic [1:0] rd_link_state;
  logic       wr_side_rst_n;
  logic       rd_side_rst_n;
  logic       wr_active;
  logic       rd_active;

  hg_async_link #(
      .STAGES(LINK_STAGES)
  ) u_wr_link (
      .clk_i       (clk_wr_i),
      .rst_ni      (rst_wr_ni),
      .peer_state_i(rd_link_state),
      .state_o     (wr_link_state),
      .side_rst_no (wr_side_rst_n),
      .active_o    (wr_active)
  );

  hg_async_link #(
      .STAGES(LINK_STAGES)
  ) u_rd_link (
      .clk_i       (clk_rd_i),
      .rst_ni      (rst_rd_ni),
      .peer_state_i(wr_link_state),
      .state_o     (rd_link_state),
      .side_rst_no (rd_side_rst_n),
      .active_o    (rd_active)
  );

  // The side resets are flops of the link, so from a random initial state
  // they may read high until the first clock edge applies the domain reset.
  // Checks are also held off by the domain reset itself to avoid that edge.
  logic wr_check_n;
  logic rd_check_n;

  assign wr_check_n = rst_wr_ni && wr_side_rst_n;
  assign rd_check_n = rst_rd_ni && rd_side_rst_n;

  // storage, with the mark bit on top when marks are counted
  localparam int unsigned STORE_W = MARK_COUNT ? WIDTH + 1 : WIDTH;

  logic [STORE_W-1:0] store_word;
  logic [STORE_W-1:0] out_word;

  logic [  PTR_W-1:0] wr_bin_q;
  logic [  PTR_W-1:0] wr_gray_q;
  logic [  PTR_W-1:0] rd_gray_seen;
  logic               full;
  logic               push;
  logic [  PTR_W-1:0] rd_bin_q;
  logic [  PTR_W-1:0] rd_gray_q;
  logic [  PTR_W-1:0] wr_gray_seen;
  logic               stored_empty;
  logic               load;
  logic               pop;
  logic               out_valid_q;
  logic [  PTR_W-1:0] stored_level;

  // write side

  hg_sync_cell #(
      .WIDTH (PTR_W),
      .STAGES(PTR_STAGES)
  ) u_rd_ptr_sync (
      .clk_i (clk_wr_i),
      .rst_ni(wr_side_rst_n),
      .data_i(rd_gray_q),
      .data_o(rd_gray_seen)
  );

  assign full = wr_gray_q == {~rd_gray_seen[PTR_W-1-:2], rd_gray_seen[PTR_W-3:0]};
  assign wr_ready_o = wr_active && !full;
  assign wr_active_o = wr_active;
  assign push = wr_valid_i && wr_ready_o;

  always_ff @(posedge clk_wr_i or negedge wr_side_rst_n) begin
    if (!wr_side_rst_n) begin
      wr_bin_q  <= '0;
      wr_gray_q <= '0;
    end else if (push) begin
      wr_bin_q  <= wr_bin_q + 1'b1;
      wr_gray_q <= to_gray(wr_bin_q + 1'b1);
    end
  end

  // The RAM's read register is the output word. A slot is written only
  // after the read pointer that freed it has crossed, and read only after the
  // write pointer that filled it has crossed, so no word is written and read
  // in the same cycle of either clock.
  hg_ram_2clk #(
      .DEPTH(DEPTH),
      .WIDTH(STORE_W)
  ) u_storage (
      .clk_wr_i (clk_wr_i),
      .wr_en_i  (push),
      .wr_addr_i(wr_bin_q[ADDR_W-1:0]),
      .wr_data_i(store_word),
      .clk_rd_i (clk_rd_i),
      .rd_en_i  (load),
      .rd_addr_i(rd_bin_q[ADDR_W-1:0]),
      .rd_data_o(out_word)
  );

  // read side

  hg_sync_cell #(
      .WIDTH (PTR_W),
      .STAGES(PTR_STAGES)
  ) u_wr_ptr_sync (
      .clk_i (clk_rd_i),
      .rst_ni(rd_side_rst_n),
      .data_i(wr_gray_q),
      .data_o(wr_gray_seen)
  );

  assign stored_empty = rd_gray_q == wr_gray_seen;
  assign rd_valid_o = out_valid_q && rd_active;
  assign rd_data_o = out_word[WIDTH-1:0];
  assign rd_active_o = rd_active;
  assign pop = rd_valid_o && rd_ready_i;
  assign load = rd_active && !stored_empty && (!out_valid_q || pop);

  always_ff @(posedge clk_rd_i or negedge rd_side_rst_n) begin
    if (!rd_side_rst_n) begin
      rd_bin_q    <= '0;
      rd_gray_q   <= '0;
      out_valid_q <= 1'b0;
    end else begin
      if (load) begin
        rd_bin_q    <= rd_bin_q + 1'b1;
        rd_gray_q   <= to_gray(rd_bin_q + 1'b1);
        out_valid_q <= 1'b1;
      end else if (pop) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  assign stored_level = from_gray(wr_gray_seen) - rd_bin_q;
  assign rd_level_o   = rd_active ? stored_level + PTR_W'(out_valid_q) : '0;

  // frame marks
  if (MARK_COUNT) begin : g_marks
    logic [PTR_W-1:0] mark_bin_q;
    logic [PTR_W-1:0] mark_gray_q;
    logic [PTR_W-1:0] mark_gray_seen;
    logic [PTR_W-1:0] taken_q;

    always_ff @(posedge clk_wr_i or negedge wr_side_rst_n) begin
      if (!wr_side_rst_n) begin
        mark_bin_q  <= '0;
        mark_gray_q <= '0;
      end else if (push && wr_mark_i) begin
        mark_bin_q  <= mark_bin_q + 1'b1;
        mark_gray_q <= to_gray(mark_bin_q + 1'b1);
      end
    end

    // one stage more than the pointer, so a mark is never seen before its word
    hg_sync_cell #(
        .WIDTH (PTR_W),
        .STAGES(MARK_STAGES)
    ) u_mark_sync (
        .clk_i (clk_rd_i),
        .rst_ni(rd_side_rst_n),
        .data_i(mark_gray_q),
        .data_o(mark_gray_seen)
    );

    assign store_word = {wr_mark_i, wr_data_i};

    // the output word's mark is read only with a valid word
    always_ff @(posedge clk_rd_i or negedge rd_side_rst_n) begin
      if (!rd_side_rst_n) begin
        taken_q <= '0;
      end else if (pop && out_word[STORE_W-1]) begin
        taken_q <= taken_q + 1'b1;
      end
    end

    assign rd_marks_o = rd_active ? from_gray(mark_gray_seen) - taken_q : '0;

    `HG_ASSERT(a_mark_gray_one_bit, clk_wr_i, wr_check_n, $countones(
               mark_gray_q ^ $past(mark_gray_q)) <= 1)
  end else begin : g_no_marks
    logic unused_mark;

    assign store_word  = wr_data_i;
    assign rd_marks_o  = '0;
    assign unused_mark = wr_mark_i;
  end

  // checks
  `HG_INVARIANT(a_no_push_when_full, clk_wr_i, wr_check_n, !(push && full))
  `HG_INVARIANT(a_no_load_when_empty, clk_rd_i, rd_check_n, !(load && stored_empty))
  `HG_INVARIANT(a_no_pop_when_empty, clk_rd_i, rd_check_n, !(pop && !out_valid_q))
  `HG_ASSERT(a_wr_gray_one_bit, clk_wr_i, wr_check_n, $countones(wr_gray_q ^ $past(wr_gray_q))
             <= 1)
  `HG_ASSERT(a_rd_gray_one_bit, clk_rd_i, rd_check_n, $countones(rd_gray_q ^ $past(rd_gray_q))
             <= 1)
  `HG_ASSERT(a_level_bounded, clk_rd_i, rd_check_n, !rd_active || 32'(stored_level) <= DEPTH)
  `HG_ASSERT(a_wr_hold_data, clk_wr_i, wr_check_n,
             wr_valid_i && !wr_ready_o && wr_active |=> !wr_active || wr_valid_i)

  if (DEPTH < 4 || (1 << ADDR_W) != DEPTH) begin : g_bad_depth
    $error("hg_async_fifo: DEPTH must be a power of two of at least 4");
  end

endmodule
