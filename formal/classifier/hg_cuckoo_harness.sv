module hg_cuckoo_harness
  import hg_pkg::*;
  import hg_cuckoo_pkg::*;
#(
    parameter int unsigned BUCKETS = 2,
    parameter int unsigned ENTRIES = 2,
    parameter int unsigned MAX_MOVES = 4,
    parameter int unsigned MAX_TRIES = 2,
    parameter int unsigned KEY_BITS = 4,
    parameter int unsigned STREAM_BITS = 2,
    localparam int unsigned STREAMS = 2,
    localparam int unsigned BUCKET_W = (BUCKETS > 1) ? $clog2(BUCKETS) : 1,
    localparam int unsigned STREAM_ADDR_W = 1
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic                           table_req_valid_i,
    input hg_table_op_e                   table_op_i,
    input logic         [   KEY_BITS-1:0] table_key_i,
    input logic         [STREAM_BITS-1:0] table_stream_i,
    input logic                           way_rd_grant_i,
    input logic                           stream_rd_grant_i,

    // sampled while in reset: the watched key and the starting table
    input logic [KEY_BITS-1:0]                                                   watch_key_i,
    input logic [ HG_WAYS-1:0][BUCKETS-1:0][ENTRIES-1:0][KEY_BITS+STREAM_BITS:0] start_table_i,

    output logic table_req_ready_o,
    output logic watch_present_o,
    output logic table_rsp_valid_o
);

  `include "hg_assert.svh"

  // keys are the low bits of the MAC address with VID 0, which keeps the proof small
  typedef struct packed {
    logic                   valid;
    logic [KEY_BITS-1:0]    key;
    logic [STREAM_BITS-1:0] stream;
  } small_entry_t;

  typedef small_entry_t [ENTRIES-1:0] small_bucket_t;
  typedef small_bucket_t [HG_WAYS-1:0][BUCKETS-1:0] small_table_t;
  typedef hg_cuckoo_entry_t [ENTRIES-1:0] bucket_data_t;

  function automatic hg_cuckoo_key_t widen_key(logic [KEY_BITS-1:0] key);
    return '{mac: hg_mac_addr_t'(key), vid: '0};
  endfunction

  function automatic bucket_data_t widen(small_bucket_t bucket);
    bucket_data_t result;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      result[entry].valid  = bucket[entry].valid;
      result[entry].key    = widen_key(bucket[entry].key);
      result[entry].stream = hg_stream_t'(bucket[entry].stream);
    end
    return result;
  endfunction

  function automatic small_bucket_t narrow(bucket_data_t bucket);
    small_bucket_t result;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      result[entry].valid  = bucket[entry].valid;
      result[entry].key    = bucket[entry].key.mac[KEY_BITS-1:0];
      result[entry].stream = bucket[entry].stream[STREAM_BITS-1:0];
    end
    return result;
  endfunction

  function automatic logic narrow_fits(bucket_data_t bucket);
    logic fits;
    fits = 1'b1;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (bucket[entry] != widen(narrow(bucket)) [entry]) begin
        fits = 1'b0;
      end
    end
    return fits;
  endfunction

  function automatic logic [BUCKET_W-1:0] bucket_of(logic way, logic [KEY_BITS-1:0] key);
    return BUCKET_W'(hg_cuckoo_hash(way, widen_key(key)));
  endfunction

  function automatic logic holds(small_table_t contents, logic [KEY_BITS-1:0] key,
                                 logic [STREAM_BITS-1:0] stream);
    logic found;
    found = 1'b0;
    for (int way = 0; way < HG_WAYS; way++) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (contents[way][bucket_of(
                1'(way), key
            )][entry] == small_entry_t
'{valid: 1'b1, key: key, stream: stream}
            ) begin
          found = 1'b1;
        end
      end
    end
    return found;
  endfunction

  // engine under test
  hg_table_req_t                                    table_req;
  hg_table_rsp_t                                    table_rsp;
  logic           [      HG_WAYS-1:0]               way_rd_req;
  logic           [      HG_WAYS-1:0][BUCKET_W-1:0] way_rd_addr;
  bucket_data_t   [      HG_WAYS-1:0]               way_rd_data;
  logic           [      HG_WAYS-1:0]               way_wr_en;
  logic           [     BUCKET_W-1:0]               way_wr_addr;
  bucket_data_t                                     way_wr_data;
  logic                                             stream_rd_req;
  logic                                             stream_rd_bank;
  logic           [STREAM_ADDR_W-1:0]               stream_rd_addr;
  logic           [              1:0]               stream_wr_en;
  logic           [STREAM_ADDR_W-1:0]               stream_wr_addr;
  hg_stream_rec_t                                   stream_wr_data;

  always_comb begin
    table_req        = '0;
    table_req.op     = table_op_i;
    table_req.mac    = widen_key(table_key_i).mac;
    table_req.stream = hg_stream_t'(table_stream_i);
  end

  hg_cuckoo_insert #(
      .BUCKETS  (BUCKETS),
      .STREAMS  (STREAMS),
      .ENTRIES  (ENTRIES),
      .MAX_MOVES(MAX_MOVES),
      .MAX_TRIES(MAX_TRIES)
  ) u_insert (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .enable_i         (1'b1),
      .table_req_valid_i(table_req_valid_i),
      .table_req_ready_o(table_req_ready_o),
      .table_req_i      (table_req),
      .table_rsp_valid_o(table_rsp_valid_o),
      .table_rsp_o      (table_rsp),
      .way_rd_req_o     (way_rd_req),
      .way_rd_addr_o    (way_rd_addr),
      .way_rd_grant_i   (way_rd_grant_i),
      .way_rd_data_i    (way_rd_data),
      .way_wr_en_o      (way_wr_en),
      .way_wr_addr_o    (way_wr_addr),
      .way_wr_data_o    (way_wr_data),
      .stream_rd_req_o  (stream_rd_req),
      .stream_rd_grant_i(stream_rd_grant_i),
      .stream_rd_bank_o (stream_rd_bank),
      .stream_rd_addr_o (stream_rd_addr),
      .stream_rd_data_i ('0),
      .stream_wr_en_o   (stream_wr_en),
      .stream_wr_addr_o (stream_wr_addr),
      .stream_wr_data_o (stream_wr_data)
  );

  // both ways as registers, with the read timing of the RAM wrapper
  small_table_t                start_table;
  small_table_t                table_q;
  small_bucket_t [HG_WAYS-1:0] read_q;

  assign start_table = start_table_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      table_q <= start_table;
    end else begin
      for (int way = 0; way < HG_WAYS; way++) begin
        if (way_wr_en[way]) begin
          table_q[way][way_wr_addr] <= narrow(way_wr_data);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int way = 0; way < HG_WAYS; way++) begin
      if (way_rd_req[way] && way_rd_grant_i) begin
        read_q[way] <= table_q[way][way_rd_addr[way]];
      end
    end
  end

  for (genvar way = 0; way < HG_WAYS; way++) begin : g_read
    assign way_rd_data[way] = widen(read_q[way]);
  end

  // the watched key as the command sequence defines it
  logic         [   KEY_BITS-1:0] watch_key_q;
  logic                           watch_present_q;
  logic         [STREAM_BITS-1:0] watch_stream_q;
  hg_table_op_e                   command_op_q;
  logic         [STREAM_BITS-1:0] command_stream_q;
  logic                           command_watched_q;
  logic                           command_present_q;
  small_table_t                   command_table_q;
  logic                           accept;

  assign accept = table_req_valid_i && table_req_ready_o;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watch_key_q       <= watch_key_i;
      watch_present_q   <= 1'b0;
      watch_stream_q    <= '0;
      command_op_q      <= HG_TBL_LOOKUP;
      command_stream_q  <= '0;
      command_watched_q <= 1'b0;
      command_present_q <= 1'b0;
      command_table_q   <= start_table;
      for (int way = 0; way < HG_WAYS; way++) begin
        for (int entry = 0; entry < ENTRIES; entry++) begin
          if (start_table[way][bucket_of(
                  1'(way), watch_key_i
              )][entry].valid && start_table[way][bucket_of(
                  1'(way), watch_key_i
              )][entry].key == watch_key_i) begin
            watch_present_q <= 1'b1;
            watch_stream_q  <= start_table[way][bucket_of(1'(way), watch_key_i)][entry].stream;
          end
        end
      end
    end else begin
      // the next command can start in the cycle of a response
      if (table_rsp_valid_o && command_watched_q && command_op_q == HG_TBL_INSERT
          && table_rsp.status == HG_TBL_OK) begin
        watch_present_q <= 1'b1;
        watch_stream_q  <= command_stream_q;
      end
      if (accept) begin
        command_op_q      <= table_op_i;
        command_stream_q  <= table_stream_i;
        command_watched_q <= table_key_i == watch_key_q;
        command_present_q <= watch_present_q;
        command_table_q   <= table_q;
        // a delete hides the key from the cycle it starts
        if (table_key_i == watch_key_q && table_op_i == HG_TBL_DELETE) begin
          watch_present_q <= 1'b0;
        end
      end
    end
  end

  assign watch_present_o = watch_present_q;

  logic watch_stored;
  logic unchanged;
  logic lookup_answer_ok;
  logic insert_answer_ok;
  logic write_fits;

  assign watch_stored = holds(table_q, watch_key_q, watch_stream_q);
  assign unchanged = table_q == command_table_q;
  assign write_fits = narrow_fits(way_wr_data);

  assign lookup_answer_ok = !(command_watched_q && command_present_q && command_op_q == HG_TBL_LOOKUP)
      || (table_rsp.status == HG_TBL_OK && table_rsp.stream == hg_stream_t'(watch_stream_q));
  assign insert_answer_ok = !(command_watched_q && command_present_q && command_op_q == HG_TBL_INSERT)
      || table_rsp.status == HG_TBL_EXISTS;

  `HG_INVARIANT(a_present_key_stored, clk_i, rst_ni, !watch_present_q || watch_stored)
  `HG_INVARIANT(a_failed_command_changes_nothing, clk_i, rst_ni,
                !table_rsp_valid_o || table_rsp.status == HG_TBL_OK || unchanged)
  `HG_INVARIANT(a_lookup_finds_present_key, clk_i, rst_ni, !table_rsp_valid_o || lookup_answer_ok)
  `HG_INVARIANT(a_insert_sees_present_key, clk_i, rst_ni, !table_rsp_valid_o || insert_answer_ok)
  `HG_INVARIANT(a_write_fits, clk_i, rst_ni, way_wr_en == '0 || write_fits)

  `HG_ASSERT(a_present_key_stored_sva, clk_i, rst_ni, watch_present_q |-> watch_stored)
  `HG_ASSERT(a_failed_command_changes_nothing_sva, clk_i, rst_ni,
             table_rsp_valid_o && table_rsp.status != HG_TBL_OK |-> unchanged)
  `HG_ASSERT(a_lookup_finds_present_key_sva, clk_i, rst_ni, table_rsp_valid_o |-> lookup_answer_ok)
  `HG_ASSERT(a_insert_sees_present_key_sva, clk_i, rst_ni, table_rsp_valid_o |-> insert_answer_ok)

`ifdef FORMAL
  // a starting table that insertions could have built: every key in one of its own buckets, once
  logic start_consistent;

  always_comb begin
    start_consistent = 1'b1;
    for (int way = 0; way < HG_WAYS; way++) begin
      for (int bucket = 0; bucket < BUCKETS; bucket++) begin
        for (int entry = 0; entry < ENTRIES; entry++) begin
          if (start_table[way][bucket][entry].valid && bucket_of(
                  1'(way), start_table[way][bucket][entry].key
              ) != BUCKET_W'(bucket)) begin
            start_consistent = 1'b0;
          end
          for (int other_way = 0; other_way < HG_WAYS; other_way++) begin
            for (int other_bucket = 0; other_bucket < BUCKETS; other_bucket++) begin
              for (int other_entry = 0; other_entry < ENTRIES; other_entry++) begin
                if ((way != other_way || bucket != other_bucket || entry != other_entry)
                    && start_table[way][bucket][entry].valid
                    && start_table[other_way][other_bucket][other_entry].valid
                    && start_table[way][bucket][entry].key
                       == start_table[other_way][other_bucket][other_entry].key) begin
                  start_consistent = 1'b0;
                end
              end
            end
          end
        end
      end
    end
  end

  // reset in the first cycle only, so the starting table is loaded once
  logic formal_first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    formal_first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !formal_first_q);
    if (formal_first_q) begin
      assume (start_consistent);
    end
  end

  // way writes of the running command
  logic [2:0] command_writes_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || accept) begin
      command_writes_q <= '0;
    end else if (way_wr_en != '0 && command_writes_q != '1) begin
      command_writes_q <= command_writes_q + 1'b1;
    end
  end

  // the watched key copied by a move of another insertion
  logic watch_moved_q;
  logic watch_written;

  always_comb begin
    watch_written = 1'b0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (way_wr_en != '0 && way_wr_data[entry].valid
          && way_wr_data[entry].key == widen_key(watch_key_q)) begin
        watch_written = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watch_moved_q <= 1'b0;
    end else if (watch_present_q && !command_watched_q && watch_written) begin
      watch_moved_q <= 1'b1;
    end
  end

  // the whole scenario: a present key moved, then looked up and found
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (table_rsp_valid_o && table_rsp.status == HG_TBL_OK && command_op_q == HG_TBL_INSERT
             && command_writes_q >= 3'd4);
      cover (table_rsp_valid_o && command_watched_q && command_present_q
             && command_op_q == HG_TBL_LOOKUP && watch_moved_q);
    end
  end
`endif

endmodule
