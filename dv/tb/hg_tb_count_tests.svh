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
endclass
