task automatic set_shares(hg_len_t reserved, hg_len_t threshold);
  for (int port = 0; port < HG_PORTS; port++) begin
    for (int tclass = 0; tclass < HG_CLASSES; tclass++) begin
      share[port][tclass].reserved  = reserved;
      share[port][tclass].threshold = threshold;
    end
  end
endtask

task automatic reset_dut();
  rst_n           = 1'b0;
  beat_valid      = '0;
  beat            = '0;
  desc_wr_valid   = 1'b0;
  desc_wr_handle  = '0;
  desc_wr         = '0;
  free_valid      = 1'b0;
  free_request    = '0;
  desc_rd_valid   = '0;
  desc_rd_handle  = '0;
  link_rd_valid   = '0;
  link_rd_cell    = '0;
  data_rd_valid   = '0;
  data_rd_addr    = '0;
  release_valid   = '0;
  release_request = '0;
  inject_arm      = '0;
  inject_double   = 1'b0;
  lost_valid      = 1'b0;
  lost_charge     = '0;
  for (int cell_number = 0; cell_number < CELLS; cell_number++) owner[cell_number] = -1;
  for (int port = 0; port < HG_PORTS; port++) begin
    desc_rsp_queue[port].delete();
    link_rsp_queue[port].delete();
    link_broken_queue[port].delete();
    data_rsp_queue[port].delete();
    data_error_queue[port].delete();
  end
  for (int ram = 0; ram < 3; ram++) begin
    ecc_log[ram].delete();
    inject_count[ram] = 0;
  end
  idle_cycles(5);
  rst_n = 1'b1;
endtask

task automatic wait_init();
  int unsigned cycles;
  cycles = 0;
  while (!init_done && cycles < 4 * CELLS) begin
    @(negedge clk);
    cycles++;
  end
  check(init_done, "init_done raised after the sweep");
  check(cycles >= CELLS && cycles <= CELLS + 8, $sformatf("sweep took %0d cycles", cycles));
  check(32'(free_cells) == CELLS && lost_cells == '0, "every cell free after reset");
endtask

function automatic frame_c offer(int unsigned port, hg_class_e tclass, int unsigned beats);
  frame_c frame;
  frame = new_frame(port, tclass, beats);
  send_queue[port].push_back(frame);
  return frame;
endfunction

function automatic hg_class_e random_class();
  return hg_class_e'($urandom_range(HG_CLASSES - 1));
endfunction

function automatic int unsigned random_beats();
  if ($urandom_range(99) < 5) return $urandom_range(max_beats, 2);
  return $urandom_range(6, 2);
endfunction

task automatic wait_chains(frame_c frames[$]);
  foreach (frames[index]) begin
    while (!frames[index].chain_seen) @(negedge clk);
  end
endtask

task automatic arm_injection(logic [2:0] rams, bit double_bit);
  inject_arm    = rams;
  inject_double = double_bit;
  @(negedge clk);
  inject_arm = '0;
endtask

function automatic int unsigned count_events(int unsigned ram, hg_ecc_event_t expected,
                                             bit any_address);
  int unsigned count;
  count = 0;
  foreach (ecc_log[ram][index]) begin
    if (ecc_log[ram][index].uncorrectable == expected.uncorrectable
        && ecc_log[ram][index].ram == expected.ram
        && (any_address || ecc_log[ram][index].address == expected.address)) begin
      count++;
    end
  end
  return count;
endfunction

// traffic over every port
task automatic random_traffic(int unsigned frames, int unsigned ports);
  for (int unsigned index = 0; index < frames; index++) begin
    frame_c frame;
    frame = offer($urandom_range(ports - 1), random_class(), random_beats());
  end
endtask

