localparam real BurstLeadNs = 2000.0;
localparam real BurstTailNs = 3000.0;
localparam int BurstBackToBackWrites = 300;
localparam int BurstFiledWrites = 37;
localparam int BurstFiledSpacing = 44;
localparam int BurstSpanCycles = 1584;
localparam int unsigned BurstLongestCycle = 1_000_000_000;
localparam int unsigned BurstShortCycle = 50_000;
localparam int unsigned BurstResetCycle = 1_000_000;

// one burst of register writes under traffic
typedef struct {
  int      writes;
  int      spacing;
  int      shift;
  longint  first;
  longint  last;
  int      closest;
  int      widest;
  realtime began;
  realtime ended;
  int      lost_ahead;
  int      lost_amid;
  int      lost_behind;
} hg_burst_t;

class hg_burst_tests;
  hg_tests       tests;
  hg_env         env;
  hg_cycle_clock clock;
  bit            feeding;
  int            shift;
  hg_frame       offered      [$];
  int            sources      [$];
  int            destinations [$];
  int            delivered    [$];
  int unsigned   strays;
  int unsigned   repeats;
  hg_burst_t     bursts       [$];
  bit     [31:0] cycle_len    = BurstResetCycle;
  int unsigned   checked_times;

  function new(hg_tests base);
    tests = base;
    env   = base.env;
    clock = new(base.env.bus);
  endfunction

  task run(string name);
    case (name)
      "time_set_burst": run_burst(RegTimeSetHi, "TIME_SET_HI");
      "cycle_len_burst": run_burst(RegCycleLen, "CYCLE_LEN");
      default: tb_error($sformatf("unknown burst test %s", name));
    endcase
  endtask

  // traffic

  function void offer(int port);
    int destination = port == HostPort ? HostPort : (port + shift) % MacPorts;
    hg_frame frame = env.make_frame(stream_mac(100 + destination), port, $urandom_range(300, 60));
    tests.send(port, frame);
    offered.push_back(frame);
    sources.push_back(port);
    destinations.push_back(destination);
    delivered.push_back(0);
  endfunction

  // every input keeps a frame waiting behind the one it sends, so no receiver idles
  task feed();
    while (feeding) begin
      for (int port = 0; port < MacPorts; port++)
        if (env.drivers[port].pending.size() < 2) offer(port);
      if (env.host_driver.pending.size() < 2) offer(HostPort);
      #(20000.0);
    end
  endtask

  // register writes

  function bit [31:0] burst_value(bit [15:0] address, int index, int writes);
    if (address == RegTimeSetHi) return 32'($urandom_range(15));
    if (index % 4 == 3 && index != writes - 1) return 32'($urandom_range(BurstLongestCycle, 512));
    return 32'($urandom_range(BurstShortCycle, 512));
  endfunction

  // A spacing of 0 offers each write as soon as the bus has taken the one before. The writes
  // are performed in the cycle before their BVALID.
  task write_burst(bit [15:0] address, string name, inout hg_burst_t burst,
                   output bit [31:0] last_value);
    bit [15:0] addresses[$];
    bit [31:0] values[$];
    int offsets[$];
    bit [1:0] responses[$];
    int accepted[$];
    int answered[$];
    longint first;
    for (int index = 0; index < burst.writes; index++) begin
      addresses.push_back(address);
      values.push_back(burst_value(address, index, burst.writes));
      offsets.push_back(index * burst.spacing);
    end
    last_value = values[$];

    @(negedge ctrl_vif.clk_core);
    first = clock.now() + 1;
    burst.began = $realtime;
    env.bus.write_timed(addresses, values, offsets, responses, accepted, answered);
    burst.ended = $realtime;
    burst.first = first + answered[0] - 1;
    burst.last = first + answered[$] - 1;
    burst.closest = 1 << 30;
    burst.widest = 0;
    for (int index = 1; index < answered.size(); index++) begin
      int apart = answered[index] - answered[index - 1];
      if (apart < burst.closest) burst.closest = apart;
      if (apart > burst.widest) burst.widest = apart;
    end
    foreach (responses[index])
      if (responses[index] != 2'b00)
        tb_error($sformatf("%s write %0d of %0d: response %0d", name, index, burst.writes,
                           responses[index]));
  endtask

  // the time base after the burst: the time of a known cycle, a valid cycle position and the
  // cycle number and ns within the cycle of the last length written
  task check_time_base(string what);
    longint cycle;
    bit [95:0] value;
    bit placed = 1'b0;
    bit [31:0] status;
    bit [31:0] length;
    bit [31:0] cycle_number;
    bit [31:0] cycle_ns;
    longint unsigned ns;

    env.bus.read(RegCycleLen, length);
    if (length != cycle_len)
      tb_error($sformatf("%s: CYCLE_LEN reads %0d, %0d written last", what, length, cycle_len));

    // the specification bounds the invalid position only after a step or set
    status = 0;
    for (int poll = 0; poll < 200 && !status[2]; poll++) env.bus.read(RegStatus, status);
    if (!status[2]) tb_error($sformatf("%s: STATUS.CYCLE_VALID stays low", what));

    for (int attempt = 0; attempt < 8 && !placed; attempt++) clock.read_time(cycle, value, placed);
    if (!placed) begin
      tb_error($sformatf("%s: TIME_NS_LO read never taken in the cycle it was offered", what));
      return;
    end
    checked_times++;
    if (value != clock.time_at(cycle))
      tb_error($sformatf("%s: time %0d.%08x ns in core cycle %0d, expected %0d.%08x", what,
                         value[95:32], value[31:0], cycle, clock.time_at(cycle) >> 32,
                         clock.time_at(cycle) & 96'hffff_ffff));
    ns = value[95:32];
    env.bus.read(RegTimeCycleNum, cycle_number);
    env.bus.read(RegTimeCycleNs, cycle_ns);
    if (cycle_number != 32'(ns / cycle_len) || cycle_ns != 32'(ns % cycle_len))
      tb_error($sformatf("%s: time %0d ns reads cycle %0d and %0d ns with a %0d ns cycle", what,
                         ns, cycle_number, cycle_ns, cycle_len));
  endtask

  // Traffic for 2 us, the burst, then 3 us more. The time base is checked once the inputs
  // have stopped, while the last frames drain.
  task burst_round(bit [15:0] address, string name, int writes, int spacing);
    hg_burst_t burst = '{default: 0};
    bit [31:0] last_value;
    bit [31:0] low = $urandom();
    burst.writes = writes;
    burst.spacing = spacing;
    shift = $urandom_range(7, 1);
    burst.shift = shift;
    if (address == RegTimeSetHi) env.bus.write(RegTimeSetLo, low);

    feeding = 1'b1;
    fork
      feed();
    join_none
    #(BurstLeadNs * 1000.0);
    write_burst(address, name, burst, last_value);
    #(BurstTailNs * 1000.0);
    feeding = 1'b0;

    if (address == RegTimeSetHi) begin
      clock.base_cycle = burst.last + SetEffectCycles;
      clock.base_time = {last_value, low, 32'h0};
    end else cycle_len = last_value;
    check_time_base($sformatf("after %0d %s writes %0d cycles apart", writes, name, spacing));
    env.api.calibrate_time();
    bursts.push_back(burst);
    env.drain(60000000.0);
  endtask

  function string burst_text(string name);
    string text = "";
    foreach (bursts[i]) begin
      text = {text, i == 0 ? "" : "; ", $sformatf(
              {"%0d %s writes performed %0d to %0d core cycles apart (%.0f ns from %.1f ns), ",
               "ports to port + %0d, frames lost that started in the 2 us before, during and in ",
               "the 3 us after %0d/%0d/%0d"},
              bursts[i].writes, name, bursts[i].closest, bursts[i].widest,
              real'(bursts[i].last - bursts[i].first) * ctrl_vif.core_period / 1000.0,
              bursts[i].began / 1000.0, bursts[i].shift, bursts[i].lost_ahead,
              bursts[i].lost_amid, bursts[i].lost_behind)};
    end
    return text;
  endfunction

  // Each capture is matched to its frame by the id that the frame carries. The model only
  // judges the captures after this, because one lost frame makes it reject every later frame
  // of its queue.
  task match_captures();
    foreach (env.captures[i]) begin
      hg_frame copy = env.captures[i];
      int unsigned id = copy.data.size() >= 18 ? {copy.data[17], copy.data[16], copy.data[15],
                                                   copy.data[14]} : 0;
      int index = int'(id) - int'(offered[0].id);
      if (index < 0 || index >= offered.size() || offered[index].id != id || copy.error_char
          || !copy.fcs_ok || copy.egress != destinations[index]
          || !copy.same_bytes_as(offered[index].data)) begin
        if (strays == 0)
          tb_error($sformatf("port %0d: frame len %0d%s does not match the frame of its id %0d",
                             copy.egress, copy.data.size(), copy.error_char ? " ended by an error" : "",
                             id));
        strays++;
        continue;
      end
      delivered[index]++;
      if (delivered[index] == 2) begin
        if (repeats == 0)
          tb_error($sformatf("%s sent twice on port %0d", offered[index].describe(), copy.egress));
        repeats++;
      end
    end
  endtask

  // lost frames per input, placed by their start against the bursts
  function void count_lost(output int lost);
    lost = 0;
    for (int port = 0; port < AllPorts; port++) begin
      int missing = 0;
      int total = 0;
      hg_frame first;
      foreach (offered[i]) begin
        if (sources[i] != port) continue;
        total++;
        if (delivered[i] != 0) continue;
        if (missing++ == 0) first = offered[i];
      end
      lost += missing;
      if (missing != 0)
        tb_error($sformatf("port %0d: %0d of %0d frames never left, the first one started at %.1f ns",
                           port, missing, total, first.start_time / 1000.0));
    end
    foreach (offered[i]) begin
      realtime start = offered[i].start_time;
      if (delivered[i] != 0) continue;
      foreach (bursts[k]) begin
        if (start < bursts[k].began - BurstLeadNs * 1000.0
            || start > bursts[k].ended + BurstTailNs * 1000.0)
          continue;
        if (start < bursts[k].began) bursts[k].lost_ahead++;
        else if (start <= bursts[k].ended) bursts[k].lost_amid++;
        else bursts[k].lost_behind++;
      end
    end
  endfunction

  function string receive_drop_text(hg_counter_t truncated[AllPorts],
                                     hg_counter_t dropped[AllPorts]);
    string text = "";
    for (int port = 0; port < AllPorts; port++)
      text = {text, port == 0 ? "" : " ", $sformatf("%0d/%0d", truncated[port].frames,
                                                    dropped[port].frames)};
    return text;
  endfunction

  task run_burst(bit [15:0] address, string name);
    int streams[$] = '{100, 101, 102, 103, 104, 105, 106, 107, 108};
    int spacing = $urandom_range(60, 20);
    hg_counter_t truncated[AllPorts];
    hg_counter_t dropped[AllPorts];
    bit [31:0] irq_status;
    int lost;
    int copies;
    int mismatches;

    // receive clocks 87.5 ppm slow to 87.5 ppm fast, 5-byte gaps on the even ports
    foreach (rx_vif[port]) rx_vif[port].period = 6400.0 * (1.0 + 25.0e-6 * (real'(port) - 3.5));
    for (int port = 0; port < MacPorts; port += 2) env.drivers[port].shortest_gaps = 1'b1;
    tests.add_port_streams();
    clock.calibrate();
    env.predicting = 1'b0;
    env.keep_captures = 1'b1;

    burst_round(address, name, BurstBackToBackWrites, 0);
    burst_round(address, name, BurstFiledWrites, BurstFiledSpacing);
    burst_round(address, name, BurstSpanCycles / spacing + 1, spacing);

    foreach (offered[i])
      if (offered[i].start_time == 0.0)
        tb_error($sformatf("%s never started on its input", offered[i].describe()));
    match_captures();
    count_lost(lost);

    // the model judges the same frames and captures in their order
    env.predicting = 1'b1;
    foreach (offered[i]) void'(env.model.predict(offered[i], sources[i]));
    foreach (env.captures[i]) env.model.on_egress(env.captures[i]);
    env.api.check_counters(streams, mismatches);
    tests.check_link_errors();
    foreach (env.model.expects[i]) copies += $countones(env.model.expects[i].delivered);
    tests.check_captured(copies, "frames delivered");

    env.bus.read(RegIrqStatus, irq_status);
    if ((irq_status & ~32'h0000_0400) != 0)
      tb_error($sformatf("IRQ_STATUS 0x%08x, only TBL_DONE expected", irq_status));

    for (int port = 0; port < AllPorts; port++) begin
      env.api.read_counter(0, 16 * port + ReasonTruncated, truncated[port]);
      env.api.read_counter(0, 16 * port + ReasonRxDropped, dropped[port]);
    end
    tests.results = $sformatf(
        {
          "%s; frames offered %0d, lost %0d, sent twice %0d, captures altered or misrouted %0d; ",
          "TRUNCATED/RX_DROPPED frames per port 0..8 %s; %0d time reads checked"
        },
        burst_text(name),
        offered.size(),
        lost,
        repeats,
        strays,
        receive_drop_text(truncated, dropped),
        checked_times
    );
  endtask
endclass
