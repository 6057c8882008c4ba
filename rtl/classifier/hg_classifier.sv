module hg_classifier
  import hg_pkg::*;
  import hg_cuckoo_pkg::*;
#(
    parameter int unsigned BUCKETS   = HG_BUCKETS,
    parameter int unsigned STREAMS   = HG_STREAMS,
    parameter int unsigned MAX_MOVES = 16,
    parameter int unsigned MAX_TRIES = 8,
    parameter int unsigned ENTRIES   = HG_BUCKET_ENTRIES
) (
    input  logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input  logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    output logic init_done_o,

    input  logic           [HG_PORTS-1:0] lookup_valid_i,
    output logic           [HG_PORTS-1:0] lookup_ready_o,
    input  hg_lookup_req_t [HG_PORTS-1:0] lookup_req_i,
    output logic           [HG_PORTS-1:0] lookup_rsp_valid_o,
    output hg_lookup_rsp_t                lookup_rsp_o,

    input  logic          table_req_valid_i,
    output logic          table_req_ready_o,
    input  hg_table_req_t table_req_i,
    output logic          table_rsp_valid_o,
    output hg_table_rsp_t table_rsp_o,

    input  logic           [1:0] stream_rd_valid_i,
    output logic           [1:0] stream_rd_grant_o,
    input  hg_stream_rd_t  [1:0] stream_rd_i,
    output logic           [1:0] stream_rd_rsp_valid_o,
    output hg_stream_rec_t       stream_rd_rsp_o
);

  `include "hg_assert.svh"

  localparam int unsigned BUCKET_W = (BUCKETS > 1) ? $clog2(BUCKETS) : 1;
  localparam int unsigned STREAM_ADDR_W = (STREAMS > 1) ? $clog2(STREAMS) : 1;
  localparam int unsigned INIT_COUNT = (BUCKETS > STREAMS) ? BUCKETS : STREAMS;
  localparam int unsigned INIT_W = $clog2(INIT_COUNT);
  localparam int unsigned BUCKET_BITS = ENTRIES * HG_ENTRY_W;

  typedef hg_cuckoo_entry_t [ENTRIES-1:0] bucket_data_t;

  // initialization sweep
  logic              init_done_q;
  logic [INIT_W-1:0] init_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q  <= 1'b0;
      init_index_q <= '0;
    end else if (!init_done_q) begin
      init_index_q <= init_index_q + 1'b1;
      if (init_index_q == INIT_W'(INIT_COUNT - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // lookup pipeline
  logic                                             lookup_way_rd_en;
  logic           [      HG_WAYS-1:0][BUCKET_W-1:0] lookup_way_rd_addr;
  logic                                             lookup_stream_rd_en;
  logic                                             lookup_stream_rd_bank;
  logic           [STREAM_ADDR_W-1:0]               lookup_stream_rd_addr;
  bucket_data_t   [      HG_WAYS-1:0]               way_rd_data;
  hg_stream_rec_t                                   stream_rd_data;

  hg_cuckoo_lookup #(
      .BUCKETS(BUCKETS),
      .STREAMS(STREAMS),
      .ENTRIES(ENTRIES)
  ) u_lookup (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .enable_i          (init_done_q),
      .lookup_valid_i    (lookup_valid_i),
      .lookup_ready_o    (lookup_ready_o),
      .lookup_req_i      (lookup_req_i),
      .lookup_rsp_valid_o(lookup_rsp_valid_o),
      .lookup_rsp_o      (lookup_rsp_o),
      .way_rd_en_o       (lookup_way_rd_en),
      .way_rd_addr_o     (lookup_way_rd_addr),
      .way_rd_data_i     (way_rd_data),
      .stream_rd_en_o    (lookup_stream_rd_en),
      .stream_rd_bank_o  (lookup_stream_rd_bank),
      .stream_rd_addr_o  (lookup_stream_rd_addr),
      .stream_rd_data_i  (stream_rd_data)
  );

  // table engine
  logic           [      HG_WAYS-1:0]               engine_way_rd_req;
  logic           [      HG_WAYS-1:0][BUCKET_W-1:0] engine_way_rd_addr;
  logic           [      HG_WAYS-1:0]               engine_way_wr_en;
  logic           [     BUCKET_W-1:0]               engine_way_wr_addr;
  bucket_data_t                                     engine_way_wr_data;
  logic                                             engine_stream_rd_req;
  logic                                             engine_stream_rd_bank;
  logic           [STREAM_ADDR_W-1:0]               engine_stream_rd_addr;
  logic           [              1:0]               engine_stream_wr_en;
  logic           [STREAM_ADDR_W-1:0]               engine_stream_wr_addr;
  hg_stream_rec_t                                   engine_stream_wr_data;

  hg_cuckoo_insert #(
      .BUCKETS  (BUCKETS),
      .STREAMS  (STREAMS),
      .ENTRIES  (ENTRIES),
      .MAX_MOVES(MAX_MOVES),
      .MAX_TRIES(MAX_TRIES)
  ) u_insert (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .enable_i         (init_done_q),
      .table_req_valid_i(table_req_valid_i),
      .table_req_ready_o(table_req_ready_o),
      .table_req_i      (table_req_i),
      .table_rsp_valid_o(table_rsp_valid_o),
      .table_rsp_o      (table_rsp_o),
      .way_rd_req_o     (engine_way_rd_req),
      .way_rd_addr_o    (engine_way_rd_addr),
      .way_rd_grant_i   (!lookup_way_rd_en),
      .way_rd_data_i    (way_rd_data),
      .way_wr_en_o      (engine_way_wr_en),
      .way_wr_addr_o    (engine_way_wr_addr),
      .way_wr_data_o    (engine_way_wr_data),
      .stream_rd_req_o  (engine_stream_rd_req),
      .stream_rd_grant_i(!lookup_stream_rd_en),
      .stream_rd_bank_o (engine_stream_rd_bank),
      .stream_rd_addr_o (engine_stream_rd_addr),
      .stream_rd_data_i (stream_rd_data),
      .stream_wr_en_o   (engine_stream_wr_en),
      .stream_wr_addr_o (engine_stream_wr_addr),
      .stream_wr_data_o (engine_stream_wr_data)
  );

  // cuckoo ways, lookups first
  for (genvar way = 0; way < HG_WAYS; way++) begin : g_way
    logic                   rd_en;
    logic [   BUCKET_W-1:0] rd_addr;
    logic                   wr_en;
    logic [   BUCKET_W-1:0] wr_addr;
    logic [BUCKET_BITS-1:0] wr_data;
    logic [BUCKET_BITS-1:0] rd_data;

    assign rd_en   = lookup_way_rd_en || engine_way_rd_req[way];
    assign rd_addr = lookup_way_rd_en ? lookup_way_rd_addr[way] : engine_way_rd_addr[way];
    assign wr_en   = init_done_q ? engine_way_wr_en[way] : (32'(init_index_q) < BUCKETS);
    assign wr_addr = init_done_q ? engine_way_wr_addr : init_index_q[BUCKET_W-1:0];
    assign wr_data = init_done_q ? engine_way_wr_data : '0;

    hg_ram_1r1w #(
        .DEPTH(BUCKETS),
        .WIDTH(BUCKET_BITS)
    ) u_ram (
        .clk_i    (clk_i),
        .wr_en_i  (wr_en),
        .wr_addr_i(wr_addr),
        .wr_data_i(wr_data),
        .rd_en_i  (rd_en),
        .rd_addr_i(rd_addr),
        .rd_data_o(rd_data)
    );

    assign way_rd_data[way] = bucket_data_t'(rd_data);
  end

  // stream table, lookups first
  logic                               stream_rd_en;
  logic                               stream_rd_bank;
  logic           [STREAM_ADDR_W-1:0] stream_rd_addr;
  logic           [              1:0] stream_wr_en;
  logic           [STREAM_ADDR_W-1:0] stream_wr_addr;
  hg_stream_rec_t                     stream_wr_data;

  assign stream_rd_en   = lookup_stream_rd_en || engine_stream_rd_req;
  assign stream_rd_bank = lookup_stream_rd_en ? lookup_stream_rd_bank : engine_stream_rd_bank;
  assign stream_rd_addr = lookup_stream_rd_en ? lookup_stream_rd_addr : engine_stream_rd_addr;
  assign stream_wr_en   = init_done_q ? engine_stream_wr_en : {2{32'(init_index_q) < STREAMS}};
  assign stream_wr_addr = init_done_q ? engine_stream_wr_addr : init_index_q[STREAM_ADDR_W-1:0];
  assign stream_wr_data = init_done_q ? engine_stream_wr_data : '0;

  // low-priority reads take a bank that lookups and commands leave idle
  logic                               aux_rd_en;
  logic                               aux_rd_bank;
  logic           [STREAM_ADDR_W-1:0] aux_rd_addr;
  hg_stream_rec_t                     aux_rd_data;
  logic           [              1:0] aux_eligible;
  logic           [              1:0] aux_grant;
  logic                               aux_turn_q;
  logic           [              1:0] aux_grant_q;
  logic           [              1:0] aux_rsp_valid_q;
  hg_stream_rec_t                     aux_rsp_q;

  for (genvar requester = 0; requester < 2; requester++) begin : g_aux_eligible
    assign aux_eligible[requester] = init_done_q && stream_rd_valid_i[requester]
        && !(stream_rd_en && stream_rd_bank == stream_rd_i[requester].bank);
  end

  // round robin between the validator and the scrubber
  always_comb begin
    aux_grant = '0;
    if (aux_eligible[0] && (!aux_eligible[1] || !aux_turn_q)) begin
      aux_grant[0] = 1'b1;
    end else if (aux_eligible[1]) begin
      aux_grant[1] = 1'b1;
    end
  end

  assign aux_rd_en = aux_grant != '0;
  assign aux_rd_bank = aux_grant[1] ? stream_rd_i[1].bank : stream_rd_i[0].bank;
  assign aux_rd_addr = aux_grant[1] ? stream_rd_i[1].stream[STREAM_ADDR_W-1:0]
                                    : stream_rd_i[0].stream[STREAM_ADDR_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aux_turn_q      <= 1'b0;
      aux_grant_q     <= '0;
      aux_rsp_valid_q <= '0;
      aux_rsp_q       <= '0;
    end else begin
      if (aux_rd_en) begin
        aux_turn_q <= aux_grant[0];
      end
      aux_grant_q     <= aux_grant;
      aux_rsp_valid_q <= aux_grant_q;
      if (aux_grant_q != '0) begin
        aux_rsp_q <= aux_rd_data;
      end
    end
  end

  assign stream_rd_grant_o     = aux_grant;
  assign stream_rd_rsp_valid_o = aux_rsp_valid_q;
  assign stream_rd_rsp_o       = aux_rsp_q;

  hg_stream_table #(
      .STREAMS(STREAMS)
  ) u_stream_table (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rd_en_i      (stream_rd_en),
      .rd_bank_i    (stream_rd_bank),
      .rd_addr_i    (stream_rd_addr),
      .rd_data_o    (stream_rd_data),
      .aux_rd_en_i  (aux_rd_en),
      .aux_rd_bank_i(aux_rd_bank),
      .aux_rd_addr_i(aux_rd_addr),
      .aux_rd_data_o(aux_rd_data),
      .wr_en_i      (stream_wr_en),
      .wr_addr_i    (stream_wr_addr),
      .wr_data_i    (stream_wr_data)
  );

  `HG_ASSERT(a_init_done_holds, clk_i, rst_ni, init_done_q |=> init_done_q)
  `HG_ASSERT(a_no_table_before_init, clk_i, rst_ni, init_done_q || !table_req_ready_o)
  `HG_INVARIANT(a_aux_one_grant, clk_i, rst_ni, aux_grant != 2'b11)
  `HG_INVARIANT(a_aux_grant_requested, clk_i, rst_ni, (aux_grant & ~stream_rd_valid_i) == '0)
  `HG_ASSERT(a_aux_rsp_follows_grant, clk_i, rst_ni,
             aux_grant != '0 |=> ##1 stream_rd_rsp_valid_o == $past(aux_grant, 2))
  `HG_ASSERT(a_engine_quiet_during_init, clk_i, rst_ni,
             init_done_q || (engine_way_wr_en == '0 && engine_stream_wr_en == '0))

endmodule
