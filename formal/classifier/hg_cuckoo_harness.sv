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

  `HG_ASSERT_IMPLIES(a_present_key_stored_sva, clk_i, rst_ni, watch_present_q, watch_stored)
  `HG_ASSERT_IMPLIES(a_failed_command_changes_nothing_sva, clk_i, rst_ni,
                     table_rsp_valid_o && table_rsp.status != HG_TBL_OK, unchanged)
  `HG_ASSERT_IMPLIES(a_lookup_finds_present_key_sva, clk_i, rst_ni, table_rsp_valid_o,
                     lookup_answer_ok)
  `HG_ASSERT_IMPLIES(a_insert_sees_present_key_sva, clk_i, rst_ni, table_rsp_valid_o,
                     insert_answer_ok)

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

  // a request is held until it is taken, as a_request_held of the engine requires
  logic request_waiting_q;

  always_ff @(posedge clk_i) begin
    request_waiting_q <= rst_ni && table_req_valid_i && !table_req_ready_o;
  end

  always_comb begin
    assume (rst_ni == !formal_first_q);
    if (formal_first_q) begin
      assume (start_consistent);
    end
    assume (!request_waiting_q || table_req_valid_i);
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

  // Induction invariants. The table stays consistent apart from the one
  // copy that a move leaves behind, the path registers describe the slots
  // that the moves will write, and every read returns the bucket as it is.
  localparam int unsigned PATH_LEN = MAX_MOVES + 1;
  localparam int unsigned SLOT_W = $clog2(ENTRIES);
  localparam logic [3:0] ST_IDLE = 4'd0;
  localparam logic [3:0] ST_HASH = 4'd1;
  localparam logic [3:0] ST_CAND_WAIT = 4'd3;
  localparam logic [3:0] ST_CAND_CHECK = 4'd4;
  localparam logic [3:0] ST_WALK_READ = 4'd5;
  localparam logic [3:0] ST_WALK_WAIT = 4'd6;
  localparam logic [3:0] ST_WALK_CHECK = 4'd7;
  localparam logic [3:0] ST_MOVE_READ = 4'd8;
  localparam logic [3:0] ST_MOVE_WRITE = 4'd9;
  localparam logic [3:0] ST_STREAM_WRITE = 4'd10;
  localparam logic [3:0] ST_STREAM_WAIT = 4'd12;

  function automatic small_entry_t narrow_entry(hg_cuckoo_entry_t entry);
    return
    '{
        valid: entry.valid,
        key: entry.key.mac[KEY_BITS-1:0],
        stream: entry.stream[STREAM_BITS-1:0]
    }
    ;
  endfunction

  function automatic logic entry_fits(hg_cuckoo_entry_t entry);
    return entry.key == widen_key(entry.key.mac[KEY_BITS-1:0]) &&
        entry.stream == hg_stream_t'(entry.stream[STREAM_BITS-1:0]);
  endfunction

  // engine registers
  logic             [         3:0]               state;
  logic             [         2:0]               depth;
  logic             [         2:0]               move;
  hg_table_req_t                                 request;
  logic             [ HG_WAYS-1:0][BUCKET_W-1:0] cand_bucket;
  logic             [PATH_LEN-1:0]               path_way;
  logic             [PATH_LEN-1:0][BUCKET_W-1:0] path_bucket;
  logic             [PATH_LEN-1:0][  SLOT_W-1:0] path_slot;
  hg_cuckoo_entry_t [PATH_LEN-1:0]               path_entry;
  logic                                          walk_way;
  logic             [BUCKET_W-1:0]               walk_bucket;

  assign state       = u_insert.state_q;
  assign depth       = u_insert.depth_q;
  assign move        = u_insert.move_q;
  assign request     = u_insert.req_q;
  assign cand_bucket = u_insert.cand_bucket_q;
  assign path_way    = u_insert.path_way_q;
  assign path_bucket = u_insert.path_bucket_q;
  assign path_slot   = u_insert.path_slot_q;
  assign path_entry  = u_insert.path_entry_q;
  assign walk_way    = u_insert.walk_way_q;
  assign walk_bucket = u_insert.walk_bucket_q;

  logic         walking;
  logic         moving;
  logic         request_fits;
  small_entry_t request_entry;
  small_entry_t walk_entry;

  assign walking = state inside {ST_WALK_READ, ST_WALK_WAIT, ST_WALK_CHECK};
  assign moving = state inside {ST_MOVE_READ, ST_MOVE_WRITE};
  assign request_fits = request.mac == widen_key(
      request.mac[KEY_BITS-1:0]
  ).mac && request.vid == '0 && request.stream == hg_stream_t'(request.stream[STREAM_BITS-1:0]);
  assign request_entry = '{
          valid: 1'b1,
          key: request.mac[KEY_BITS-1:0],
          stream: request.stream[STREAM_BITS-1:0]
      };
  assign walk_entry = narrow_entry(u_insert.walk_entry_q);

  // path slots, held and expected
  small_entry_t [PATH_LEN-1:0] path_small;
  small_entry_t [PATH_LEN-1:0] path_held;
  small_entry_t [PATH_LEN-1:0] path_expected;
  logic         [PATH_LEN-1:0] path_used;
  logic         [PATH_LEN-1:0] path_legal;
  logic                        path_distinct;
  logic                        walk_new_bucket;

  always_comb begin
    for (int step = 0; step < PATH_LEN; step++) begin
      path_small[step] = narrow_entry(path_entry[step]);
      path_held[step] = table_q[path_way[step]][path_bucket[step]][path_slot[step]];
      path_used[step] = walking ? 3'(step) < depth : moving && 3'(step) <= depth;
      path_expected[step] = '0;
      if (walking) begin
        path_expected[step] = 3'(step) + 3'd1 == depth ? walk_entry : path_small[(step+1)%PATH_LEN];
      end else if (3'(step) > move) begin
        path_expected[step] = path_small[step];
      end else if (3'(step) < depth) begin
        path_expected[step] = path_small[(step+1)%PATH_LEN];
      end
    end
  end

  always_comb begin
    for (int step = 0; step < PATH_LEN; step++) begin
      path_legal[step] = !path_used[step] || ((path_expected[step].valid
          ? path_held[step] == path_expected[step] : !path_held[step].valid)
          && entry_fits(path_entry[step]) &&
          path_bucket[step] == bucket_of(path_way[step], path_small[step].key) &&
          (step == 0 ? path_small[0] == request_entry &&
           path_bucket[0] == cand_bucket[path_way[0]] : path_small[step].valid));
    end
    path_distinct   = 1'b1;
    walk_new_bucket = 1'b1;
    for (int step = 0; step < PATH_LEN; step++) begin
      for (int other = 0; other < step; other++) begin
        if (path_used[step] && path_used[other] && path_way[step] == path_way[other]
            && path_bucket[step] == path_bucket[other]) begin
          path_distinct = 1'b0;
        end
      end
      if (path_used[step] && path_way[step] == walk_way && path_bucket[step] == walk_bucket) begin
        walk_new_bucket = 1'b0;
      end
    end
  end

  // every key in one of its own buckets and stored once, except the old
  // copy in the slot that the next move overwrites
  small_table_t masked_table;
  logic         table_consistent;
  logic         request_absent;

  always_comb begin
    masked_table = table_q;
    if (moving && move < depth) begin
      masked_table[path_way[move]][path_bucket[move]][path_slot[move]].valid = 1'b0;
    end
    table_consistent = 1'b1;
    request_absent   = 1'b1;
    for (int way = 0; way < HG_WAYS; way++) begin
      for (int bucket = 0; bucket < BUCKETS; bucket++) begin
        for (int entry = 0; entry < ENTRIES; entry++) begin
          if (table_q[way][bucket][entry].valid) begin
            if (bucket_of(1'(way), table_q[way][bucket][entry].key) != BUCKET_W'(bucket)) begin
              table_consistent = 1'b0;
            end
            if (table_q[way][bucket][entry].key == request_entry.key) begin
              request_absent = 1'b0;
            end
          end
          for (int other_way = 0; other_way < HG_WAYS; other_way++) begin
            for (int other_bucket = 0; other_bucket < BUCKETS; other_bucket++) begin
              for (int other_entry = 0; other_entry < ENTRIES; other_entry++) begin
                if ((way != other_way || bucket != other_bucket || entry != other_entry)
                    && masked_table[way][bucket][entry].valid
                    && masked_table[other_way][other_bucket][other_entry].valid
                    && masked_table[way][bucket][entry].key
                       == masked_table[other_way][other_bucket][other_entry].key) begin
                  table_consistent = 1'b0;
                end
              end
            end
          end
        end
      end
    end
  end

  // walk step
  logic path_bounds;
  logic walk_step;

  assign path_bounds = (!walking || (depth != '0 && depth <= 3'(MAX_MOVES)))
                    && (!moving || (depth != '0 && depth <= 3'(MAX_MOVES) && move <= depth))
                    && (moving || move == '0);
  assign walk_step = walk_way == !path_way[depth-3'd1] && walk_bucket == bucket_of(
      walk_way, walk_entry.key
  ) && walk_entry.valid && entry_fits(
      u_insert.walk_entry_q
  ) && (state == ST_WALK_READ || walk_new_bucket);

  `HG_INVARIANT(h_table_consistent, clk_i, rst_ni, table_consistent)
  `HG_INVARIANT(h_path_legal, clk_i, rst_ni, path_legal == '1 && path_distinct && path_bounds)
  `HG_INVARIANT(h_walk_step, clk_i, rst_ni, !walking || walk_step)
  `HG_INVARIANT(h_insert_absent, clk_i, rst_ni,
                !(walking || moving) || (request_absent && request.op == HG_TBL_INSERT))

  // requests and reads
  logic request_legal;
  logic candidates_legal;
  logic reads_legal;

  assign request_legal = request_fits && (state > ST_MOVE_WRITE
      ? request.op == (state == ST_STREAM_WRITE ? HG_TBL_STREAM_WRITE : HG_TBL_STREAM_READ)
      : request.op inside {HG_TBL_INSERT, HG_TBL_DELETE, HG_TBL_LOOKUP});
  assign candidates_legal = cand_bucket[0] == bucket_of(
      1'b0, request_entry.key
  ) && cand_bucket[1] == bucket_of(
      1'b1, request_entry.key
  );
  assign reads_legal = (state != ST_CAND_WAIT || (read_q[0] == table_q[0][cand_bucket[0]]
                                                  && read_q[1] == table_q[1][cand_bucket[1]]))
                    && (state != ST_CAND_CHECK
                        || (u_insert.bucket_q[0] == widen(
      table_q[0][cand_bucket[0]]
  ) && u_insert.bucket_q[1] == widen(
      table_q[1][cand_bucket[1]]
  ))) && (state != ST_WALK_WAIT || read_q[walk_way] == table_q[walk_way][walk_bucket]) &&
      (state != ST_WALK_CHECK || u_insert.bucket_q[walk_way] == widen(
      table_q[walk_way][walk_bucket]
  )) && (state != ST_MOVE_WRITE ||
         read_q[path_way[move]] == table_q[path_way[move]][path_bucket[move]]);

  `HG_INVARIANT(h_state_legal, clk_i, rst_ni, state <= ST_STREAM_WAIT)
  `HG_INVARIANT(h_request_legal, clk_i, rst_ni, state == ST_IDLE || request_legal)
  `HG_INVARIANT(h_candidates, clk_i, rst_ni,
                state inside {ST_IDLE, ST_HASH} || state > ST_MOVE_WRITE || candidates_legal)
  `HG_INVARIANT(h_reads_legal, clk_i, rst_ni, reads_legal)

  // command record and kept table
  logic command_legal;
  logic table_held;
  logic insert_done;
  logic insert_stored;

  assign command_legal = command_op_q == request.op
                      && command_stream_q == request.stream[STREAM_BITS-1:0]
                      && command_watched_q == (request_entry.key == watch_key_q)
                      && (!command_watched_q || (command_op_q == HG_TBL_DELETE ? !watch_present_q
                          : !command_present_q || watch_present_q));
  assign table_held = (state != ST_IDLE && !moving)
                      || (table_rsp_valid_o && table_rsp.status != HG_TBL_OK);
  assign insert_done = table_rsp_valid_o && command_op_q == HG_TBL_INSERT
                    && table_rsp.status == HG_TBL_OK;
  assign insert_stored = holds(
      table_q, request_entry.key, command_stream_q
  ) && table_rsp.stream == hg_stream_t'(command_stream_q);

  `HG_INVARIANT(h_command_legal, clk_i, rst_ni,
                (state == ST_IDLE && !table_rsp_valid_o) || command_legal)
  `HG_INVARIANT(h_table_kept, clk_i, rst_ni, !table_held || unchanged)
  `HG_INVARIANT(h_response_idle, clk_i, rst_ni, !table_rsp_valid_o || state == ST_IDLE)
  `HG_INVARIANT(h_insert_stored, clk_i, rst_ni, !insert_done || insert_stored)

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
