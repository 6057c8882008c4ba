class hg_underrun_tests;
  hg_tests tests;
  hg_env   env;

  // port whose buffer reads are withheld, and for how long
  int      port      = 3;
  realtime hold_time = 3000000.0;

  function new(hg_tests owner);
    tests = owner;
    env   = owner.env;
  endfunction

  task wait_tx_cycles(int cycles);
    repeat (cycles) @(posedge ctrl_vif.clk_tx);
  endtask

  // A long frame starts on the wire, then its port gets no buffer read for a
  // while, so the transmit FIFO runs dry inside the frame.
  task run_tx_underrun();
    int      source = (port + 7) % 8;
    hg_frame cut;
    hg_frame after;
    int      cut_outcomes;

    tests.add_port_streams();
    tests.queue_traffic(4);
    env.drain(50000000.0);

    env.model.underrun_allowed = 1'b1;
    cut = env.make_frame(stream_mac(100 + port), source, 1500);
    env.drivers[source].send(cut);
    while (env.monitors[port].state != hg_xgmii_monitor::Data) wait_tx_cycles(1);
    ctrl_vif.read_hold[port] = 1'b1;
    #(hold_time);
    ctrl_vif.read_hold[port] = 1'b0;
    env.drain(50000000.0);
    env.model.underrun_allowed = 1'b0;

    // the frames after it leave whole, one of each length class
    after = env.make_frame(stream_mac(100 + port), source, 1500);
    env.drivers[source].send(after);
    env.drivers[source].send(env.make_frame(stream_mac(100 + port), source, 60));
    tests.queue_traffic(4);
    tests.finish_and_check('{100, 101, 102, 103, 104, 105, 106, 107});

    cut_outcomes = 0;
    foreach (env.model.expects[i]) begin
      hg_expect outcome = env.model.expects[i];
      if (outcome.frame == cut) begin
        cut_outcomes++;
        if (!outcome.aborted[port])
          tb_error($sformatf("the starved frame left port %0d without an error character", port));
      end
      if (outcome.frame == after && !outcome.delivered[port])
        tb_error("the frame after the underrun was not forwarded whole");
    end
    if (cut_outcomes != 1) tb_error("the starved frame was not predicted");
    tests.check_link_errors();
    tests.results = $sformatf("port %0d held for %.0f ns", port, hold_time / 1000.0);
  endtask
endclass