task automatic test_admission();
  frame_c frames[$];

  // port 1 BE3 with two reserved cells and a shared threshold of three
  set_shares(14'd0, 14'd1000);
  share[1][HG_TC_BE3].reserved  = 14'd2;
  share[1][HG_TC_BE3].threshold = 14'd3;
  idle_cycles(10);
  egress_hold = 1'b1;
  for (int index = 0; index < 4; index++) frames.push_back(offer(1, HG_TC_BE3, 4));
  wait_chains(frames);
  check(frames[0].chain.cells == 2 && !frames[0].chain.denied, "reserved share granted");
  check(frames[1].chain.cells == 2 && !frames[1].chain.denied, "shared cells granted");
  check(frames[2].chain.cells == 1 && frames[2].chain.denied, "threshold denies the sixth cell");
  check(frames[3].chain.cells == 0 && frames[3].chain.denied, "frame after the limit denied");
  egress_hold = 1'b0;
  wait_quiet("admission");
  check_pool("admission", 0);

  // the same frames again once the cells are back
  frames.delete();
  egress_hold = 1'b1;
  for (int index = 0; index < 3; index++) frames.push_back(offer(1, HG_TC_BE3, 4));
  wait_chains(frames);
  check(frames[2].chain.cells == 1 && frames[2].chain.denied, "accounting returned on free");
  egress_hold = 1'b0;
  wait_quiet("admission repeat");
  check_pool("admission repeat", 0);
  set_shares(14'd0, 14'd1000);
endtask

// frames of a discarded queue: their charge comes back without their cells
task automatic return_lost(hg_port_t port, hg_class_e tclass, int unsigned cells);
  lost_valid  = 1'b1;
  lost_charge = '{in_port: port, tclass: tclass, cells: (HG_CELL_W + 1)'(cells)};
  while (!lost_ready) @(negedge clk);
  @(negedge clk);
  lost_valid = 1'b0;
endtask

task automatic test_lost_charge();
  frame_c frames[$];
  int unsigned lost_before;

  egress_hold       = 1'b1;
  multicast_percent = 0;
  drop_percent      = 0;
  lost_before       = 32'(lost_cells);
  set_shares(14'd0, 14'd1000);
  share[1][HG_TC_BE3].reserved  = 14'd2;
  share[1][HG_TC_BE3].threshold = 14'd3;
  idle_cycles(10);
  for (int index = 0; index < 2; index++) frames.push_back(offer(1, HG_TC_BE3, 4));
  wait_chains(frames);
  while (frames[0].copies_left == 0 || frames[1].copies_left == 0) @(negedge clk);
  idle_cycles(2);

  // the two frames are lost from their queue while other ports free frames
  foreach (frames[index]) begin
    withdraw_jobs(frames[index]);
    retire(frames[index]);
  end
  egress_hold = 1'b0;
  max_beats   = 8;
  random_traffic(60, HG_PORTS);
  return_lost(1, HG_TC_BE3, 3);
  return_lost(1, HG_TC_BE3, 1);
  wait_quiet("lost charge");
  check_pool("lost charge", lost_before + 4);

  // the whole share is back, and no more than that
  frames.delete();
  egress_hold = 1'b1;
  for (int index = 0; index < 3; index++) frames.push_back(offer(1, HG_TC_BE3, 4));
  wait_chains(frames);
  check(frames[1].chain.cells == 2 && !frames[1].chain.denied, "lost charge returned");
  check(frames[2].chain.cells == 1 && frames[2].chain.denied, "lost charge returned once");
  egress_hold = 1'b0;
  wait_quiet("after lost charge");
  check_pool("after lost charge", lost_before + 4);
  set_shares(14'd0, 14'd1000);
  multicast_percent = 10;
endtask

