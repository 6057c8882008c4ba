localparam int LinkMulticastFrames = 6;
localparam int LinkCycleFrames = 80;

typedef struct {
  int       ram;
  int       stream;
  bit [8:0] mask;
} hg_link_round_t;

class hg_link_tests;
  hg_tests tests;
  hg_env   env;
  int      checks;

  function new(hg_tests parent);
    tests = parent;
    env   = parent.env;
  endfunction

  task run(string name);
    case (name)
      "ecc_link_b_multicast": run_link_multicast();
      default: tb_error($sformatf("unknown link test %s", name));
    endcase
  endtask

  task wait_injected(int ram, string what);
    bit [31:0] value;
    int polls = 0;
    do begin
      env.bus.read(RegEccInject, value);
      polls++;
    end while (value[ram] && polls < 20000);
    if (value[ram]) tb_error($sformatf("ECC_INJECT 0x%08x still armed %s", value, what));
  endtask

  function string log_text(bit [31:0] words[4]);
    return $sformatf("counts %0d/%0d, first 0x%08x, last 0x%08x", words[0], words[1], words[2],
                     words[3]);
  endfunction

  // unicast frames, enough to pass every cell through the free lists; each MAC port sends to
  // the next one and the host to itself, so no egress port is oversubscribed
  task cycle_buffer(output int bytes);
    bytes = 0;
    for (int i = 0; i < LinkCycleFrames; i++) begin
      for (int port = 0; port < AllPorts; port++) begin
        int length = 60 + $urandom_range(1454);
        int target = port == HostPort ? HostPort : (port + 1) % MacPorts;
        tests.send(port, env.make_frame(stream_mac(100 + target), port, length));
        bytes += length;
      end
    end
    env.drain(100000000.0);
  endtask

  // A single-bit error in the next write of one cell link copy, then multicast frames whose
  // copies start together because every egress port is idle. The repair goes to both copies
  // before the read is answered, so the error is logged once, whatever the number of copies.
  task link_round(hg_link_round_t round, output bit [31:0] words[4][4], output int cycled);
    string what = $sformatf("copy %s, mask 0x%03x", round.ram == 1 ? "A" : "B", round.mask);
    hg_frame frames[$];
    bit [31:0] value;
    bit [31:0] expected_irq = 32'h0000_1000 | (32'h10 << round.ram);

    env.drain(20000000.0);
    env.bus.write(RegEccClear, 32'hf);
    env.bus.write(RegIrqStatus, 32'hffff_ffff);
    env.bus.write(RegEccInject, 32'h0);
    env.bus.write(RegEccInject, 32'(1 << round.ram));

    for (int i = 0; i < LinkMulticastFrames; i++) begin
      hg_frame frame = env.make_frame(stream_mac(round.stream), 0, $urandom_range(1000, 200));
      frames.push_back(frame);
      env.drivers[0].send(frame);
    end
    wait_injected(round.ram, {"after the multicast frames, ", what});
    env.drain(50000000.0);

    // every copy whole
    foreach (env.model.expects[i]) begin
      hg_expect outcome = env.model.expects[i];
      foreach (frames[j]) begin
        if (outcome.frame != frames[j]) continue;
        checks++;
        if (outcome.delivered != round.mask || outcome.aborted != 0)
          tb_error($sformatf("%s: frame %0d of %0d bytes delivered on 0x%03x, cut on 0x%03x", what,
                             j, frames[j].data.size(), outcome.delivered, outcome.aborted));
      end
    end

    cycle_buffer(cycled);

    for (int ram = 0; ram < 4; ram++)
      for (int word = 0; word < 4; word++) env.bus.read(reg_ecc(ram, word), words[ram][word]);
    checks++;
    if (words[round.ram][0] != 1 || words[round.ram][1] != 0)
      tb_error($sformatf("%s: cell link log %0d %s, expected one corrected error", what, round.ram,
                         log_text(words[round.ram])));
    checks++;
    if (words[round.ram][2][31:30] != 2'b10 || words[round.ram][2][25:18] == 0
        || words[round.ram][2][17:0] >= 18'(BufferCells))
      tb_error($sformatf("%s: ECC_FIRST 0x%08x is not a corrected error of a cell", what,
                         words[round.ram][2]));
    checks++;
    if (words[round.ram][3] != words[round.ram][2])
      tb_error($sformatf("%s: ECC_LAST 0x%08x differs from ECC_FIRST 0x%08x", what,
                         words[round.ram][3], words[round.ram][2]));
    for (int ram = 0; ram < 4; ram++) begin
      if (ram == round.ram) continue;
      checks++;
      if (words[ram][0] != 0 || words[ram][1] != 0 || words[ram][2] != 0 || words[ram][3] != 0)
        tb_error($sformatf("%s: ECC log %0d %s, expected empty", what, ram, log_text(words[ram])));
    end
    checks++;
    env.bus.read(RegIrqStatus, value);
    if (value != expected_irq)
      tb_error($sformatf("%s: IRQ_STATUS 0x%08x, expected 0x%08x", what, value, expected_irq));
    checks++;
    env.bus.read(RegEccInject, value);
    if (value[3:0] != 0) tb_error($sformatf("%s: ECC_INJECT 0x%08x still armed", what, value));
  endtask

  task run_link_multicast();
    hg_link_round_t rounds[3] = '{
        '{ram: 2, stream: 700, mask: 9'h10e},
        '{ram: 1, stream: 700, mask: 9'h10e},
        '{ram: 2, stream: 701, mask: 9'h1ff}
    };
    bit [31:0] words[4][4];
    string figures = "";
    int cycled;
    int cycled_total = 0;

    tests.add_port_streams();
    env.api.add_stream(stream_mac(700), 12'd1, 700, 3, 9'h10e);
    env.api.add_stream(stream_mac(701), 12'd1, 701, 3, 9'h1ff);

    foreach (rounds[i]) begin
      link_round(rounds[i], words, cycled);
      cycled_total += cycled;
      figures = {
        figures,
        $sformatf(
            "%scopy %s to 0x%03x: %0d corrected, first 0x%08x, last 0x%08x",
            i == 0 ? "" : "; ",
            rounds[i].ram == 1 ? "A" : "B",
            rounds[i].mask,
            words[rounds[i].ram][0],
            words[rounds[i].ram][2],
            words[rounds[i].ram][3]
        )
      };
    end

    tests.finish_and_check('{100, 101, 102, 103, 104, 105, 106, 107, 108, 700, 701});
    tests.check_link_errors();
    tests.results = $sformatf(
        "%s; %0d multicast frames and %0d KB of unicast frames after them per round, %0d checks",
        figures,
        LinkMulticastFrames,
        cycled_total / 1000 / $size(rounds),
        checks
    );
  endtask
endclass
