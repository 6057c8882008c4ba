module hg_cuckoo_lookup
  import hg_pkg::*;
  import hg_cuckoo_pkg::*;
#(
    parameter int unsigned BUCKETS = HG_BUCKETS,
    parameter int unsigned STREAMS = HG_STREAMS,
    parameter int unsigned ENTRIES = HG_BUCKET_ENTRIES,
    localparam int unsigned BUCKET_W = (BUCKETS > 1) ? $clog2(BUCKETS) : 1,
    localparam int unsigned STREAM_ADDR_W = (STREAMS > 1) ? $clog2(STREAMS) : 1
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic enable_i,

    input  logic           [HG_PORTS-1:0] lookup_valid_i,
    output logic           [HG_PORTS-1:0] lookup_ready_o,
    input  hg_lookup_req_t [HG_PORTS-1:0] lookup_req_i,
    output logic           [HG_PORTS-1:0] lookup_rsp_valid_o,
    output hg_lookup_rsp_t                lookup_rsp_o,

    output logic                                         way_rd_en_o,
    output logic             [HG_WAYS-1:0][BUCKET_W-1:0] way_rd_addr_o,
    input  hg_cuckoo_entry_t [HG_WAYS-1:0][ ENTRIES-1:0] way_rd_data_i,

    output logic                               stream_rd_en_o,
    output logic                               stream_rd_bank_o,
    output logic           [STREAM_ADDR_W-1:0] stream_rd_addr_o,
    input  hg_stream_rec_t                     stream_rd_data_i
);

  `include "hg_assert.svh"

  typedef struct packed {
    hg_port_t       port;
    logic           epoch;
    hg_cuckoo_key_t key;
    logic [2:0]     pcp;
    logic           short_header;
  } context_t;

  typedef struct packed {
    hg_port_t   port;
    hg_vid_t    vid;
    logic [2:0] pcp;
    logic       hit;
    hg_stream_t stream;
  } result_t;

  // round-robin arbiter
  hg_port_t                last_port_q;
  logic     [HG_PORTS-1:0] grant;
  hg_port_t                grant_port;
  logic                    grant_any;

  always_comb begin
    grant      = '0;
    grant_port = '0;
    grant_any  = 1'b0;
    for (int unsigned port = 0; port < HG_PORTS; port++) begin
      if (!grant_any && lookup_valid_i[port] && hg_port_t'(port) > last_port_q) begin
        grant[port] = 1'b1;
        grant_port  = hg_port_t'(port);
        grant_any   = 1'b1;
      end
    end
    for (int unsigned port = 0; port < HG_PORTS; port++) begin
      if (!grant_any && lookup_valid_i[port]) begin
        grant[port] = 1'b1;
        grant_port  = hg_port_t'(port);
        grant_any   = 1'b1;
      end
    end
    if (!enable_i) begin
      grant     = '0;
      grant_any = 1'b0;
    end
  end

  assign lookup_ready_o = grant;

  // accepted request
  logic           accept_valid_q;
  hg_lookup_req_t accept_req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_port_q    <= '0;
      accept_valid_q <= 1'b0;
      accept_req_q   <= '0;
    end else begin
      accept_valid_q <= grant_any;
      if (grant_any) begin
        last_port_q  <= grant_port;
        accept_req_q <= lookup_req_i[grant_port];
      end
    end
  end

  // parse
  hg_cuckoo_key_t       parsed_key;
  logic           [2:0] parsed_pcp;
  logic                 parsed_short;

  hg_header_parser u_parser (
      .header_i      (accept_req_q.header),
      .header_bytes_i(accept_req_q.header_bytes),
      .default_vid_i (accept_req_q.default_vid),
      .key_o         (parsed_key),
      .pcp_o         (parsed_pcp),
      .short_o       (parsed_short)
  );

  logic     parse_valid_q;
  context_t parse_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parse_valid_q <= 1'b0;
      parse_q       <= '0;
    end else begin
      parse_valid_q <= accept_valid_q;
      if (accept_valid_q) begin
        parse_q.port         <= accept_req_q.port;
        parse_q.epoch        <= accept_req_q.epoch;
        parse_q.key          <= parsed_key;
        parse_q.pcp          <= parsed_pcp;
        parse_q.short_header <= parsed_short;
      end
    end
  end

  // hash both ways
  logic                                 hash_valid_q;
  context_t                             hash_q;
  logic     [HG_WAYS-1:0][BUCKET_W-1:0] bucket_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hash_valid_q <= 1'b0;
      hash_q       <= '0;
      bucket_q     <= '0;
    end else begin
      hash_valid_q <= parse_valid_q;
      if (parse_valid_q) begin
        hash_q <= parse_q;
        for (int unsigned way = 0; way < HG_WAYS; way++) begin
          bucket_q[way] <= BUCKET_W'(hg_cuckoo_hash(1'(way), parse_q.key));
        end
      end
    end
  end

  assign way_rd_en_o   = hash_valid_q;
  assign way_rd_addr_o = bucket_q;

  // compare eight entries
  logic     read_valid_q;
  context_t read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_q       <= '0;
    end else begin
      read_valid_q <= hash_valid_q;
      if (hash_valid_q) begin
        read_q <= hash_q;
      end
    end
  end

  logic       [HG_WAYS-1:0][ENTRIES-1:0] match;
  logic                                  match_any;
  hg_stream_t                            match_stream;

  always_comb begin
    match_stream = '0;
    for (int unsigned way = 0; way < HG_WAYS; way++) begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        match[way][entry] = way_rd_data_i[way][entry].valid
            && way_rd_data_i[way][entry].key == read_q.key;
        match_stream |= match[way][entry] ? way_rd_data_i[way][entry].stream : '0;
      end
    end
    match_any = |match && !read_q.short_header;
  end

  logic    compare_valid_q;
  logic    compare_epoch_q;
  result_t compare_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_valid_q <= 1'b0;
      compare_epoch_q <= 1'b0;
      compare_q       <= '0;
    end else begin
      compare_valid_q <= read_valid_q;
      if (read_valid_q) begin
        compare_epoch_q  <= read_q.epoch;
        compare_q.port   <= read_q.port;
        compare_q.vid    <= read_q.key.vid;
        compare_q.pcp    <= read_q.pcp;
        compare_q.hit    <= match_any;
        compare_q.stream <= match_any ? match_stream : '0;
      end
    end
  end

  // stream record of the frame's epoch
  assign stream_rd_en_o   = compare_valid_q && compare_q.hit;
  assign stream_rd_bank_o = compare_epoch_q;
  assign stream_rd_addr_o = STREAM_ADDR_W'(compare_q.stream);

  logic    record_valid_q;
  result_t record_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_valid_q <= 1'b0;
      record_q       <= '0;
    end else begin
      record_valid_q <= compare_valid_q;
      if (compare_valid_q) begin
        record_q <= compare_q;
      end
    end
  end

  // response
  logic           [HG_PORTS-1:0] rsp_valid_q;
  hg_lookup_rsp_t                rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= '0;
      rsp_q       <= '0;
    end else begin
      rsp_valid_q <= '0;
      if (record_valid_q) begin
        rsp_valid_q[record_q.port] <= 1'b1;
        rsp_q.port                 <= record_q.port;
        rsp_q.hit                  <= record_q.hit;
        rsp_q.stream               <= record_q.stream;
        rsp_q.rec                  <= record_q.hit ? stream_rd_data_i : '0;
        rsp_q.vid                  <= record_q.vid;
        rsp_q.pcp                  <= record_q.pcp;
      end
    end
  end

  assign lookup_rsp_valid_o = rsp_valid_q;
  assign lookup_rsp_o       = rsp_q;

  `HG_ASSERT(a_one_grant, clk_i, rst_ni, $onehot0(lookup_ready_o))
  `HG_ASSERT(a_grant_valid, clk_i, rst_ni, (lookup_ready_o & ~lookup_valid_i) == '0)
  `HG_ASSERT(a_no_grant_before_init, clk_i, rst_ni, enable_i || lookup_ready_o == '0)
  `HG_ASSERT(a_port_field, clk_i, rst_ni, !grant_any || lookup_req_i[grant_port].port == grant_port)
  `HG_ASSERT(a_one_response, clk_i, rst_ni, $onehot0(lookup_rsp_valid_o))
  `HG_ASSERT(a_response_port, clk_i, rst_ni,
             lookup_rsp_valid_o == '0 || lookup_rsp_valid_o[lookup_rsp_o.port])

  // a key being moved sits in two entries, both with the same stream
  for (genvar way = 0; way < HG_WAYS; way++) begin : g_copy_check
    for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
      `HG_ASSERT(
          a_copies_agree, clk_i, rst_ni,
          !(read_valid_q && match[way][entry]) || way_rd_data_i[way][entry].stream == match_stream)
    end
  end

  for (genvar port = 0; port < HG_PORTS; port++) begin : g_port_check
    `HG_ASSERT(a_request_held, clk_i, rst_ni,
               lookup_valid_i[port] && !lookup_ready_o[port] |=> lookup_valid_i[port])
  end

endmodule
