class hg_egress_tests;
  hg_tests          tests;
  hg_env            env;

  // FREE_CELLS sampled over the bus while traffic runs
  bit               sampling;
  bit               sampler_busy;
  int unsigned      free_samples;
  bit        [13:0] free_min;
  realtime          sample_interval = 100000.0;

  function new(hg_tests owner);
    tests = owner;
    env   = owner.env;
  endfunction

  task run(string name);
    case (name)
      "throughput_random_long": run_throughput_long(0);
      "throughput_mix_long": run_throughput_long(1);
      default: tb_error($sformatf("unknown egress test %s", name));
    endcase
  endtask

  task sample_free_cells();
    bit [31:0] value;
    sampler_busy = 1'b1;
    while (sampling) begin
      env.bus.read(RegFreeCells, value);
      free_samples++;
      if (value[13:0] < free_min) free_min = value[13:0];
      #(sample_interval);
    end
    sampler_busy = 1'b0;
  endtask

  // wire time of a frame at 10 Gb/s: preamble, frame, FCS and the 12-byte mean gap
  function realtime wire_time(int length);
    return real'(length + 4 + 8 + 12) * 800.0;
  endfunction

  // Every port sends to port + shift for at least load_ns between its first
  // and its last start, so each permutation holds that much full load.
  task run_throughput_long(int mode);
    int shifts = mode == 0 ? 7 : 3;
    longint load_ns;
    int offered;
    int lost;
    real offered_min = 1.0e9;
    real offered_max = 0.0;
    real achieved_min = 1.0e9;
    real achieved_max = 0.0;
    real span_min_us = 1.0e9;
    bit [31:0] idle_free;
    bit [31:0] value;
    bit [31:0] lost_cells;
    if (!$value$plusargs("LOAD_NS=%d", load_ns)) load_ns = 1000000;

    // receive clocks up to 100 ppm slower than the transmit clock
    foreach (rx_vif[port]) rx_vif[port].period = 6400.0 * (1.0 + 12.5e-6 * port);
    tests.add_port_streams();
    env.bus.read(RegFreeCells, idle_free);

    free_min = idle_free[13:0];
    free_samples = 0;
    sampling = 1'b1;
    fork
      sample_free_cells();
    join_none

    offered = 0;
    for (int shift = 1; shift <= shifts; shift++) begin
      longint unsigned bytes_before_last[8];
      realtime load_before_last[8];
      int sent[8];

      for (int port = 0; port < 8; port++) begin
        env.drivers[port].first_start = 0.0;
        env.monitors[port].reset_window();
        bytes_before_last[port] = 0;
        load_before_last[port] = 0.0;
        sent[port] = 0;
        while (load_before_last[port] < real'(load_ns) * 1000.0) begin
          int length = tests.random_length(mode);
          hg_frame frame = env.make_frame(stream_mac(100 + (port + shift) % 8), port, length);
          if (sent[port] > 0) begin
            bytes_before_last[port] += tests.frame_bytes_last(port);
            load_before_last[port] += wire_time(env.drivers[port].pending[$].data.size());
          end
          env.drivers[port].send(frame);
          sent[port]++;
          offered++;
        end
      end
      env.drain(real'(load_ns) * 3000.0 + 20000000.0, 3000000.0);

      // offered rate at the receive side and achieved rate at the destination
      for (int port = 0; port < 8; port++) begin
        hg_xgmii_monitor sink = env.monitors[(port + shift) % 8];
        realtime span = env.drivers[port].last_start - env.drivers[port].first_start;
        realtime out_span = sink.window_last - sink.window_first;
        real offered_gbps = 0.0;
        real achieved_gbps = 0.0;
        if (span > 0.0) offered_gbps = real'(bytes_before_last[port]) * 8.0 / span * 1.0e3;
        if (out_span > 0.0)
          achieved_gbps = real'(sink.window_bytes - sink.window_last_bytes) * 8.0 / out_span * 1.0e3;
        if (span * 1.0e-6 < span_min_us) span_min_us = span * 1.0e-6;
        if (offered_gbps < offered_min) offered_min = offered_gbps;
        if (offered_gbps > offered_max) offered_max = offered_gbps;
        if (achieved_gbps < achieved_min) achieved_min = achieved_gbps;
        if (achieved_gbps > achieved_max) achieved_max = achieved_gbps;
        if (span < real'(load_ns) * 1000.0)
          tb_error($sformatf("shift %0d port %0d: load of %.1f us, under %0d ns", shift, port,
                             span * 1.0e-6, load_ns));
        if (sink.window_frames != sent[port])
          tb_error($sformatf("shift %0d: port %0d sent %0d good frames of %0d from port %0d",
                             shift, (port + shift) % 8, sink.window_frames, sent[port], port));
      end
    end

    sampling = 1'b0;
    wait (!sampler_busy);
    tests.finish_and_check('{100, 101, 102, 103, 104, 105, 106, 107});
    lost = 0;
    foreach (env.model.expects[i]) if (env.model.expects[i].delivered == 0) lost++;
    env.bus.read(RegFreeCells, value);
    if (value != idle_free)
      tb_error($sformatf("FREE_CELLS %0d at the end, %0d before", value, idle_free));
    env.bus.read(RegLostCells, lost_cells);
    if (lost_cells != 0) tb_error($sformatf("LOST_CELLS %0d", lost_cells));
    if (lost != 0) tb_error($sformatf("%0d frames lost at full load", lost));

    tests.results = $sformatf(
        {
          "permutations %0d, load at least %.1f us per port and permutation, offered %0d, ",
          "forwarded %0d, lost %0d, offered %.2f to %.2f Gb/s per port, achieved %.2f to ",
          "%.2f Gb/s per port (frame and FCS), peak occupancy %0d cells (FREE_CELLS %0d idle, ",
          "lowest %0d in %0d reads)"
        },
        shifts,
        span_min_us,
        offered,
        env.model.count_final(
            ReasonForwarded
        ),
        lost,
        offered_min,
        offered_max,
        achieved_min,
        achieved_max,
        idle_free - 32'(free_min),
        idle_free,
        free_min,
        free_samples
    );
    tests.check_link_errors();
  endtask
endclass
