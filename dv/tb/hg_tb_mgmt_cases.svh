class hg_mgmt_cases;
  hg_tests tests;
  hg_env   env;

  function new(hg_tests base);
    tests = base;
    env   = base.env;
  endfunction

  function hg_frame host_frame(bit [47:0] destination, int length, bit [7:0] keep[$]);
    hg_frame frame = env.make_frame(destination, HostPort, length);
    frame.host_keep = keep;
    return frame;
  endfunction

  // host frames whose tkeep breaks the rules, each between good frames
  task run_host_tkeep();
    bit [7:0] shapes[$][$];
    string names[$];
    int broken = 0;
    env.api.add_stream(stream_mac(210), 12'd1, 210, 2, 9'h008);
    env.api.add_stream(stream_mac(211), 12'd1, 211, 0, 9'h010);
    env.api.add_stream(stream_mac(212), 12'd1, 212, 0, 9'h100);
    env.host_monitor.ready_percent = 80;

    shapes.push_back('{8'hff, 8'hff, 8'hff, 8'hff, 8'hff, 8'hff, 8'hff, 8'hb7});
    names.push_back("hole in the last beat");
    shapes.push_back('{8'hff, 8'hff, 8'hff, 8'hef, 8'hff, 8'hff, 8'hff, 8'hff, 8'h0f});
    names.push_back("hole in a middle beat");
    shapes.push_back('{8'hff, 8'hff, 8'hff, 8'hff, 8'hff, 8'hff, 8'hff, 8'hff, 8'h00});
    names.push_back("empty last beat");
    shapes.push_back('{8'hff, 8'hff, 8'hff, 8'h0f, 8'hff, 8'hff, 8'hff, 8'hff, 8'h03});
    names.push_back("partial middle beat");
    shapes.push_back('{8'hff, 8'hff, 8'hff, 8'hff, 8'hff, 8'hff, 8'hff, 8'hfe});
    names.push_back("last beat not starting at byte 0");
    shapes.push_back('{8'hff, 8'hff, 8'hff, 8'hff, 8'hff, 8'hff, 8'hff, 8'hff, 8'h00, 8'hff});
    names.push_back("empty middle beat");
    shapes.push_back('{8'hff, 8'hff, 8'hff, 8'h00});
    names.push_back("empty last beat of a short frame");
    shapes.push_back('{8'hff, 8'h7f, 8'hff, 8'hff, 8'hff, 8'hff, 8'hff, 8'hff, 8'h01});
    names.push_back("partial second beat");

    // good frames with every valid last-beat size around each broken one
    foreach (shapes[i]) begin
      bit [7:0] keep[$] = shapes[i];
      int bytes = 0;
      hg_frame frame;
      foreach (keep[beat]) bytes += $countones(keep[beat]);
      env.host_driver.send(env.make_frame(stream_mac(210 + i % 2), HostPort, 64 + 8 * i + i % 8));
      frame = host_frame(stream_mac(210 + i % 2), bytes, keep);
      if (hg_model::host_keep_error_beat(frame) < 0)
        tb_error($sformatf("shape %0d is not broken", i));
      broken++;
      env.host_driver.send(frame);
      env.host_driver.send(env.make_frame(stream_mac(212), HostPort, 60 + 8 * i + (7 - i % 8)));
    end

    // one broken frame with a header in its broken first beat, and back to back with gaps
    begin
      hg_frame frame = host_frame(
          stream_mac(211), 66, '{8'h3f, 8'hff, 8'hff, 8'hff, 8'hff, 8'hff, 8'hff, 8'hff, 8'hff}
      );
      frame.data[0] = 8'hee;
      env.host_driver.send(frame);
      names.push_back("partial first beat");
      broken++;
    end
    for (int i = 0; i < 6; i++)
      env.host_driver.send(env.make_frame(stream_mac(211), HostPort, 100));
    env.host_driver.idle_percent = 40;
    foreach (shapes[i]) begin
      bit [7:0] keep[$] = shapes[i];
      int bytes = 0;
      foreach (keep[beat]) bytes += $countones(keep[beat]);
      env.host_driver.send(host_frame(stream_mac(210), bytes, keep));
      env.host_driver.send(env.make_frame(stream_mac(210), HostPort, 61 + i));
      broken++;
    end

    // frames past 9,212 bytes: a broken beat before the cut is CODE, after it OVERSIZE
    begin
      bit [7:0] keep[$];
      hg_frame frame;
      for (int beat = 0; beat < 1165; beat++) keep.push_back(beat == 1000 ? 8'h7f : 8'hff);
      frame = host_frame(stream_mac(211), 1164 * 8 + 7, keep);
      env.host_driver.send(frame);
      broken++;
      keep[1000] = 8'hff;
      keep[1160] = 8'hf0;
      env.host_driver.send(host_frame(stream_mac(211), 1164 * 8 + 4, keep));
      env.host_driver.send(env.make_frame(stream_mac(211), HostPort, 9300));
      env.host_driver.send(env.make_frame(stream_mac(211), HostPort, 9212));
    end

    // the other ports keep forwarding to the host
    for (int port = 0; port < 8; port++)
      env.drivers[port].send(env.make_frame(stream_mac(212), port, 200 + port));
    tests.finish_and_check('{210, 211, 212});
    if (env.model.ingress_count[HostPort][ReasonCode].frames != longint'(broken))
      tb_error($sformatf(
               "model expects %0d CODE frames on the host port, %0d were sent broken",
               env.model.ingress_count[HostPort][ReasonCode].frames,
               broken
               ));
    tests.results = $sformatf(
        "%0d broken host frames (%0d shapes), %0d good host frames, %0d oversize, %0d frames in all",
        broken,
        names.size(),
        env.model.ingress_count[HostPort][ReasonForwarded].frames,
        env.model.ingress_count[HostPort][ReasonOversize].frames,
        env.model.expects.size()
    );
  endtask

  // waits for a start character on a port's transmit side, counting words from the call
  task wait_tx_start(int port, output int words, output int lane);
    virtual hg_xgmii_if link = tx_vif[port];
    words = 0;
    lane  = 0;
    while (words < 20000) begin
      @(negedge link.clk);
      if (link.c[0] && link.d[7:0] == 8'hfb) begin
        lane = 0;
        return;
      end
      if (link.c[4] && link.d[39:32] == 8'hfb) begin
        lane = 4;
        return;
      end
      words++;
    end
    tb_error($sformatf("port %0d: no frame started within %0d words", port, words));
  endtask

  // the transmit reset falls at a chosen word of port 1's frame; the frames on the other
  // ports end up to 137 words after it, so every port meets the reset at another point
  task run_reset_tx_last_beat();
    int rounds;
    int offsets[3] = '{-1, 0, 1};
    int cut = 0;
    int complete = 0;
    int missing = 0;
    int not_idle = 0;
    bit [31:0] idle_free;
    bit [31:0] value;
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 24;
    tests.add_port_streams();
    tests.queue_traffic(3);
    env.drain(100000000.0);
    env.bus.read(RegFreeCells, idle_free);

    for (int round = 0; round < rounds; round++) begin
      int length = 1400 + (5 * round) % 32;
      int shift = round % 17;
      int offset = offsets[round%3];
      int words;
      int lane;
      realtime base = $realtime + 200000.0;
      env.model.reset_drop_allowed = 1'b1;
      for (int port = 0; port < 8; port++) begin
        hg_frame frame = env.make_frame(stream_mac(100 + (port + 1) % 8), port, length + port);
        hg_frame second = env.make_frame(stream_mac(100 + (port + 1) % 8), port, 60 + 8 * port);
        frame.not_before  = base + (port == 0 ? 0.0 : real'(17 * port + shift) * 6400.0);
        second.not_before = frame.not_before;
        env.drivers[port].send(frame);
        env.drivers[port].send(second);
      end

      // port 1's terminate is at lane + length + 12 after its start character
      wait_tx_start(1, words, lane);
      repeat ((lane + length + 12) / 8 + offset) @(negedge ctrl_vif.clk_tx);
      #(1000.0);
      ctrl_vif.rst_tx_n = 1'b0;
      fork
        env.check_tx_idle(1'b1);
      join_none
      repeat (3 + round % 5) @(posedge ctrl_vif.clk_tx);
      @(negedge ctrl_vif.clk_tx);
      ctrl_vif.rst_tx_n = 1'b1;
      #(3000000.0);
      env.model.reset_drop_allowed = 1'b0;
    end
    env.drain(100000000.0);

    // copies cut on the wire end in idle
    foreach (env.model.expects[i]) begin
      hg_expect outcome = env.model.expects[i];
      if (!outcome.reset_drop_allowed) continue;
      if (outcome.aborted != 0) cut++;
      if (outcome.delivered != 0) complete++;
      if ((outcome.delivered | outcome.aborted) == 0) missing++;
    end
    foreach (env.monitors[port]) env.monitors[port].clear_violations();
    foreach (env.error_ended[i]) begin
      hg_frame frame = env.error_ended[i];
      if (frame.egress == HostPort || frame.end_char == 8'h07) continue;
      not_idle++;
      if (not_idle <= 5)
        tb_error($sformatf(
                 "port %0d: frame cut by a transmit reset ended with control 0x%02x",
                 frame.egress,
                 frame.end_char
                 ));
    end

    // everything after the resets is forwarded and every cell comes back
    tests.queue_traffic(8);
    tests.finish_and_check('{100, 101, 102, 103, 104, 105, 106, 107});
    env.bus.read(RegFreeCells, value);
    if (value != idle_free)
      tb_error($sformatf("FREE_CELLS %0d after the resets, %0d before", value, idle_free));
    env.bus.read(RegLostCells, value);
    if (value != 0) tb_error($sformatf("LOST_CELLS %0d", value));
    tests.check_link_errors();
    tests.results = $sformatf(
        {
          "%0d transmit resets around the last word of port 1's frame (offsets -1, 0, +1 words), ",
          "copies complete %0d, cut %0d, never started %0d, ",
          "cut with another character %0d"
        },
        rounds,
        complete,
        cut,
        missing,
        not_idle
    );
  endtask
endclass