task automatic test_exhaustion();
  for (int round = 0; round < 3; round++) begin
    frame_c frames[$];
    int unsigned granted;
    egress_hold  = 1'b1;
    drop_percent = 0;
    for (int index = 0; index < 6; index++) begin
      for (int port = 0; port < HG_PORTS; port++) begin
        frames.push_back(offer(port, random_class(), 8));
      end
    end
    wait_chains(frames);
    idle_cycles(20);
    granted = 0;
    foreach (frames[index]) granted += frames[index].chain.cells;
    check(granted == CELLS, $sformatf("round %0d: %0d cells granted until exhaustion", round,
                                      granted));
    check(free_cells == '0, $sformatf("round %0d: pool empty", round));
    egress_hold = 1'b0;
    wait_quiet("exhaustion");
    check_pool($sformatf("recovery %0d", round), 0);
  end
endtask

task automatic test_low_free();
  egress_hold     = 1'b0;
  drop_percent    = 20;
  gap_percent     = 5;
  egress_wait_max = 40;
  max_beats       = 16;
  random_traffic(600, HG_PORTS);
  wait_quiet("low free count");
  check_pool("low free count", 0);
endtask

task automatic test_random();
  drop_percent      = 10;
  gap_percent       = 30;
  egress_wait_max   = 6;
  multicast_percent = 10;
  max_beats         = 40;
  random_traffic(3000, HG_PORTS);
  wait_quiet("random");
  check_pool("random", 0);
endtask

// nine releases of one handle in the same cycle with a drop and new frames
task automatic test_multicast_same_cycle();
  frame_c shared_frame;
  frame_c dropped;
  frame_c frames[$];
  hg_desc_t desc;

  egress_hold       = 1'b1;
  multicast_percent = 0;
  drop_percent      = 0;
  shared_frame = new_frame(0, HG_TC_RC0, 6);
  dropped      = new_frame(1, HG_TC_BE1, 4);
  send_queue[0].push_back(shared_frame);
  send_queue[1].push_back(dropped);
  dropped.drop = 1'b1;
  frames.push_back(shared_frame);
  wait_chains(frames);
  while (admit_queue.size() != 0) @(negedge clk);
  idle_cycles(4);

  // the admission process queued one copy; take it back and make nine
  withdraw_jobs(shared_frame);
  shared_frame.desc.destinations = 4'(HG_PORTS);
  shared_frame.copies_left       = 0;
  desc_wr_valid  = 1'b1;
  desc_wr_handle = shared_frame.chain.head;
  desc_wr        = shared_frame.desc;
  @(negedge clk);
  desc_wr_valid = 1'b0;
  for (int port = 0; port < HG_PORTS; port++) begin
    read_desc(port, shared_frame.chain.head, desc);
    check(desc == shared_frame.desc, $sformatf("multicast descriptor on port %0d", port));
  end
  egress_copy(0, shared_frame, 1'b0);

  // frames arriving while the releases land
  frames.delete();
  for (int port = 2; port < HG_PORTS; port++) frames.push_back(offer(port, HG_TC_BE2, 4));
  for (int port = 0; port < HG_PORTS; port++) begin
    release_valid[port]                = 1'b1;
    release_request[port].handle       = shared_frame.chain.head;
    release_request[port].tail         = shared_frame.desc.tail;
    release_request[port].cells        = shared_frame.desc.cells;
    release_request[port].destinations = shared_frame.desc.destinations;
    release_request[port].in_port      = shared_frame.desc.in_port;
    release_request[port].tclass       = shared_frame.desc.tclass;
  end
  fork
    begin
      logic [HG_PORTS-1:0] pending;
      pending = '1;
      while (pending != '0) begin
        #1;
        pending &= ~release_ready;
        @(negedge clk);
        release_valid = pending;
      end
    end
    begin
      egress_hold = 1'b0;
    end
  join
  retire(shared_frame);
  wait_quiet("multicast");
  check_pool("multicast", 0);
  multicast_percent = 10;
endtask

// descriptor write, descriptor read and release of one handle in one cycle
task automatic test_same_handle();
  frame_c frame;
  frame_c frames[$];
  hg_desc_t second;
  hg_desc_t desc;

  egress_hold       = 1'b1;
  multicast_percent = 0;
  drop_percent      = 0;
  frame = offer(3, HG_TC_TT, 5);
  frames.push_back(frame);
  wait_chains(frames);
  while (admit_queue.size() != 0) @(negedge clk);
  idle_cycles(2);
  withdraw_jobs(frame);

  frame.desc.destinations = 4'd2;
  desc_wr_valid  = 1'b1;
  desc_wr_handle = frame.chain.head;
  desc_wr        = frame.desc;
  @(negedge clk);
  desc_wr_valid = 1'b0;
  egress_copy(0, frame, 1'b0);
  send_release(0, frame);
  idle_cycles(10);
  check(32'(free_cells) == CELLS - 3, "first release keeps the cells");

  second        = frame.desc;
  second.stream = ~frame.desc.stream;
  desc_wr_valid          = 1'b1;
  desc_wr_handle         = frame.chain.head;
  desc_wr                = second;
  desc_rd_valid[4]       = 1'b1;
  desc_rd_handle[4]      = frame.chain.head;
  release_valid[5]       = 1'b1;
  release_request[5].handle       = frame.chain.head;
  release_request[5].tail         = frame.desc.tail;
  release_request[5].cells        = frame.desc.cells;
  release_request[5].destinations = frame.desc.destinations;
  release_request[5].in_port      = frame.desc.in_port;
  release_request[5].tclass       = frame.desc.tclass;
  #1;
  check(desc_rd_ready[4] && release_ready[5], "read and release taken with the write");
  @(negedge clk);
  desc_wr_valid    = 1'b0;
  desc_rd_valid[4] = 1'b0;
  release_valid[5] = 1'b0;
  while (desc_rsp_queue[4].size() == 0) @(negedge clk);
  desc = desc_rsp_queue[4].pop_front();
  check(desc == second, "read in the cycle of a write returns the new descriptor");
  retire(frame);
  egress_hold = 1'b0;
  wait_quiet("same handle");
  check_pool("same handle", 0);
  multicast_percent = 10;
endtask

task automatic test_data_ecc(bit double_bit);
  frame_c frame;
  hg_ecc_event_t expected;
  egress_hold       = 1'b0;
  multicast_percent = 0;
  drop_percent      = 0;
  for (int ram = 0; ram < 3; ram++) ecc_log[ram].delete();
  arm_injection(3'b001, double_bit);
  frame = new_frame(2, HG_TC_BE4, 4);
  if (double_bit) frame.error_beat = 0;
  send_queue[2].push_back(frame);
  wait_quiet("data ecc");
  check(inject_count[HG_RAM_DATA] == 1, "data injection applied once");
  expected.ram           = HG_RAM_DATA;
  expected.uncorrectable = double_bit;
  expected.address       = 18'({frame.chain.head, 1'b0});
  expected.syndrome      = '0;
  check(count_events(HG_RAM_DATA, expected, 1'b0) == 1 && ecc_log[HG_RAM_DATA].size() == 1,
        $sformatf("data %s error reported once", double_bit ? "double" : "single"));
  check(ecc_log[HG_RAM_LINK_A].size() == 0 && ecc_log[HG_RAM_LINK_B].size() == 0,
        "no link error after data injection");
  check_pool("data ecc", 0);
  inject_count[HG_RAM_DATA] = 0;
  multicast_percent = 10;
endtask

// a flip in the link of the first cell of a two-cell frame, then enough
// traffic that the cell is popped from a free list again
task automatic test_link_ecc(logic [2:0] rams, bit double_bit);
  frame_c frame;
  frame_c frames[$];
  hg_ecc_event_t expected;
  bit both;

  both              = rams == 3'b110;
  egress_hold       = 1'b0;
  multicast_percent = 0;
  drop_percent      = 0;
  for (int ram = 0; ram < 3; ram++) ecc_log[ram].delete();
  arm_injection(rams, double_bit);
  frame = new_frame(4, HG_TC_BE0, 4);
  frames.push_back(frame);
  send_queue[4].push_back(frame);
  wait_chains(frames);
  if (both && double_bit) begin
    expect_broken = 1'b1;
    broken_cell   = frame.chain.head;
  end
  wait_quiet("link ecc walk");
  check(frame.broken == (both && double_bit), "walk breaks only when both copies fail");

  expected.uncorrectable = double_bit;
  expected.address       = 18'(frame.chain.head);
  expected.syndrome      = '0;
  if (rams[HG_RAM_LINK_B]) begin
    expected.ram = HG_RAM_LINK_B;
    check(count_events(HG_RAM_LINK_B, expected, 1'b0) == 1,
          $sformatf("link B %s error seen by the walk", double_bit ? "double" : "single"));
  end

  // cycle the pool so the cell comes off its free list again
  max_beats = 8;
  random_traffic(3 * CELLS / 2, HG_PORTS);
  wait_quiet("link ecc cycle");
  if (rams[HG_RAM_LINK_A]) begin
    expected.ram = HG_RAM_LINK_A;
    check(count_events(HG_RAM_LINK_A, expected, 1'b0) >= 1,
          $sformatf("link A %s error seen by a pop", double_bit ? "double" : "single"));
  end
  foreach (ecc_log[HG_RAM_LINK_A][index]) begin
    check(ecc_log[HG_RAM_LINK_A][index].address == 18'(frame.chain.head),
          "link A errors only at the injected cell");
  end
  check(ecc_log[HG_RAM_DATA].size() == 0, "no data error after link injection");
  check(inject_count[HG_RAM_LINK_A] == 32'(rams[HG_RAM_LINK_A])
        && inject_count[HG_RAM_LINK_B] == 32'(rams[HG_RAM_LINK_B]), "link injection applied once");

  if (both && double_bit) begin
    check(lost_cells != '0, "cells behind a link broken in both copies are lost");
    check(32'(free_cells) + 32'(lost_cells) == CELLS, "free and lost cells add up");
    random_traffic(400, HG_PORTS);
    wait_quiet("after loss");
    check(32'(free_cells) + 32'(lost_cells) == CELLS, "traffic runs on the smaller pool");
  end else begin
    check_pool("link ecc", 0);
  end
  for (int ram = 0; ram < 3; ram++) inject_count[ram] = 0;
  expect_broken     = 1'b0;
  multicast_percent = 10;
endtask

// single-bit flips placed straight into one word of the link RAMs: a
// corrected word is written back to both copies, so it reads clean after the
// first report and a second flip in it is again correctable
localparam int unsigned LINK_CODE_W = HG_CELL_W + hg_secded_pkg::check_bits(HG_CELL_W) + 1;

function automatic logic [LINK_CODE_W-1:0] link_word(int unsigned copy, hg_cell_t cell_number);
  if (copy == 0) return dut.u_links.g_copy[0].u_ram.mem[cell_number];
  return dut.u_links.g_copy[1].u_ram.mem[cell_number];
endfunction

function automatic void flip_link(int unsigned copy, hg_cell_t cell_number, int unsigned index);
  logic [LINK_CODE_W-1:0] word;
  word = link_word(copy, cell_number);
  word[index] = ~word[index];
  if (copy == 0) dut.u_links.g_copy[0].u_ram.mem[cell_number] = word;
  else dut.u_links.g_copy[1].u_ram.mem[cell_number] = word;
endfunction

task automatic test_link_writeback();
  frame_c frame;
  frame_c frames[$];
  hg_ecc_event_t expected;
  logic [LINK_CODE_W-1:0] clean;
  hg_cell_t next;
  bit broken;

  egress_hold       = 1'b1;
  multicast_percent = 0;
  drop_percent      = 0;
  for (int ram = 0; ram < 3; ram++) ecc_log[ram].delete();
  frame = offer(6, HG_TC_BE2, 4);
  frames.push_back(frame);
  wait_chains(frames);
  while (admit_queue.size() != 0) @(negedge clk);
  idle_cycles(2);
  withdraw_jobs(frame);
  clean = link_word(1, frame.chain.head);
  check(link_word(0, frame.chain.head) == clean, "both link copies hold the same word");

  expected.ram           = HG_RAM_LINK_B;
  expected.uncorrectable = 1'b0;
  expected.address       = 18'(frame.chain.head);
  expected.syndrome      = '0;

  // first flip: corrected, reported and written back
  flip_link(1, frame.chain.head, 3);
  read_link(7, frame.chain.head, next, broken);
  check(!broken && next == frame.chain.tail, "first flip corrected on the walk");
  idle_cycles(10);
  check(ecc_log[HG_RAM_LINK_B].size() == 1 && count_events(HG_RAM_LINK_B, expected, 1'b0) == 1,
        "first flip reported once as correctable");
  check(link_word(0, frame.chain.head) == clean && link_word(1, frame.chain.head) == clean,
        "corrected word written back to both copies");

  // the same word again, clean
  read_link(7, frame.chain.head, next, broken);
  check(!broken && next == frame.chain.tail, "written-back word read again");
  idle_cycles(10);
  check(ecc_log[HG_RAM_LINK_B].size() == 1, "written-back word reads without an error");

  // second flip in another bit of the same word
  flip_link(1, frame.chain.head, 9);
  read_link(7, frame.chain.head, next, broken);
  check(!broken && next == frame.chain.tail, "second flip corrected on the walk");
  idle_cycles(10);
  check(ecc_log[HG_RAM_LINK_B].size() == 2 && count_events(HG_RAM_LINK_B, expected, 1'b0) == 2,
        "second flip in the same word is again correctable");
  check(link_word(0, frame.chain.head) == clean && link_word(1, frame.chain.head) == clean,
        "second correction written back to both copies");
  check(ecc_log[HG_RAM_LINK_A].size() == 0, "no link A error from walks");

  // copy A, read by a free-list pop once the frame's cells are back
  egress_copy(0, frame, 1'b0);
  retire(frame);
  send_release(0, frame);
  idle_cycles(20);
  flip_link(0, frame.chain.head, 5);
  egress_hold = 1'b0;
  max_beats   = 8;
  random_traffic(3 * CELLS / 2, HG_PORTS);
  wait_quiet("link write-back pop");
  expected.ram = HG_RAM_LINK_A;
  check(ecc_log[HG_RAM_LINK_A].size() == 1 && count_events(HG_RAM_LINK_A, expected, 1'b0) == 1,
        "flip found by a pop reported once as correctable");
  check(ecc_log[HG_RAM_DATA].size() == 0, "no data error from link flips");
  check_pool("link write-back", 0);
  multicast_percent = 10;
endtask

// repair writes of the link RAMs, by cell
hg_cell_t repair_log[$];

always @(negedge clk) begin
  if (rst_n && dut.u_links.repair_write) repair_log.push_back(dut.u_links.repair_q.address);
end

// walks of one cell from five ports, three of them requested in the same
// cycle, so that the arbiter issues their reads back to back
task automatic close_walks(frame_c frame, string what);
  int unsigned                ports      [5] = '{0, 1, 8, 4, 6};
  int unsigned                starts     [5] = '{0, 0, 0, 1, 3};
  int                         taken_cycle[5] = '{-1, -1, -1, -1, -1};
  logic        [HG_PORTS-1:0] pending;
  int unsigned                early;
  int unsigned                cycle;

  pending = '0;
  cycle   = 0;
  while ((cycle < 4 || pending != '0) && cycle < 1000) begin
    foreach (ports[index]) begin
      if (starts[index] == cycle) begin
        link_rd_valid[ports[index]] = 1'b1;
        link_rd_cell[ports[index]]  = frame.chain.head;
        pending[ports[index]]       = 1'b1;
      end
    end
    #1;
    foreach (ports[index]) begin
      if (pending[ports[index]] && link_rd_ready[ports[index]]) taken_cycle[index] = int'(cycle);
    end
    pending &= ~link_rd_ready;
    @(negedge clk);
    link_rd_valid = pending;
    cycle++;
  end

  early = 0;
  foreach (ports[index]) begin
    hg_cell_t next;
    bit       broken;
    while (link_rsp_queue[ports[index]].size() == 0) @(negedge clk);
    next   = link_rsp_queue[ports[index]].pop_front();
    broken = link_broken_queue[ports[index]].pop_front();
    check(!broken && next == frame.chain.tail, $sformatf(
          "%s: walk of port %0d answered with the corrected link", what, ports[index]));
    if (taken_cycle[index] >= 0 && taken_cycle[index] <= 2) early++;
  end
  check(early >= 3, $sformatf("%s: %0d walks taken in the first three cycles", what, early));
endtask

function automatic int unsigned repairs_of(hg_cell_t cell_number);
  int unsigned count;
  count = 0;
  foreach (repair_log[index]) if (repair_log[index] == cell_number) count++;
  return count;
endfunction

// one error, however many reads of its word are in flight, is reported once
// and repaired once
task automatic test_link_close_walks();
  frame_c                          frame;
  frame_c                          frames   [$];
  hg_ecc_event_t                   expected;
  logic          [LINK_CODE_W-1:0] clean;

  egress_hold       = 1'b1;
  multicast_percent = 0;
  drop_percent      = 0;
  for (int ram = 0; ram < 3; ram++) ecc_log[ram].delete();
  repair_log.delete();
  frame = offer(2, HG_TC_BE4, 4);
  frames.push_back(frame);
  wait_chains(frames);
  while (admit_queue.size() != 0) @(negedge clk);
  idle_cycles(2);
  withdraw_jobs(frame);
  clean                  = link_word(1, frame.chain.head);

  expected.ram           = HG_RAM_LINK_B;
  expected.uncorrectable = 1'b0;
  expected.address       = 18'(frame.chain.head);
  expected.syndrome      = '0;

  // single-bit error in copy B
  flip_link(1, frame.chain.head, 4);
  close_walks(frame, "copy B single");
  idle_cycles(20);
  check(ecc_log[HG_RAM_LINK_B].size() == 1 && count_events(HG_RAM_LINK_B, expected, 1'b0) == 1,
        $sformatf(
        "copy B flip under close walks reported %0d times, once expected",
        ecc_log[HG_RAM_LINK_B].size()
        ));
  check(repair_log.size() == 1 && repairs_of(frame.chain.head) == 1, $sformatf(
        "copy B flip under close walks repaired %0d times, once expected", repair_log.size()));
  check(link_word(0, frame.chain.head) == clean && link_word(1, frame.chain.head) == clean,
        "copy B flip written back to both copies");
  check(ecc_log[HG_RAM_LINK_A].size() == 0, "no copy A report from walks");

  // double-bit error in copy B, repaired from copy A, which holds a single-bit error
  for (int ram = 0; ram < 3; ram++) ecc_log[ram].delete();
  repair_log.delete();
  flip_link(1, frame.chain.head, 2);
  flip_link(1, frame.chain.head, 7);
  flip_link(0, frame.chain.head, 6);
  close_walks(frame, "copy B double");
  idle_cycles(20);
  expected.uncorrectable = 1'b1;
  check(ecc_log[HG_RAM_LINK_B].size() == 1 && count_events(HG_RAM_LINK_B, expected, 1'b0) == 1,
        $sformatf(
        "copy B double-bit error under close walks reported %0d times, once expected",
        ecc_log[HG_RAM_LINK_B].size()
        ));
  expected.ram           = HG_RAM_LINK_A;
  expected.uncorrectable = 1'b0;
  check(ecc_log[HG_RAM_LINK_A].size() == 1 && count_events(HG_RAM_LINK_A, expected, 1'b0) == 1,
        $sformatf(
        "copy A flip read by the repair reported %0d times, once expected",
        ecc_log[HG_RAM_LINK_A].size()
        ));
  check(repair_log.size() == 1 && repairs_of(frame.chain.head) == 1, $sformatf(
        "copy B double-bit error repaired %0d times, once expected", repair_log.size()));
  check(link_word(0, frame.chain.head) == clean && link_word(1, frame.chain.head) == clean,
        "copy B repaired from copy A in both copies");

  // single-bit error in copy A: the walks read copy B only, and the pop that
  // takes the cell from its free list finds the error
  for (int ram = 0; ram < 3; ram++) ecc_log[ram].delete();
  repair_log.delete();
  flip_link(0, frame.chain.head, 8);
  close_walks(frame, "copy A single");
  idle_cycles(20);
  check(
      ecc_log[HG_RAM_LINK_A].size() == 0 && ecc_log[HG_RAM_LINK_B].size() == 0
        && repair_log.size() == 0,
      "walks leave the copy A flip alone");
  egress_copy(0, frame, 1'b0);
  retire(frame);
  send_release(0, frame);
  egress_hold = 1'b0;
  max_beats   = 8;
  random_traffic(3 * CELLS / 2, HG_PORTS);
  wait_quiet("close walks pop");
  check(ecc_log[HG_RAM_LINK_A].size() == 1 && count_events(HG_RAM_LINK_A, expected, 1'b0) == 1,
        $sformatf(
        "copy A flip reported %0d times by pops, once expected", ecc_log[HG_RAM_LINK_A].size()));
  check(repair_log.size() == 1 && repairs_of(frame.chain.head) == 1, $sformatf(
        "copy A flip repaired %0d times, once expected", repair_log.size()));
  check(ecc_log[HG_RAM_LINK_B].size() == 0 && ecc_log[HG_RAM_DATA].size() == 0,
        "no other error after the copy A flip");
  check_pool("close walks", 0);
  multicast_percent = 10;
endtask

initial begin
  int unsigned seed;
  if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
  agents_go         = 1'b0;
  passed            = 0;
  failed            = 0;
  next_id           = 0;
  live_frames       = 0;
  egress_hold       = 1'b0;
  drop_percent      = 10;
  gap_percent       = 20;
  egress_wait_max   = 4;
  multicast_percent = 10;
  max_beats         = 12;
  expect_broken     = 1'b0;
  set_shares(14'd0, 14'd1000);
  reset_dut();

  // traffic offered during the sweep must wait
  void'(offer(0, HG_TC_BE0, 3));
  wait_init();

  agents_go = 1'b1;

  wait_quiet("first frame");
  check_pool("first frame", 0);

  $display("[%0t] admission shares", $time);
  test_admission();
  $display("[%0t] exhaustion and recovery", $time);
  test_exhaustion();
  $display("[%0t] one handle in one cycle", $time);
  test_same_handle();
  $display("[%0t] multicast releases", $time);
  test_multicast_same_cycle();
  $display("[%0t] data single-bit error", $time);
  test_data_ecc(1'b0);
  $display("[%0t] data double-bit error", $time);
  test_data_ecc(1'b1);
  $display("[%0t] link A single-bit error", $time);
  test_link_ecc(3'b010, 1'b0);
  $display("[%0t] link B single-bit error", $time);
  test_link_ecc(3'b100, 1'b0);
  $display("[%0t] link A double-bit error", $time);
  test_link_ecc(3'b010, 1'b1);
  $display("[%0t] link B double-bit error", $time);
  test_link_ecc(3'b100, 1'b1);
  $display("[%0t] link write-back", $time);
  test_link_writeback();
  $display("[%0t] close walks of a word in error", $time);
  test_link_close_walks();
  $display("[%0t] low free count", $time);
  test_low_free();
  $display("[%0t] random traffic", $time);
  test_random();
  $display("[%0t] both link copies failed", $time);
  test_link_ecc(3'b110, 1'b1);
  $display("[%0t] charge of a discarded queue", $time);
  test_lost_charge();

  // a core reset brings the lost cells back
  reset_dut();
  wait_init();
  $display("[%0t] random traffic after reset", $time);
  test_random();

  $display("%0d passed, %0d failed", passed, failed);
  if (failed != 0) $fatal(1, "buffer manager unit test failed");
  $finish;
end

// one process per port and direction, each from its own generate block
// because Verilator 5.052 shares the inlined task variables of processes
// forked from one call site
bit agents_go;

for (genvar port = 0; port < HG_PORTS; port++) begin : g_agent
  initial begin
    wait (agents_go);
    ingress_process(port);
  end

  initial begin
    wait (agents_go);
    egress_process(port);
  end
end

initial begin
  wait (agents_go);
  admission_process();
end

initial begin
  wait (agents_go);
  free_process();
end

// stop a hung run
initial begin
  #(64'd400_000_000);
  check(0, "timeout");
  $display("%0d passed, %0d failed", passed, failed);
  $fatal(1, "buffer manager unit test timed out");
end
