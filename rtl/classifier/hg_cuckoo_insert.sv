module hg_cuckoo_insert
  import hg_pkg::*;
  import hg_cuckoo_pkg::*;
#(
    parameter int unsigned BUCKETS = HG_BUCKETS,
    parameter int unsigned STREAMS = HG_STREAMS,
    parameter int unsigned ENTRIES = HG_BUCKET_ENTRIES,
    parameter int unsigned MAX_MOVES = 16,
    parameter int unsigned MAX_TRIES = 8,
    localparam int unsigned BUCKET_W = (BUCKETS > 1) ? $clog2(BUCKETS) : 1,
    localparam int unsigned STREAM_ADDR_W = (STREAMS > 1) ? $clog2(STREAMS) : 1
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic enable_i,

    input  logic          table_req_valid_i,
    output logic          table_req_ready_o,
    input  hg_table_req_t table_req_i,
    output logic          table_rsp_valid_o,
    output hg_table_rsp_t table_rsp_o,

    output logic             [ HG_WAYS-1:0]               way_rd_req_o,
    output logic             [ HG_WAYS-1:0][BUCKET_W-1:0] way_rd_addr_o,
    input  logic                                          way_rd_grant_i,
    input  hg_cuckoo_entry_t [ HG_WAYS-1:0][ ENTRIES-1:0] way_rd_data_i,
    output logic             [ HG_WAYS-1:0]               way_wr_en_o,
    output logic             [BUCKET_W-1:0]               way_wr_addr_o,
    output hg_cuckoo_entry_t [ ENTRIES-1:0]               way_wr_data_o,

    output logic                               stream_rd_req_o,
    input  logic                               stream_rd_grant_i,
    output logic                               stream_rd_bank_o,
    output logic           [STREAM_ADDR_W-1:0] stream_rd_addr_o,
    input  hg_stream_rec_t                     stream_rd_data_i,
    output logic           [              1:0] stream_wr_en_o,
    output logic           [STREAM_ADDR_W-1:0] stream_wr_addr_o,
    output hg_stream_rec_t                     stream_wr_data_o
);

  `include "hg_assert.svh"

  localparam int unsigned SLOT_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;
  localparam int unsigned DEPTH_W = $clog2(MAX_MOVES + 1);
  localparam int unsigned TRY_W = $clog2(MAX_TRIES + 1);
  localparam int unsigned PATH_LEN = MAX_MOVES + 1;
  localparam logic [15:0] LFSR_SEED = 16'hACE1;
  localparam logic [15:0] LFSR_TAPS = 16'hB400;

  if (ENTRIES < 2 || (ENTRIES & (ENTRIES - 1)) != 0) begin : g_entries_check
    $error("ENTRIES must be a power of two of at least 2");
  end
  if (MAX_MOVES < 1 || MAX_TRIES < 1) begin : g_limits_check
    $error("MAX_MOVES and MAX_TRIES must be at least 1");
  end

  typedef logic [BUCKET_W-1:0] bucket_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [DEPTH_W-1:0] depth_t;
  typedef hg_cuckoo_entry_t [ENTRIES-1:0] bucket_data_t;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_HASH,
    ST_CAND_READ,
    ST_CAND_WAIT,
    ST_CAND_CHECK,
    ST_WALK_READ,
    ST_WALK_WAIT,
    ST_WALK_CHECK,
    ST_MOVE_READ,
    ST_MOVE_WRITE,
    ST_STREAM_WRITE,
    ST_STREAM_READ,
    ST_STREAM_WAIT
  } state_e;

  function automatic slot_t first_slot(logic [ENTRIES-1:0] slots);
    slot_t slot;
    slot = '0;
    for (int entry = ENTRIES - 1; entry >= 0; entry--) begin
      if (slots[entry]) begin
        slot = slot_t'(entry);
      end
    end
    return slot;
  endfunction

  function automatic bucket_data_t replace_entry(bucket_data_t bucket, slot_t slot,
                                                 hg_cuckoo_entry_t entry);
    bucket_data_t result;
    result       = bucket;
    result[slot] = entry;
    return result;
  endfunction

  state_e                          state_q;
  state_e                          state_d;
  hg_table_req_t                   req_q;
  hg_cuckoo_key_t                  key;
  hg_cuckoo_entry_t                new_entry;
  logic             [        15:0] lfsr_q;
  logic             [   TRY_W-1:0] tries_q;
  logic             [   TRY_W-1:0] tries_d;

  bucket_t          [ HG_WAYS-1:0] cand_bucket_q;
  bucket_data_t     [ HG_WAYS-1:0] bucket_q;

  logic             [PATH_LEN-1:0] path_way_q;
  bucket_t          [PATH_LEN-1:0] path_bucket_q;
  slot_t            [PATH_LEN-1:0] path_slot_q;
  hg_cuckoo_entry_t [PATH_LEN-1:0] path_entry_q;
  depth_t                          depth_q;
  depth_t                          depth_d;
  depth_t                          move_q;
  depth_t                          move_d;

  logic                            walk_way_q;
  logic                            walk_way_d;
  bucket_t                         walk_bucket_q;
  hg_cuckoo_entry_t                walk_entry_q;
  hg_cuckoo_entry_t                walk_entry_d;

  logic                            rsp_valid_q;
  logic                            rsp_valid_d;
  hg_table_rsp_t                   rsp_q;
  hg_table_rsp_t                   rsp_d;

  logic                            path_write;
  logic                            path_way;
  slot_t                           path_slot;

  assign key       = '{mac: req_q.mac, vid: req_q.vid};
  assign new_entry = '{valid: 1'b1, key: key, stream: req_q.stream};

  // random choices
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lfsr_q <= LFSR_SEED;
    end else begin
      lfsr_q <= (lfsr_q >> 1) ^ (lfsr_q[0] ? LFSR_TAPS : '0);
    end
  end

  // The victim is drawn a cycle ahead and held through the bucket read, so the read data passes
  // only a one-hot select into victim_q and the next bucket is hashed from a register.
  logic                                        victim_way_q;
  slot_t                                       victim_slot_q;
  logic             [HG_WAYS-1:0][ENTRIES-1:0] victim_select_q;
  hg_cuckoo_entry_t                            victim;
  hg_cuckoo_entry_t                            victim_q;
  logic                                        next_victim_way;
  slot_t                                       next_victim_slot;

  assign next_victim_way  = (state_q == ST_WALK_READ) ? walk_way_q : lfsr_q[SLOT_W];
  assign next_victim_slot = lfsr_q[SLOT_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_way_q          <= 1'b0;
      victim_slot_q         <= '0;
      victim_select_q       <= '0;
      victim_select_q[0][0] <= 1'b1;
    end else if (state_q != ST_CAND_WAIT && state_q != ST_WALK_WAIT) begin
      victim_way_q  <= next_victim_way;
      victim_slot_q <= next_victim_slot;
      for (int unsigned way = 0; way < HG_WAYS; way++) begin
        for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
          victim_select_q[way][entry] <= 1'(way) == next_victim_way
              && slot_t'(entry) == next_victim_slot;
        end
      end
    end
  end

  always_comb begin
    victim = '0;
    for (int unsigned way = 0; way < HG_WAYS; way++) begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (victim_select_q[way][entry]) begin
          victim |= way_rd_data_i[way][entry];
        end
      end
    end
  end

  // candidate buckets of the request key
  logic       [HG_WAYS-1:0][ENTRIES-1:0] cand_match;
  logic       [HG_WAYS-1:0][ENTRIES-1:0] cand_free;
  logic                                  found;
  logic                                  found_way;
  slot_t                                 found_slot;
  hg_stream_t                            found_stream;

  always_comb begin
    for (int unsigned way = 0; way < HG_WAYS; way++) begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        cand_match[way][entry] = bucket_q[way][entry].valid && bucket_q[way][entry].key == key;
        cand_free[way][entry]  = !bucket_q[way][entry].valid;
      end
    end
    found        = |cand_match;
    found_way    = (cand_match[0] == '0);
    found_slot   = first_slot(cand_match[found_way]);
    found_stream = bucket_q[found_way][found_slot].stream;
  end

  // current walk bucket
  logic [ENTRIES-1:0] walk_free;
  logic               walk_has_free;
  logic               revisit;

  assign walk_free     = cand_free[walk_way_q];
  assign walk_has_free = |walk_free;

  always_comb begin
    revisit = 1'b0;
    for (int unsigned step = 0; step < PATH_LEN; step++) begin
      if (depth_t'(step) < depth_q
          && path_way_q[step] == walk_way_q
          && path_bucket_q[step] == walk_bucket_q) begin
        revisit = 1'b1;
      end
    end
  end

  // next state
  always_comb begin
    state_d         = state_q;
    tries_d         = tries_q;
    depth_d         = depth_q;
    move_d          = move_q;
    walk_way_d      = walk_way_q;
    walk_entry_d    = walk_entry_q;
    path_write      = 1'b0;
    path_way        = walk_way_q;
    path_slot       = '0;
    rsp_valid_d     = 1'b0;
    rsp_d           = rsp_q;

    way_rd_req_o    = '0;
    way_rd_addr_o   = cand_bucket_q;
    way_wr_en_o     = '0;
    way_wr_addr_o   = cand_bucket_q[found_way];
    way_wr_data_o   = bucket_q[found_way];
    stream_rd_req_o = 1'b0;
    stream_wr_en_o  = '0;

    case (state_q)
      ST_IDLE: begin
        if (table_req_valid_i && enable_i) begin
          tries_d = '0;
          case (table_req_i.op)
            HG_TBL_INSERT, HG_TBL_DELETE, HG_TBL_LOOKUP: state_d = ST_HASH;
            HG_TBL_STREAM_WRITE: state_d = ST_STREAM_WRITE;
            HG_TBL_STREAM_READ: state_d = ST_STREAM_READ;
            default: begin
              rsp_valid_d = 1'b1;
              rsp_d       = '{status: HG_TBL_NOT_FOUND, stream: '0, rec: '0};
            end
          endcase
        end
      end

      ST_HASH: state_d = ST_CAND_READ;

      ST_CAND_READ: begin
        way_rd_req_o = '1;
        if (way_rd_grant_i) begin
          state_d = ST_CAND_WAIT;
        end
      end

      ST_CAND_WAIT: state_d = ST_CAND_CHECK;

      ST_CAND_CHECK: begin
        state_d     = ST_IDLE;
        rsp_valid_d = 1'b1;
        rsp_d       = '{status: HG_TBL_OK, stream: found_stream, rec: '0};
        if (req_q.op == HG_TBL_LOOKUP) begin
          if (!found) begin
            rsp_d = '{status: HG_TBL_NOT_FOUND, stream: '0, rec: '0};
          end
        end else if (req_q.op == HG_TBL_DELETE) begin
          if (found) begin
            way_wr_en_o[found_way] = 1'b1;
            way_wr_data_o = replace_entry(bucket_q[found_way], found_slot, '0);
          end else begin
            rsp_d = '{status: HG_TBL_NOT_FOUND, stream: '0, rec: '0};
          end
        end else if (found) begin
          rsp_d.status = HG_TBL_EXISTS;
        end else if (cand_free[0] != '0) begin
          way_wr_en_o[0] = 1'b1;
          way_wr_addr_o  = cand_bucket_q[0];
          way_wr_data_o  = replace_entry(bucket_q[0], first_slot(cand_free[0]), new_entry);
          rsp_d.stream   = req_q.stream;
        end else if (cand_free[1] != '0) begin
          way_wr_en_o[1] = 1'b1;
          way_wr_addr_o  = cand_bucket_q[1];
          way_wr_data_o  = replace_entry(bucket_q[1], first_slot(cand_free[1]), new_entry);
          rsp_d.stream   = req_q.stream;
        end else if (tries_q == TRY_W'(MAX_TRIES)) begin
          rsp_d = '{status: HG_TBL_FULL, stream: '0, rec: '0};
        end else begin
          // first step of a new random path from one candidate bucket
          rsp_valid_d  = 1'b0;
          state_d      = ST_WALK_READ;
          tries_d      = tries_q + 1'b1;
          path_write   = 1'b1;
          path_way     = victim_way_q;
          path_slot    = victim_slot_q;
          walk_way_d   = !victim_way_q;
          walk_entry_d = victim_q;
          depth_d      = depth_t'(1);
        end
      end

      ST_WALK_READ: begin
        way_rd_addr_o[walk_way_q] = walk_bucket_q;
        if (revisit) begin
          state_d = ST_CAND_READ;
        end else begin
          way_rd_req_o[walk_way_q] = 1'b1;
          if (way_rd_grant_i) begin
            state_d = ST_WALK_WAIT;
          end
        end
      end

      ST_WALK_WAIT: state_d = ST_WALK_CHECK;

      ST_WALK_CHECK: begin
        path_write = 1'b1;
        if (walk_has_free) begin
          path_slot = first_slot(walk_free);
          move_d    = depth_q;
          state_d   = ST_MOVE_READ;
        end else if (depth_q == depth_t'(MAX_MOVES)) begin
          path_write = 1'b0;
          state_d    = ST_CAND_READ;
        end else begin
          path_slot    = victim_slot_q;
          walk_way_d   = !walk_way_q;
          walk_entry_d = victim_q;
          depth_d      = depth_q + 1'b1;
          state_d      = ST_WALK_READ;
        end
      end

      // moves run from the free end back to the candidate bucket
      ST_MOVE_READ: begin
        way_rd_addr_o[path_way_q[move_q]] = path_bucket_q[move_q];
        way_rd_req_o[path_way_q[move_q]]  = 1'b1;
        if (way_rd_grant_i) begin
          state_d = ST_MOVE_WRITE;
        end
      end

      // the bucket read in the previous cycle is written straight back with one entry replaced
      ST_MOVE_WRITE: begin
        way_wr_en_o[path_way_q[move_q]] = 1'b1;
        way_wr_addr_o = path_bucket_q[move_q];
        way_wr_data_o = replace_entry(way_rd_data_i[path_way_q[move_q]], path_slot_q[move_q],
                                      path_entry_q[move_q]);
        if (move_q == '0) begin
          state_d     = ST_IDLE;
          rsp_valid_d = 1'b1;
          rsp_d       = '{status: HG_TBL_OK, stream: req_q.stream, rec: '0};
        end else begin
          move_d  = move_q - 1'b1;
          state_d = ST_MOVE_READ;
        end
      end

      ST_STREAM_WRITE: begin
        stream_wr_en_o[req_q.bank] = 1'b1;
        state_d                    = ST_IDLE;
        rsp_valid_d                = 1'b1;
        rsp_d                      = '{status: HG_TBL_OK, stream: req_q.stream, rec: '0};
      end

      ST_STREAM_READ: begin
        stream_rd_req_o = 1'b1;
        if (stream_rd_grant_i) begin
          state_d = ST_STREAM_WAIT;
        end
      end

      ST_STREAM_WAIT: begin
        state_d     = ST_IDLE;
        rsp_valid_d = 1'b1;
        rsp_d       = '{status: HG_TBL_OK, stream: req_q.stream, rec: stream_rd_data_i};
      end

      default: state_d = ST_IDLE;
    endcase
  end

  assign table_req_ready_o = (state_q == ST_IDLE) && enable_i;
  assign table_rsp_valid_o = rsp_valid_q;
  assign table_rsp_o       = rsp_q;

  assign stream_rd_bank_o  = req_q.bank;
  assign stream_rd_addr_o  = STREAM_ADDR_W'(req_q.stream);
  assign stream_wr_addr_o  = STREAM_ADDR_W'(req_q.stream);
  assign stream_wr_data_o  = req_q.rec;

  // control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ST_IDLE;
      tries_q      <= '0;
      depth_q      <= '0;
      move_q       <= '0;
      walk_way_q   <= 1'b0;
      walk_entry_q <= '0;
      rsp_valid_q  <= 1'b0;
      rsp_q        <= '0;
      req_q        <= '0;
    end else begin
      state_q      <= state_d;
      tries_q      <= tries_d;
      depth_q      <= depth_d;
      move_q       <= move_d;
      walk_way_q   <= walk_way_d;
      walk_entry_q <= walk_entry_d;
      rsp_valid_q  <= rsp_valid_d;
      rsp_q        <= rsp_d;
      if (table_req_valid_i && table_req_ready_o) begin
        req_q <= table_req_i;
      end
    end
  end

  // buckets and path
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_bucket_q <= '0;
      bucket_q      <= '0;
      walk_bucket_q <= '0;
      victim_q      <= '0;
      path_way_q    <= '0;
      path_bucket_q <= '0;
      path_slot_q   <= '0;
      path_entry_q  <= '0;
    end else begin
      if (state_q == ST_HASH) begin
        for (int unsigned way = 0; way < HG_WAYS; way++) begin
          cand_bucket_q[way] <= bucket_t'(hg_cuckoo_hash(1'(way), key));
        end
      end
      if (state_q == ST_CAND_WAIT || state_q == ST_WALK_WAIT) begin
        bucket_q <= way_rd_data_i;
        victim_q <= victim;
      end
      // loaded in every check cycle, used only when the walk goes on
      if (state_q == ST_CAND_CHECK || state_q == ST_WALK_CHECK) begin
        walk_bucket_q <= bucket_t'(hg_cuckoo_hash(!victim_way_q, victim_q.key));
      end
      if (path_write) begin
        if (state_q == ST_CAND_CHECK) begin
          path_way_q[0]    <= path_way;
          path_bucket_q[0] <= cand_bucket_q[path_way];
          path_slot_q[0]   <= path_slot;
          path_entry_q[0]  <= new_entry;
        end else begin
          path_way_q[depth_q]    <= walk_way_q;
          path_bucket_q[depth_q] <= walk_bucket_q;
          path_slot_q[depth_q]   <= path_slot;
          path_entry_q[depth_q]  <= walk_entry_q;
        end
      end
    end
  end

`ifndef SYNTHESIS
  logic victim_matches;

  assign victim_matches = victim_q == bucket_q[victim_way_q][victim_slot_q];

  // a move only overwrites a free entry or the copy written one step earlier
  logic move_target_ok;

  always_comb begin
    if (move_q == depth_q) begin
      move_target_ok = !way_rd_data_i[path_way_q[move_q]][path_slot_q[move_q]].valid;
    end else begin
      move_target_ok = way_rd_data_i[path_way_q[move_q]][path_slot_q[move_q]]
          == path_entry_q[move_q+1'b1];
    end
  end

  `HG_INVARIANT(a_move_keeps_copy, clk_i, rst_ni, state_q != ST_MOVE_WRITE || move_target_ok)
  `HG_INVARIANT(a_depth_bound, clk_i, rst_ni, depth_q <= depth_t'(MAX_MOVES))
  `HG_INVARIANT(a_move_bound, clk_i, rst_ni, move_q <= depth_q)
  `HG_INVARIANT(a_tries_bound, clk_i, rst_ni, tries_q <= TRY_W'(MAX_TRIES))
  `HG_INVARIANT(a_one_write, clk_i, rst_ni, (way_wr_en_o & (way_wr_en_o - 1'b1)) == '0)
  `HG_INVARIANT(a_victim_select, clk_i, rst_ni,
                victim_select_q != '0 && (victim_select_q & (victim_select_q - 1'b1)) == '0)
  `HG_INVARIANT(a_victim_entry, clk_i, rst_ni,
                (state_q != ST_CAND_CHECK && state_q != ST_WALK_CHECK) || victim_matches)
  `HG_INVARIANT(a_victim_in_walk_way, clk_i, rst_ni,
                state_q != ST_WALK_CHECK || victim_way_q == walk_way_q)

  `HG_ASSERT_NEXT(a_request_held, clk_i, rst_ni, table_req_valid_i && !table_req_ready_o,
                  table_req_valid_i)
  `HG_ASSERT_IMPLIES(a_response_idle, clk_i, rst_ni, table_rsp_valid_o, state_q == ST_IDLE)
  `HG_COVER(c_revisit, clk_i, rst_ni, state_q == ST_WALK_READ && revisit)
  `HG_COVER(c_path_too_long, clk_i, rst_ni,
            state_q == ST_WALK_CHECK && !walk_has_free && depth_q == depth_t'(MAX_MOVES))
  `HG_COVER(c_long_move, clk_i, rst_ni, state_q == ST_MOVE_WRITE && depth_q > depth_t'(1))
  `HG_COVER(c_full, clk_i, rst_ni, table_rsp_valid_o && table_rsp_o.status == HG_TBL_FULL)
`endif

endmodule
