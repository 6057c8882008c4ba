module tb_classifier;

  import hg_pkg::*;

  parameter int unsigned BUCKETS = 8;
  parameter int unsigned STREAMS = 16;
  parameter int unsigned ENTRIES = 4;
  parameter int unsigned MAX_MOVES = 16;
  parameter int unsigned MAX_TRIES = 8;
  parameter int unsigned SEED = 1;

  localparam int unsigned LATENCY = 7;
  localparam int unsigned HEADER_BYTES = HG_HEADER_BYTES;
  localparam int unsigned ENTRY_W = 73;
  localparam int unsigned CAPACITY = 2 * BUCKETS * ENTRIES;

  typedef logic [59:0] key_t;
  typedef logic [7:0] header_t[HEADER_BYTES];

  typedef enum int {
    FMT_UNTAGGED,
    FMT_PRIORITY,
    FMT_CTAG,
    FMT_STAG,
    FMT_STAG_CTAG,
    FMT_CTAG_CTAG
  } format_e;

  typedef struct {
    int unsigned port;
    longint      cycle;
    key_t        key;
    logic [2:0]  pcp;
    bit          short_header;
    bit          epoch;
  } expect_t;

  typedef struct {
    key_t   key;
    longint first;
    longint last;
  } busy_t;

  // clock, reset, bookkeeping
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  int     passed = 0;
  int     failed = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL @%0d: %s", cycle, what);
    end
  endtask

  // device under test
  logic           [HG_PORTS-1:0] lookup_valid = '0;
  logic           [HG_PORTS-1:0] lookup_ready;
  hg_lookup_req_t [HG_PORTS-1:0] lookup_req = '0;
  logic           [HG_PORTS-1:0] lookup_rsp_valid;
  hg_lookup_rsp_t                lookup_rsp;
  logic                          table_req_valid = 1'b0;
  logic                          table_req_ready;
  hg_table_req_t                 table_req = '0;
  logic                          table_rsp_valid;
  hg_table_rsp_t                 table_rsp;
  logic                          init_done;

  hg_classifier #(
      .BUCKETS  (BUCKETS),
      .STREAMS  (STREAMS),
      .MAX_MOVES(MAX_MOVES),
      .MAX_TRIES(MAX_TRIES),
      .ENTRIES  (ENTRIES)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .init_done_o       (init_done),
      .lookup_valid_i    (lookup_valid),
      .lookup_ready_o    (lookup_ready),
      .lookup_req_i      (lookup_req),
      .lookup_rsp_valid_o(lookup_rsp_valid),
      .lookup_rsp_o      (lookup_rsp),
      .table_req_valid_i (table_req_valid),
      .table_req_ready_o (table_req_ready),
      .table_req_i       (table_req),
      .table_rsp_valid_o (table_rsp_valid),
      .table_rsp_o       (table_rsp)
  );

  // reference model: CRC as polynomial division of key * x^16
  function automatic logic [15:0] model_crc(bit way, key_t key);
    logic [75:0] dividend;
    logic [16:0] divisor;
    dividend = {key, 16'h0000};
    divisor  = way ? 17'h1_1021 : 17'h1_8BB7;
    for (int position = 75; position >= 16; position--) begin
      if (dividend[position]) dividend[position-:17] ^= divisor;
    end
    return dividend[15:0];
  endfunction

  function automatic int unsigned model_bucket(bit way, key_t key);
    return int'(model_crc(way, key)) % BUCKETS;
  endfunction

  function automatic key_t make_key(logic [47:0] mac, logic [11:0] vid);
    return {mac, vid};
  endfunction

  hg_stream_t     model_table    [key_t];
  key_t           model_keys     [    $];
  hg_stream_rec_t model_rec      [    2] [STREAMS];
  busy_t          busy           [    $];
  bit             op_running = 0;
  key_t           op_key;
  longint         op_first;

  function automatic bit key_busy(key_t key, longint first, longint last);
    if (op_running && op_key == key) return 1;
    foreach (busy[index]) begin
      if (busy[index].key == key && busy[index].last >= first && busy[index].first <= last)
        return 1;
    end
    return 0;
  endfunction

  // header parse as the frame format defines it
  function automatic void model_parse(header_t header, int unsigned count, logic [11:0] default_vid,
                                      output key_t key, output logic [2:0] pcp,
                                      output bit short_header);
    logic [15:0] tpid;
    logic [11:0] vid;
    logic [47:0] mac;
    for (int index = 0; index < 6; index++) mac[8*index+:8] = header[index];
    vid    = default_vid;
    pcp    = 3'd0;
    tpid   = {header[12], header[13]};
    if (count >= 16 && (tpid == 16'h8100 || tpid == 16'h88A8)) begin
      pcp = header[14][7:5];
      if ({header[14][3:0], header[15]} != 12'd0) vid = {header[14][3:0], header[15]};
    end
    short_header = count < 6;
    key = make_key(mac, vid);
  endfunction

  function automatic header_t build_header(key_t key, format_e format, logic [2:0] pcp,
                                           logic [15:0] ethertype);
    header_t            header;
    int unsigned        offset;
    logic        [11:0] inner_vid;
    for (int index = 0; index < HEADER_BYTES; index++) header[index] = 8'($urandom);
    for (int index = 0; index < 6; index++) header[index] = key[12+8*index+:8];
    inner_vid = 12'($urandom_range(1, 4094));
    offset = 12;
    case (format)
      FMT_UNTAGGED: offset = 12;
      FMT_PRIORITY: begin
        {header[12], header[13]} = 16'h8100;
        {header[14], header[15]} = {pcp, 1'b0, 12'd0};
        offset = 16;
      end
      FMT_CTAG, FMT_STAG: begin
        {header[12], header[13]} = (format == FMT_CTAG) ? 16'h8100 : 16'h88A8;
        {header[14], header[15]} = {pcp, 1'b0, key[11:0]};
        offset = 16;
      end
      default: begin
        {header[12], header[13]} = (format == FMT_STAG_CTAG) ? 16'h88A8 : 16'h8100;
        {header[14], header[15]} = {pcp, 1'b0, key[11:0]};
        {header[16], header[17]} = 16'h8100;
        {header[18], header[19]} = {4'h0, inner_vid};
        offset = 20;
      end
    endcase
    {header[offset], header[offset+1]} = ethertype;
    return header;
  endfunction

  function automatic hg_lookup_req_t pack_request(
      int unsigned port, header_t header, int unsigned count, logic [11:0] default_vid, bit epoch);
    hg_lookup_req_t request;
    request.port = hg_port_t'(port);
    for (int index = 0; index < HEADER_BYTES; index++) request.header[8*index+:8] = header[index];
    request.header_bytes = 5'(count);
    request.default_vid  = default_vid;
    request.epoch        = epoch;
    return request;
  endfunction

  function automatic hg_stream_rec_t random_rec();
    hg_stream_rec_t rec;
    rec = {$urandom, $urandom, $urandom, $urandom, $urandom};
    rec.tclass = hg_class_e'($urandom_range(0, 8));
    return rec;
  endfunction

  function automatic key_t random_key();
    return make_key({$urandom, 16'($urandom)}, 12'($urandom_range(1, 4094)));
  endfunction

  // lookup traffic, driven at negedge and sampled before the next posedge
  expect_t        expected            [$];
  bit             traffic_on = 0;
  int             load_permille = 0;
  bit             bursts = 0;
  key_t           key_pool            [$];
  int             lookups_checked = 0;
  int             lookups_hit = 0;

  // directed lookups go ahead of random traffic
  hg_lookup_req_t directed            [$];

  function automatic key_t pick_lookup_key();
    int unsigned choice;
    choice = $urandom_range(0, 99);
    if (choice < 70 && model_keys.size() > 0) begin
      return model_keys[$urandom_range(0, model_keys.size()-1)];
    end
    if (choice < 90 && key_pool.size() > 0) return key_pool[$urandom_range(0, key_pool.size()-1)];
    return random_key();
  endfunction

  task automatic offer_random(int unsigned port);
    key_t           key;
    format_e        format;
    header_t        header;
    logic    [11:0] default_vid;
    key    = pick_lookup_key();
    format = format_e'($urandom_range(0, 5));
    default_vid = 12'($urandom);
    if (format == FMT_UNTAGGED || format == FMT_PRIORITY) default_vid = key[11:0];
    header =
        build_header(key, format, 3'($urandom), ($urandom_range(0, 3) == 0) ? 16'h88B5 : 16'h0800);
    lookup_req[port] = pack_request(port, header, HEADER_BYTES, default_vid, 1'($urandom));
    lookup_valid[port] = 1'b1;
  endtask

  task automatic record_accept(int unsigned port);
    expect_t item;
    header_t header;
    for (int index = 0; index < HEADER_BYTES; index++)
      header[index] = lookup_req[port].header[8*index+:8];
    model_parse(header, lookup_req[port].header_bytes, lookup_req[port].default_vid, item.key,
                item.pcp, item.short_header);
    item.port  = port;
    item.cycle = cycle;
    item.epoch = lookup_req[port].epoch;
    expected.push_back(item);
  endtask

  task automatic check_response();
    expect_t        item;
    hg_stream_rec_t rec;
    bit             present;
    bit             ambiguous;
    int unsigned    port;
    port = 0;
    for (int index = 0; index < HG_PORTS; index++) if (lookup_rsp_valid[index]) port = index;
    check($onehot(lookup_rsp_valid), "one response valid per cycle");
    if (expected.size() == 0) begin
      check(0, "response without a request");
      return;
    end
    item = expected.pop_front();
    lookups_checked++;
    check(port == item.port && lookup_rsp.port == hg_port_t'(item.port),
          "response port in request order");
    check(cycle == item.cycle + LATENCY, $sformatf("response latency %0d", cycle - item.cycle));
    check(lookup_rsp.vid == item.key[11:0] && lookup_rsp.pcp == item.pcp, "parsed vid and pcp");
    present   = !item.short_header && model_table.exists(item.key);
    ambiguous = !item.short_header && key_busy(item.key, item.cycle, cycle);
    if (lookup_rsp.hit) lookups_hit++;
    if (ambiguous) begin
      if (lookup_rsp.hit && present) begin
        check(lookup_rsp.stream == model_table[item.key], "racing lookup hit names the stream");
      end
    end else begin
      check(lookup_rsp.hit == present, $sformatf(
            "lookup hit=%0d expected %0d key %h", lookup_rsp.hit, present, item.key));
      if (present && lookup_rsp.hit) begin
        rec = model_rec[item.epoch][model_table[item.key]%STREAMS];
        check(lookup_rsp.stream == model_table[item.key], "lookup stream");
        check(lookup_rsp.rec == rec, "lookup record of the frame's epoch");
      end else begin
        check(lookup_rsp.stream == '0 && lookup_rsp.rec == '0, "miss returns no stream");
      end
    end
  endtask

  initial begin
    bit accepted[HG_PORTS];
    forever begin
      @(negedge clk);
      for (int port = 0; port < HG_PORTS; port++) begin
        if (accepted[port]) begin
          lookup_valid[port] = 1'b0;
          accepted[port]     = 1'b0;
        end
      end
      if (directed.size() > 0 && !lookup_valid[directed[0].port]) begin
        lookup_req[directed[0].port]   = directed[0];
        lookup_valid[directed[0].port] = 1'b1;
        void'(directed.pop_front());
      end else if (traffic_on) begin
        // in burst mode every port asks in 48 of 64 cycles, so the engine waits out each burst
        for (int port = 0; port < HG_PORTS; port++) begin
          if (!lookup_valid[port] && (bursts ? (cycle % 64 < 48) : ($urandom_range(
                  0, 999
              ) < load_permille))) begin
            offer_random(port);
          end
        end
      end
      #3;
      if (lookup_rsp_valid != '0) check_response();
      for (int port = 0; port < HG_PORTS; port++) begin
        if (lookup_valid[port] && lookup_ready[port]) begin
          accepted[port] = 1'b1;
          record_accept(port);
        end
      end
    end
  end

  // table requests, one at a time
  task automatic table_op(hg_table_req_t request, output hg_table_rsp_t response);
    key_t key;
    key = make_key(request.mac, request.vid);
    @(negedge clk);
    table_req       = request;
    table_req_valid = 1'b1;
    op_running      = (request.op == HG_TBL_INSERT || request.op == HG_TBL_DELETE);
    op_key          = key;
    op_first        = cycle;
    #3;
    while (!table_req_ready) begin
      @(negedge clk);
      #3;
    end
    @(negedge clk);
    table_req_valid = 1'b0;
    table_req       = '0;
    #3;
    while (!table_rsp_valid) begin
      @(negedge clk);
      #3;
    end
    response = table_rsp;
    if (op_running) busy.push_back('{key: key, first: op_first, last: cycle + 1});
    while (busy.size() > 8) void'(busy.pop_front());
    op_running = 0;
  endtask

  task automatic insert(key_t key, hg_stream_t stream, output hg_table_status_e status);
    hg_table_req_t request;
    hg_table_rsp_t response;
    request        = '0;
    request.op     = HG_TBL_INSERT;
    request.mac    = key[59:12];
    request.vid    = key[11:0];
    request.stream = stream;
    table_op(request, response);
    status = response.status;
    if (model_table.exists(key)) begin
      check(status == HG_TBL_EXISTS && response.stream == model_table[key],
            "insert of a present key");
    end else if (status == HG_TBL_OK) begin
      model_table[key] = stream;
      model_keys.push_back(key);
      key_pool.push_back(key);
      if (key_pool.size() > 64) void'(key_pool.pop_front());
    end else begin
      check(status == HG_TBL_FULL, $sformatf("insert status %s", status.name()));
    end
  endtask

  task automatic remove(key_t key);
    hg_table_req_t request;
    hg_table_rsp_t response;
    request     = '0;
    request.op  = HG_TBL_DELETE;
    request.mac = key[59:12];
    request.vid = key[11:0];
    table_op(request, response);
    if (model_table.exists(key)) begin
      check(response.status == HG_TBL_OK, "delete of a present key");
      model_table.delete(key);
      foreach (model_keys[index]) begin
        if (model_keys[index] == key) begin
          model_keys.delete(index);
          break;
        end
      end
    end else begin
      check(response.status == HG_TBL_NOT_FOUND, "delete of an absent key");
    end
  endtask

  task automatic host_lookup(key_t key);
    hg_table_req_t request;
    hg_table_rsp_t response;
    request     = '0;
    request.op  = HG_TBL_LOOKUP;
    request.mac = key[59:12];
    request.vid = key[11:0];
    table_op(request, response);
    if (model_table.exists(key)) begin
      check(response.status == HG_TBL_OK && response.stream == model_table[key], $sformatf(
            "host lookup of present key %h", key));
    end else begin
      check(response.status == HG_TBL_NOT_FOUND, "host lookup of an absent key");
    end
  endtask

  task automatic stream_write(bit bank, hg_stream_t stream, hg_stream_rec_t rec);
    hg_table_req_t request;
    hg_table_rsp_t response;
    request        = '0;
    request.op     = HG_TBL_STREAM_WRITE;
    request.bank   = bank;
    request.stream = stream;
    request.rec    = rec;
    table_op(request, response);
    check(response.status == HG_TBL_OK, "stream write");
    model_rec[bank][stream%STREAMS] = rec;
  endtask

  task automatic stream_read(bit bank, hg_stream_t stream);
    hg_table_req_t request;
    hg_table_rsp_t response;
    request        = '0;
    request.op     = HG_TBL_STREAM_READ;
    request.bank   = bank;
    request.stream = stream;
    table_op(request, response);
    check(response.status == HG_TBL_OK && response.rec == model_rec[bank][stream%STREAMS],
          "stream read returns the record of its bank");
  endtask

  task automatic drain();
    repeat (LATENCY + 4) @(negedge clk);
    while (expected.size() > 0 || directed.size() > 0) @(negedge clk);
  endtask

  task automatic verify_all();
    key_t keys[$];
    keys = model_keys;
    foreach (keys[index]) host_lookup(keys[index]);
  endtask

  // direct view of the ways
  function automatic logic [ENTRY_W*ENTRIES-1:0] way_word(bit way, int unsigned bucket);
    return way ? dut.g_way[1].u_ram.mem[bucket] : dut.g_way[0].u_ram.mem[bucket];
  endfunction

  function automatic bit stored(key_t key, hg_stream_t stream);
    logic [ENTRY_W*ENTRIES-1:0] word;
    logic [        ENTRY_W-1:0] entry;
    for (int way = 0; way < 2; way++) begin
      word = way_word(way[0], model_bucket(way[0], key));
      for (int slot = 0; slot < ENTRIES; slot++) begin
        entry = word[ENTRY_W*slot+:ENTRY_W];
        if (entry[ENTRY_W-1] && entry[ENTRY_W-2:12] == key && entry[11:0] == stream) return 1;
      end
    end
    return 0;
  endfunction

  typedef logic [ENTRY_W*ENTRIES-1:0] snapshot_t[2][BUCKETS];

  function automatic void take_snapshot(output snapshot_t snapshot);
    for (int way = 0; way < 2; way++)
    for (int bucket = 0; bucket < BUCKETS; bucket++)
    snapshot[way][bucket] = way_word(way[0], bucket);
  endfunction

  // a present key stays in one of its buckets at every clock edge
  key_t       watch_key;
  hg_stream_t watch_stream;
  bit         watch_armed = 0;
  int         watch_index = 0;
  int         watch_checks = 0;

  always @(negedge clk) begin
    watch_armed = 0;
    if (init_done && model_keys.size() > 0) begin
      watch_index  = (watch_index + 1) % model_keys.size();
      watch_key    = model_keys[watch_index];
      watch_stream = model_table[watch_key];
      watch_armed  = !key_busy(watch_key, cycle - 1, cycle + 1);
      if (watch_armed) watch_checks++;
    end
  end

  a_present_key_stored :
  assert property (@(posedge clk) disable iff (!rst_n) watch_armed |-> stored(
      watch_key, watch_stream
  ))
  else begin
    failed++;
    $display("FAIL @%0d: key %h not stored in either way", cycle, watch_key);
  end

  // engine activity seen from outside
  int revisits = 0;
  int displacements = 0;
  int long_paths = 0;

  always @(posedge clk) begin
    if (dut.u_insert.state_q.name() == "ST_WALK_READ" && dut.u_insert.revisit) revisits++;
    if (dut.u_insert.state_q.name() == "ST_MOVE_WRITE" && dut.u_insert.move_q != 0) displacements++;
    if (dut.u_insert.state_q.name() == "ST_MOVE_WRITE" && dut.u_insert.depth_q > 2) long_paths++;
  end

  // directed tests

  task automatic test_init();
    int unsigned waited;
    waited = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // lookups offered during the sweep wait for it and are then answered as misses
    for (int port = 0; port < HG_PORTS; port++) lookup_req[port].port = hg_port_t'(port);
    lookup_valid = '1;
    #3;
    while (!init_done) begin
      check(table_req_ready == 1'b0 && lookup_ready == '0, "ports closed during initialization");
      @(negedge clk);
      waited++;
      #3;
    end
    check(waited <= ((BUCKETS > STREAMS) ? BUCKETS : STREAMS) + 2, "initialization sweep length");
    for (int way = 0; way < 2; way++)
      for (int bucket = 0; bucket < BUCKETS; bucket++)
        check(way_word(way[0], bucket) == '0, "way cleared by the sweep");
  endtask

  task automatic test_parser();
    key_t                    key;
    header_t                 header;
    hg_table_status_e        status;
    logic             [11:0] default_vid;
    key = random_key();
    insert(key, 12'h5, status);
    check(status == HG_TBL_OK, "insert for parser cases");
    for (int format = FMT_UNTAGGED; format <= FMT_CTAG_CTAG; format++) begin
      for (int sync = 0; sync < 2; sync++) begin
        default_vid = (format == FMT_UNTAGGED || format == FMT_PRIORITY) ? key[11:0] : 12'h123;
        header = build_header(key, format_e'(format), 3'(format + 1), sync ? 16'h88B5 : 16'h86DD);
        directed.push_back(pack_request(format % HG_PORTS, header, HEADER_BYTES, default_vid, 0));
      end
    end

    // tag cut short by the header length, inner tag with a foreign TPID
    header = build_header(key, FMT_CTAG, 3'd3, 16'h88B5);
    directed.push_back(pack_request(2, header, 15, key[11:0], 0));
    directed.push_back(pack_request(3, header, 17, key[11:0], 0));
    header = build_header(key, FMT_CTAG_CTAG, 3'd3, 16'h88B5);
    directed.push_back(pack_request(4, header, 21, key[11:0], 0));
    {header[16], header[17]} = 16'h88A8;
    directed.push_back(pack_request(5, header, HEADER_BYTES, key[11:0], 0));

    // vid zero in the tag takes the default, short headers miss
    header = build_header(key, FMT_PRIORITY, 3'd6, 16'h88B5);
    directed.push_back(pack_request(6, header, HEADER_BYTES, key[11:0] ^ 12'h1, 0));
    for (int count = 0; count <= 6; count++) begin
      directed.push_back(pack_request(count % HG_PORTS, header, count, key[11:0], 1));
    end
    header = build_header(key, FMT_UNTAGGED, 3'd0, 16'h88B5);
    directed.push_back(pack_request(8, header, 13, key[11:0], 0));
    directed.push_back(pack_request(8, header, 14, key[11:0], 0));
    drain();
    remove(key);
  endtask

  task automatic test_streams();
    key_t             keys   [4];
    hg_table_status_e status;
    header_t          header;
    for (int stream = 0; stream < STREAMS; stream++) begin
      stream_write(0, hg_stream_t'(stream), random_rec());
      stream_write(1, hg_stream_t'(stream), random_rec());
    end
    for (int stream = 0; stream < STREAMS; stream++) begin
      stream_read(0, hg_stream_t'(stream));
      stream_read(1, hg_stream_t'(stream));
    end
    for (int index = 0; index < 4; index++) begin
      keys[index] = random_key();
      insert(keys[index], hg_stream_t'(index * 3 + 1), status);
      for (int epoch = 0; epoch < 2; epoch++) begin
        header = build_header(keys[index], FMT_CTAG, 3'd0, 16'h0800);
        directed.push_back(pack_request(index, header, HEADER_BYTES, 12'h0, epoch[0]));
      end
    end
    drain();
    for (int index = 0; index < 4; index++) remove(keys[index]);
  endtask

  task automatic test_basic();
    key_t             key;
    hg_table_status_e status;
    hg_table_req_t    request;
    hg_table_rsp_t    response;
    key = random_key();
    host_lookup(key);
    insert(key, 12'd7, status);
    check(status == HG_TBL_OK, "first insert");
    insert(key, 12'd9, status);
    check(status == HG_TBL_EXISTS, "second insert of the key");
    host_lookup(key);
    remove(key);
    remove(key);
    host_lookup(key);
    insert(key, 12'd11, status);
    check(status == HG_TBL_OK, "re-insert after delete");
    host_lookup(key);
    remove(key);

    // unknown command codes answer without touching the tables
    request    = '0;
    request.op = hg_table_op_e'(3'd6);
    table_op(request, response);
    check(response.status == HG_TBL_NOT_FOUND, "unknown command");
  endtask

  // keys sharing both buckets force every walk back to its start
  task automatic test_revisit();
    key_t             keys            [$];
    key_t             key;
    hg_table_status_e status;
    snapshot_t        ways_before;
    snapshot_t        ways_after;
    int               revisits_before;
    int unsigned      bucket0;
    int unsigned      bucket1;
    key = random_key();
    bucket0 = model_bucket(0, key);
    bucket1 = model_bucket(1, key);
    keys.push_back(key);
    while (keys.size() < 2 * ENTRIES + 1) begin
      key = random_key();
      if (model_bucket(0, key) == bucket0 && model_bucket(1, key) == bucket1) keys.push_back(key);
    end
    for (int index = 0; index < 2 * ENTRIES; index++) begin
      insert(keys[index], hg_stream_t'(100 + index), status);
      check(status == HG_TBL_OK, "colliding keys fill both buckets");
    end
    take_snapshot(ways_before);
    revisits_before = revisits;
    insert(keys[2*ENTRIES], 12'd200, status);
    take_snapshot(ways_after);
    check(status == HG_TBL_FULL, "insert into two full shared buckets refused");
    check(revisits - revisits_before >= int'(MAX_TRIES),
          "every path came back to its start bucket");
    check(ways_before == ways_after, "refused insert left both ways unchanged");
    verify_all();
    for (int index = 0; index < 2 * ENTRIES; index++) remove(keys[index]);
  endtask

  // fill to refusal under lookup traffic, then churn
  task automatic test_fill();
    key_t             key;
    key_t             keys        [$];
    hg_table_status_e status;
    snapshot_t        ways_before;
    snapshot_t        ways_after;
    int               refused;
    int               attempts;
    load_permille = 60;
    traffic_on    = 1;
    refused       = 0;
    attempts      = 0;
    while (refused < 6 && attempts < 4 * CAPACITY) begin
      key = random_key();
      take_snapshot(ways_before);
      insert(key, hg_stream_t'($urandom_range(0, 4095)), status);
      attempts++;
      if (status == HG_TBL_FULL) begin
        take_snapshot(ways_after);
        refused++;
        check(ways_before == ways_after, "refused insert left both ways unchanged");
        host_lookup(key);
      end
    end
    $display("fill: %0d of %0d entries used after %0d attempts, %0d refused", model_table.num(),
             CAPACITY, attempts, refused);
    check(refused > 0, "table reached a refused insertion");
    check(model_table.num() > CAPACITY * 3 / 4, "table filled past three quarters");
    verify_all();

    // delete and re-insert with lookups at up to one per cycle
    for (int round = 0; round < 200; round++) begin
      bursts = (round % 4 == 0);
      keys   = model_keys;
      if ($urandom_range(0, 1) == 0 && keys.size() > 0) begin
        key = keys[$urandom_range(0, keys.size()-1)];
        remove(key);
        insert(key, hg_stream_t'($urandom_range(0, 4095)), status);
        check(status == HG_TBL_OK, "re-insert into the freed entry");
      end else begin
        insert(random_key(), hg_stream_t'($urandom_range(0, 4095)), status);
        if (keys.size() > 0) remove(keys[$urandom_range(0, keys.size()-1)]);
      end
    end
    bursts     = 0;
    traffic_on = 0;
    drain();
    verify_all();
  endtask

  initial begin
    void'($urandom(SEED));
    test_init();
    test_parser();
    test_streams();
    test_basic();
    test_revisit();
    test_fill();
    drain();
    $display(
        "lookups checked %0d (%0d hits), presence checks %0d, revisits %0d, moves %0d, writes on longer paths %0d",
        lookups_checked, lookups_hit, watch_checks, revisits, displacements, long_paths);
    check(lookups_checked > 1000, "lookup traffic ran");
    check(displacements > 0 && long_paths > 0, "insertions moved keys along paths");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #50_000_000;
    $display("FAIL: timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
