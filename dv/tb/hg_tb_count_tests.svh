class hg_count_tests;
  hg_tests tests;
  hg_env   env;

  function new(hg_tests parent);
    tests = parent;
    env   = parent.env;
  endfunction

  task run(string name);
    case (name)
      "high_words": run_high_words();
      "counter_carry": run_counter_carry();
      default: tb_error($sformatf("unknown count test %s", name));
    endcase
  endtask

  function real arrival_of(hg_frame frame);
    foreach (env.model.expects[i])
    if (env.model.expects[i].frame == frame) return env.model.expects[i].arrival_ns;
    tb_error($sformatf("%s was not predicted", frame.describe()));
    return 0.0;
  endfunction

  // wait until the model's synchronized time reaches ns
  task wait_until_ns(real ns);
    real now_ns = env.model.ns_at($realtime);
    if (ns > now_ns) #((ns - now_ns) / env.model.ns_per_cycle * env.model.core_period);
  endtask

  task expect_near(string what, longint unsigned seen, real expected, real tolerance);
    real error = real'(seen) - expected;
    if (error < -tolerance || error > tolerance)
      tb_error($sformatf("%s: %0d (0x%016x) ns, expected %.1f ns", what, seen, seen, expected));
  endtask

  // time and arrival stamps cross bit 32 of the ns count, and each high word
  // must come from the read of its low word
  task run_high_words();
    longint unsigned ns;
    realtime sampled;
    bit [31:0] low;
    bit [31:0] high;
    hg_frame first;
    hg_frame second;
    real first_ns;
    real second_ns;
    longint unsigned carry = 64'h1_0000_0000;
    longint unsigned start_ns = carry - 40000;

    env.api.add_stream(stream_mac(1), 12'd1, 420, 0, 9'h002);

    // time set shortly before the carry
    env.bus.write(RegTimeSetLo, start_ns[31:0]);
    env.bus.write(RegTimeSetHi, start_ns[63:32]);
    #(1000000.0);
    env.api.calibrate_time();
    if (env.model.ns_origin < real'(start_ns) || env.model.ns_origin > real'(start_ns) + 3000.0)
      tb_error($sformatf("time %.0f ns after setting %0d ns", env.model.ns_origin, start_ns));

    // arrival before the carry, its low word read and its high word latched
    first = env.make_frame(stream_mac(1), 0, 100);
    env.drivers[0].send(first);
    #(5000000.0);
    first_ns = arrival_of(first);
    env.bus.read(reg_arrival_lo(0), low);
    expect_near("ARRIVAL_LO before the carry", {32'h0, low}, first_ns, 20.0);

    // a second arrival after the carry leaves both latched high words alone
    wait_until_ns(real'(carry) + 5000.0);
    second = env.make_frame(stream_mac(1), 0, 100);
    env.drivers[0].send(second);
    #(5000000.0);
    second_ns = arrival_of(second);
    if (second_ns < real'(carry)) tb_error($sformatf("second frame arrived at %.0f ns", second_ns));
    env.bus.read(reg_arrival_lo(0) + 4, high);
    if (high != 0) tb_error($sformatf("ARRIVAL_HI 0x%08x, latched before the carry", high));
    env.bus.read(RegTimeNsHi, high);
    if (high != 0) tb_error($sformatf("TIME_NS_HI 0x%08x, latched before the carry", high));

    // fresh reads see the carry
    env.api.read_arrival(0, ns);
    expect_near("arrival after the carry", ns, second_ns, 20.0);
    env.api.read_time(ns, sampled);
    expect_near("time after the carry", ns, env.model.ns_at(sampled), 20.0);
    if (ns[63:32] != 1) tb_error($sformatf("TIME_NS_HI 0x%08x after the carry", ns[63:32]));

    tests.finish_and_check('{420});
    tests.results = $sformatf("arrivals at %.0f and %.0f ns, time %0d ns at the end", first_ns,
                              second_ns, ns);
  endtask

  task wait_until_continuous(real ns);
    real now_ns = env.model.continuous_at($realtime);
    if (ns > now_ns) #((ns - now_ns) / env.model.ns_per_cycle * env.model.core_period);
  endtask

  function hg_counter_t model_row(hg_load_e block, int row);
    hg_counter_t zero = '{default: 0};
    case (block)
      LoadIngress: return env.model.ingress_count[row/16][row%16];
      LoadEgress:  return env.model.egress_count[row/EgressKinds][row%EgressKinds];
      default: begin
        if (env.model.stream_count.exists(row)) return env.model.stream_count[row];
        return zero;
      end
    endcase
  endfunction

  task expect_row(string what, hg_counter_t seen, hg_counter_t expected);
    if (seen.frames != expected.frames || seen.bytes != expected.bytes || seen.drops != expected.drops)
      tb_error($sformatf(
               "%s: 0x%016x/0x%016x/0x%016x frames/bytes/drops, expected 0x%016x/0x%016x/0x%016x",
               what,
               seen.frames,
               seen.bytes,
               seen.drops,
               expected.frames,
               expected.bytes,
               expected.drops
               ));
  endtask

  task expect_word(string what, bit [31:0] seen, bit [31:0] expected);
    if (seen != expected) tb_error($sformatf("%s 0x%08x, expected 0x%08x", what, seen, expected));
  endtask

  // two frames of stream 420 and one with a bad FCS into port 0, then the
  // model's counts once they have left
  task send_batch();
    hg_frame frame;
    env.drivers[0].send(env.make_frame(stream_mac(1), 0, 100));
    env.drivers[0].send(env.make_frame(stream_mac(1), 0, 100));
    frame = env.make_frame(stream_mac(1), 0, 80);
    frame.bad_fcs = 1'b1;
    env.drivers[0].send(frame);
    env.drain(100000000.0);
    env.model.finish();
  endtask

  task check_rows(string when, hg_load_e blocks[4], int rows[4]);
    hg_counter_t seen;
    foreach (rows[i]) begin
      env.api.read_counter(blocks[i], rows[i], seen);
      expect_row($sformatf("%s, %s row %0d", when, blocks[i].name(), rows[i]), seen,
                 model_row(blocks[i], rows[i]));
    end
  endtask

  // The low words of one row are read just before the batch that carries
  // into its high words, and the high words just after it, without a new
  // CNT_SELECT. They must come from the same copy, so from before the carry.
  task carry_row(hg_load_e block, int row, hg_load_e blocks[4], int rows[4], int batch);
    hg_counter_t earlier = model_row(block, row);
    hg_counter_t later;
    bit [31:0] value;
    string what = $sformatf("%s row %0d", block.name(), row);

    env.bus.write(RegCntSelect, 32'(row) | 32'(int'(block) << 16));
    env.bus.read(RegCntFramesLo, value);
    expect_word({"CNT_FRAMES_LO of ", what, " before the carry"}, value, earlier.frames[31:0]);
    env.bus.read(RegCntBytesLo, value);
    expect_word({"CNT_BYTES_LO of ", what, " before the carry"}, value, earlier.bytes[31:0]);
    env.bus.read(RegCntDropsLo, value);
    expect_word({"CNT_DROPS_LO of ", what, " before the carry"}, value, earlier.drops[31:0]);

    send_batch();
    later = model_row(block, row);
    if (later.frames[63:32] == earlier.frames[63:32] || later.bytes[63:32] == earlier.bytes[63:32])
      tb_error($sformatf("batch %0d does not carry in %s", batch, what));

    env.bus.read(RegCntFramesHi, value);
    expect_word({"CNT_FRAMES_HI of ", what, " after the carry"}, value, earlier.frames[63:32]);
    env.bus.read(RegCntBytesHi, value);
    expect_word({"CNT_BYTES_HI of ", what, " after the carry"}, value, earlier.bytes[63:32]);
    env.bus.read(RegCntDropsHi, value);
    expect_word({"CNT_DROPS_HI of ", what, " after the carry"}, value, earlier.drops[63:32]);

    check_rows($sformatf("after batch %0d", batch), blocks, rows);
  endtask

  // A high word read after a new CNT_SELECT belongs to the new row, even
  // though the low word read before it came from another row.
  task switch_rows(hg_load_e first_block, int first_row, hg_load_e second_block, int second_row);
    hg_counter_t first = model_row(first_block, first_row);
    hg_counter_t second = model_row(second_block, second_row);
    bit [31:0] value;

    if (first.frames[63:32] == second.frames[63:32] || first.bytes[63:32] == second.bytes[63:32])
      tb_error("rows of the select switch have equal high words");
    env.bus.write(RegCntSelect, 32'(first_row) | 32'(int'(first_block) << 16));
    env.bus.read(RegCntFramesLo, value);
    expect_word("CNT_FRAMES_LO of the first row", value, first.frames[31:0]);
    env.bus.read(RegCntBytesLo, value);
    expect_word("CNT_BYTES_LO of the first row", value, first.bytes[31:0]);
    env.bus.write(RegCntSelect, 32'(second_row) | 32'(int'(second_block) << 16));
    env.bus.read(RegCntFramesHi, value);
    expect_word("CNT_FRAMES_HI after a new select", value, second.frames[63:32]);
    env.bus.read(RegCntBytesHi, value);
    expect_word("CNT_BYTES_HI after a new select", value, second.bytes[63:32]);
  endtask

  // counter rows and continuous time loaded a few frames, bytes and ns below
  // a carry into their high words
  task run_counter_carry();
    longint unsigned carry = 64'h1_0000_0000;
    hg_load_e blocks[4] = '{LoadStream, LoadIngress, LoadIngress, LoadEgress};
    int rows[4] = '{420, ReasonForwarded, ReasonFcs, EgressKinds + KindSent};
    hg_counter_t presets[4];
    longint unsigned ns;
    longint unsigned latched;
    realtime sampled;
    bit [31:0] low;
    bit [31:0] high;
    real before_error;
    real after_error;

    // Each batch adds two frames of 100 bytes to the forwarded rows, and one
    // of 80 bytes to the FCS row and the stream's drops. The stream row
    // carries in batch 1, the ingress rows of port 0 in batch 2 and the
    // egress row of port 1, from a high word of 1, in batch 3.
    presets[0] = '{frames: carry - 3, bytes: carry - 250, drops: carry - 2};
    presets[1] = '{frames: carry - 5, bytes: carry - 430, drops: 0};
    presets[2] = '{frames: carry - 3, bytes: carry - 180, drops: 0};
    presets[3] = '{frames: 2 * carry - 7, bytes: 2 * carry - 610, drops: 0};

    env.api.add_stream(stream_mac(1), 12'd1, 420, 0, 9'h002);
    foreach (rows[i]) env.api.load_counter(blocks[i], rows[i], presets[i]);
    env.model.finish();
    check_rows("after the load", blocks, rows);

    send_batch();
    check_rows("after batch 0", blocks, rows);
    carry_row(LoadStream, rows[0], blocks, rows, 1);
    carry_row(LoadIngress, rows[1], blocks, rows, 2);
    carry_row(LoadEgress, rows[3], blocks, rows, 3);
    switch_rows(LoadStream, rows[0], LoadEgress, rows[3]);

    // continuous time 5 us below the carry, its low word read 1 us before
    // the carry and its high word 1 us after it, while frames keep flowing
    env.api.load_continuous(carry - 5000);
    wait_until_continuous(real'(carry) - 1000.0);
    env.bus.read(RegTimeNsLo, low);
    sampled = env.bus.last_address_time + env.model.core_period;
    latched = longint'(env.model.continuous_at(sampled));
    if (latched >= carry) tb_error($sformatf("TIME_NS_LO read at %0d ns, after the carry", latched));
    env.bus.read(RegTimeContLo, low);
    expect_near("TIME_CONT_LO before the carry", {latched[63:32], low},
                env.model.continuous_at(sampled), 5.0);
    fork
      repeat (8) begin
        env.drivers[0].send(env.make_frame(stream_mac(1), 0, 100));
        #(1000000.0);
      end
      begin
        wait_until_continuous(real'(carry) + 1000.0);
        env.bus.read(RegTimeContHi, high);
        expect_word("TIME_CONT_HI after the carry", high, latched[63:32]);
        before_error = real'({high, low}) - env.model.continuous_at(sampled);
      end
    join

    // fresh reads see the carry
    env.api.read_continuous(ns, sampled);
    after_error = real'(ns) - env.model.continuous_at(sampled);
    expect_near("continuous time after the carry", ns, env.model.continuous_at(sampled), 5.0);
    if (ns[63:32] != 1) tb_error($sformatf("TIME_CONT_HI 0x%08x after the carry", ns[63:32]));

    tests.finish_and_check('{420});
    tests.results = $sformatf(
        "rows carried in batches 1 to 3, continuous time %.1f and %.1f ns from the model, 0x%016x",
        before_error,
        after_error,
        ns
    );
  endtask
endclass
