int passed = 0;
int failed = 0;

// TT frames offered at every cycle start, with a target of that cycle
int unsigned tt_streams[$];
int unsigned tt_skip_percent = 10;
int unsigned tt_max_len = 1400;
bit tt_late_inject = 0;
bit tt_run = 0;

task automatic enqueue(int unsigned stream, longint target);
  int unsigned handle;
  handle = next_handle;
  next_handle = (next_handle + 1) % 8192;
  @(negedge clk);
  enq_valid  = 1'b1;
  enq_stream = hg_stream_t'(stream);
  enq_handle = hg_cell_t'(handle);
  enq_length = hg_len_t'($urandom_range(tt_max_len, 60));
  enq_target = hg_cycle_num_t'(target);
  slot_m[stream].push_back('{handle: handle, target: target});
  @(negedge clk);
  enq_valid = 1'b0;
endtask

always @(posedge clk) begin
  if (rst_n && enq_rsp_valid && enq_refused) error("slot enqueue refused");
end

task automatic tt_traffic();
  longint cycle;
  cycle = now_ns() / cycle_len;
  while (tt_run) begin
    @(posedge clk);
    if (now_ns() / cycle_len != cycle && timebus.cycle_valid) begin
      cycle = now_ns() / cycle_len;
      foreach (tt_streams[i]) begin
        int unsigned stream;
        stream = tt_streams[i];
        if (tt_late_inject && i == 1 && cycle % 3 == 0 && slot_m[stream].size() == 0) begin
          enqueue(stream, cycle - 2);
        end
        if (slot_m[stream].size() < 2 && $urandom_range(99) >= tt_skip_percent) begin
          enqueue(stream, cycle);
        end
      end
    end
  end
endtask

task automatic reset_all();
  // away from the clock edge, where the model's checks still run
  @(negedge clk);
  rst_n <= 1'b0;
  epoch <= '0;
  table_info <= {2{hg_table_info_t'{length: '0, largest_gap: '1}}};
  entry_req_valid = 1'b0;
  entry_req = '0;
  tb_scrub_valid = 1'b0;
  tb_scrub_stream = '0;
  drr_quantum <= '0;
  enq_valid = 1'b0;
  enq_stream = '0;
  enq_handle = '0;
  enq_length = '0;
  enq_target = '0;
  event_ready <= 1'b1;
  step_sum = 0;
  invalid_left = 0;
  step_pulse = 0;
  jump_now = 0;
  fetch_enable = 1;
  lower_enable = '0;
  jumbo_percent = 0;
  sync_percent = 0;
  launch_checks = 0;
  lower_min_len = 60;
  lower_max_len = 1514;
  gap_limit_m = 32'hFFFF_FFFF;
  guard_checks = 1;
  model_live = 0;
  model_reseed = 0;
  pending_m = 0;
  active_m = 0;
  since_m = 0;
  table_len = '{0, 0};
  exp_q.delete();
  scrub_expect.delete();
  wire_q.delete();
  wire_free = 0;
  tt_streams.delete();
  tt_late_inject = 0;
  tt_skip_percent = 10;
  tt_max_len = 1400;
  for (int q = 0; q < HG_QUEUES; q++) begin
    lower_q[q].delete();
    refill[q] = 0;
  end
  for (int s = 0; s < STREAMS; s++) slot_m[s].delete();
  repeat (4) @(posedge clk);
  rst_n <= 1'b1;
  @(posedge clk);
  wait (slot_init_done);
  @(posedge clk);
endtask

task automatic write_entry(bit bank, int unsigned index, longint offset, int unsigned stream,
                           bit next_cycle);
  @(negedge clk);
  entry_req_valid = 1'b1;
  entry_req = '{
      write: 1'b1,
      bank: bank,
      index: hg_entry_idx_t'(index),
      entry: '{offset: hg_cycle_ns_t'(offset), stream: hg_stream_t'(stream), next_cycle: next_cycle}
  };
  @(posedge clk);
  while (!entry_req_ready) @(posedge clk);
  @(negedge clk);
  entry_req_valid = 1'b0;
  table_offset[bank][index] = offset;
  table_stream[bank][index] = stream;
  table_next[bank][index]   = next_cycle;
endtask

task automatic check_entry(bit bank, int unsigned index);
  @(negedge clk);
  entry_req_valid = 1'b1;
  entry_req = '{write: 1'b0, bank: bank, index: hg_entry_idx_t'(index), entry: '0};
  @(posedge clk);
  while (!entry_req_ready) @(posedge clk);
  @(negedge clk);
  entry_req_valid = 1'b0;
  while (!entry_rsp_valid) @(negedge clk);
  if (entry_rsp.offset != hg_cycle_ns_t'(table_offset[bank][index])
      || entry_rsp.stream != hg_stream_t'(table_stream[bank][index])
      || entry_rsp.next_cycle != table_next[bank][index]) begin
    error($sformatf("entry %0d of bank %0d reads %p", index, bank, entry_rsp));
  end
endtask

task automatic set_length(bit bank, int unsigned length);
  table_len[bank] = length;
  table_info[bank].length <= hg_entry_count_t'(length);
endtask

// start at a cycle position with no entry close by
task automatic start_schedule(longint at_ns);
  while (now_ns() % cycle_len != at_ns && (now_ns() % cycle_len < at_ns
         || now_ns() % cycle_len > at_ns + 20)) begin
    @(posedge clk);
  end
  epoch.running <= 1'b1;
  model_live = 1;
  start_limit_ns = now_ns() + 12288;
  model_seek(start_limit_ns);
endtask

task automatic run_cycles(int unsigned cycles);
  longint end_ns;
  end_ns = now_ns() + longint'(cycles) * cycle_len;
  while (now_ns() < end_ns) @(posedge clk);
endtask

// to a point between entries, then check that none was missed
task automatic settle_check();
  repeat (200) @(posedge clk);
  check_no_missed();
endtask

task automatic stop_schedule();
  tt_run = 0;
  epoch.running <= 1'b0;
  @(posedge clk);
  model_live = 0;
  repeat (20) @(posedge clk);
endtask

task automatic basic_table();
  cycle_len = 20000;
  write_entry(0, 0, 2000, 1, 0);
  write_entry(0, 1, 6000, 2, 0);
  write_entry(0, 2, 11000, 3, 1);
  write_entry(0, 3, 15000, 4, 0);
  for (int i = 0; i < 4; i++) check_entry(0, i);
  set_length(0, 4);
  tt_streams = '{1, 2, 3};
endtask

task automatic report(string name, int errors_before);
  if (errors == errors_before) begin
    $display("PASS %s: %0d sent, %0d late, %0d empty, %0d scrubbed, %0d gap drops, %0d lower (%0d sync)",
             name, sent_count, late_count, empty_count, scrub_count, gap_count, lower_count,
             lower_sync_count);
    passed++;
  end else begin
    $display("FAIL %s", name);
    failed++;
  end
  sent_count = 0;
  late_count = 0;
  empty_count = 0;
  scrub_count = 0;
  gap_count = 0;
  lower_count = 0;
  lower_sync_count = 0;
endtask

// four entries, one served from the previous cycle, late and missing frames,
// lower classes at full load with jumbo frames, and a scrub in between
task automatic test_basic();
  int start_errors;
  start_errors = errors;
  reset_all();
  basic_table();
  // the widest gap, 11,000 to 15,000 less a frame time, fits no jumbo frame
  table_info[0].largest_gap <= 5700;
  gap_limit_m = 5680 + 5680 / 4 - 12;
  lower_enable = '1;
  jumbo_percent = 2;
  tt_late_inject = 1;
  start_schedule(500);
  tt_run = 1;
  fork
    tt_traffic();
  join_none
  run_cycles(6);

  // scrub a stream without an entry while the schedule runs
  enqueue(20, now_ns() / cycle_len);
  enqueue(20, now_ns() / cycle_len);
  scrub_expect.push_back(slot_m[20][0].handle);
  scrub_expect.push_back(slot_m[20][1].handle);
  slot_m[20].delete();
  @(negedge clk);
  tb_scrub_valid  = 1'b1;
  tb_scrub_stream = 20;
  @(posedge clk);
  while (!scrub_ready) @(posedge clk);
  @(negedge clk);
  tb_scrub_valid = 1'b0;
  run_cycles(6);
  settle_check();
  if (scrub_expect.size() != 0) error("scrubbed frames missing");
  if (late_count == 0 || sent_count < 20 || empty_count < 6 || lower_count < 100) begin
    error($sformatf("too few outcomes: %0d sent, %0d late, %0d empty, %0d lower", sent_count,
                    late_count, empty_count, lower_count));
  end
  stop_schedule();
  report("basic", start_errors);
endtask

// lower-class heads longer than the largest usable gap are dropped
task automatic test_gap_drop();
  int start_errors;
  start_errors = errors;
  reset_all();
  basic_table();
  table_info[0].largest_gap <= 2500;
  gap_limit_m = 3088;
  lower_enable[HG_TC_BE3] = 1'b1;
  lower_enable[HG_TC_BE0] = 1'b1;
  lower_min_len = 60;
  lower_max_len = 5000;
  start_schedule(500);
  tt_run = 1;
  fork
    tt_traffic();
  join_none
  run_cycles(8);
  settle_check();
  if (gap_count == 0 || lower_count < 20) error("no gap drop or too few frames");
  stop_schedule();
  report("gap_drop", start_errors);
endtask

// a table of one entry is handled once per cycle
task automatic test_one_entry();
  int start_errors;
  start_errors = errors;
  reset_all();
  cycle_len = 20000;
  write_entry(0, 0, 5000, 7, 0);
  set_length(0, 1);
  tt_streams = '{7};
  tt_skip_percent = 0;
  lower_enable = '1;
  start_schedule(500);
  tt_run = 1;
  fork
    tt_traffic();
  join_none
  run_cycles(8);
  settle_check();
  if (sent_count < 6) error($sformatf("%0d frames sent", sent_count));
  stop_schedule();
  tt_skip_percent = 10;
  report("one_entry", start_errors);
endtask

// a forward step while frames wait: the walker seeks again
task automatic test_step();
  int start_errors;
  start_errors = errors;
  reset_all();
  basic_table();
  lower_enable = '1;
  start_schedule(500);
  tt_run = 1;
  fork
    tt_traffic();
  join_none
  run_cycles(3);
  while (now_ns() % cycle_len < 7000 || now_ns() % cycle_len > 7100) @(posedge clk);
  guard_checks = 0;
  step_add = 7300;
  jump_now = 1;
  step_sum += 7300;
  invalid_left = 60;
  step_pulse = 1;
  model_reseed = 1;
  exp_q.delete();
  @(posedge clk);
  step_pulse = 0;
  jump_now = 0;
  while (invalid_left != 0) begin
    @(posedge clk);
    invalid_left--;
  end
  repeat (2000) @(posedge clk);
  guard_checks = 1;
  run_cycles(4);
  settle_check();
  if (sent_count < 10) error("too few frames sent");
  stop_schedule();
  report("step", start_errors);
endtask

// The egress port takes nothing for a while, so the entries that come due
// behind a sent frame wait. Each is handled in order once the port is free,
// first within a cycle of its time and then more than two cycles behind.
task automatic test_late_hold();
  int start_errors;
  longint cycle;
  start_errors = errors;
  reset_all();
  basic_table();
  start_schedule(500);
  run_cycles(1);
  while (now_ns() % cycle_len < 500 || now_ns() % cycle_len > 600) @(posedge clk);
  cycle = now_ns() / cycle_len;
  enqueue(1, cycle);
  enqueue(2, cycle);
  enqueue(3, cycle - 1);
  guard_checks = 0;
  late_entries = 1;
  fetch_enable = 0;
  while (now_ns() % cycle_len < 12500) @(posedge clk);
  fetch_enable = 1;
  run_cycles(1);
  while (now_ns() % cycle_len < 500 || now_ns() % cycle_len > 600) @(posedge clk);
  if (late_handled != 3) error($sformatf("%0d entries late within the cycle", late_handled));
  late_handled = 0;

  cycle = now_ns() / cycle_len;
  enqueue(1, cycle);
  enqueue(1, cycle + 1);
  enqueue(2, cycle + 1);
  fetch_enable = 0;
  while (now_ns() < (cycle + 3) * cycle_len + 3000) @(posedge clk);
  fetch_enable = 1;
  run_cycles(2);
  late_entries = 0;
  guard_checks = 1;
  run_cycles(1);
  settle_check();
  if (late_handled < 10 || sent_count != 6) begin
    error($sformatf("%0d late entries, %0d sent", late_handled, sent_count));
  end
  late_handled = 0;
  stop_schedule();
  report("late_hold", start_errors);
endtask

// a commit to another table: pending from a commit point, then the flip
task automatic test_commit();
  int start_errors;
  longint boundary;
  start_errors = errors;
  reset_all();
  basic_table();
  write_entry(1, 0, 3000, 1, 0);
  write_entry(1, 1, 9000, 5, 0);
  write_entry(1, 2, 16000, 3, 1);
  set_length(1, 3);
  tt_streams = '{1, 2, 3, 5};
  lower_enable = '1;
  start_schedule(500);
  tt_run = 1;
  fork
    tt_traffic();
  join_none
  run_cycles(2);
  boundary = now_ns() / cycle_len + 2;
  epoch.pending <= 1'b1;
  epoch.pending_cycle <= hg_cycle_num_t'(boundary);
  pending_m = 1;
  pending_cycle_m = boundary;
  while (now_ns() < boundary * cycle_len) @(posedge clk);
  epoch.pending <= 1'b0;
  epoch.active <= 1'b1;
  epoch.since_cycle <= hg_cycle_num_t'(boundary);
  pending_m = 0;
  active_m = 1;
  since_m = boundary;
  run_cycles(4);
  settle_check();
  if (sent_count < 15) error("too few frames sent");
  stop_schedule();
  report("commit", start_errors);
endtask

// a full table, entries 1 us apart
task automatic test_full_table();
  int start_errors;
  start_errors = errors;
  reset_all();
  cycle_len = longint'(ENTRIES) * 1000;
  for (int i = 0; i < int'(ENTRIES); i++) write_entry(0, i, longint'(i) * 1000 + 500, i, 0);
  for (int i = 0; i < int'(ENTRIES); i += 97) check_entry(0, i);
  set_length(0, ENTRIES);
  for (int i = 8; i < int'(ENTRIES); i += 64) tt_streams.push_back(i);
  tt_skip_percent = 0;
  lower_enable = '1;
  start_schedule(600);
  tt_run = 1;
  fork
    tt_traffic();
  join_none
  run_cycles(2);
  settle_check();
  if (empty_count < int'(ENTRIES) || sent_count < tt_streams.size()) error("too few outcomes");
  stop_schedule();
  tt_skip_percent = 10;
  report("full_table", start_errors);
endtask

// entries 1 us apart that find no frame: a lower-class frame that fits the
// largest usable gap is sent in it and never waits for good
task automatic test_dense_empty();
  int start_errors;
  start_errors = errors;
  reset_all();
  cycle_len = longint'(ENTRIES) * 1000;
  for (int i = 0; i < int'(ENTRIES); i++) write_entry(0, i, longint'(i) * 1000 + 500, 100 + i, 0);
  set_length(0, ENTRIES);
  // 1,000 ns less the spacing of a 64-byte TT frame
  table_info[0].largest_gap <= 930;
  gap_limit_m = 910 + 910 / 4 - 12;
  lower_enable[HG_TC_BE3] = 1'b1;
  lower_enable[HG_TC_BE0] = 1'b1;
  lower_min_len = 1000;
  lower_max_len = gap_limit_m;
  start_schedule(600);
  run_cycles(20);
  settle_check();
  if (lower_count < 15 * int'(ENTRIES) || gap_count != 0) begin
    error($sformatf("%0d frames sent, %0d dropped in %0d gaps", lower_count, gap_count,
                    20 * ENTRIES));
  end
  stop_schedule();
  report("dense_empty", start_errors);
endtask

// with the schedule stopped lower classes keep the line busy
task automatic test_line_rate();
  int start_errors;
  longint bytes;
  longint first;
  start_errors = errors;
  reset_all();
  lower_enable = '1;
  lower_min_len = 60;
  lower_max_len = 300;
  repeat (2000) @(posedge clk);
  first = wire_free;
  bytes = 0;
  fork
    begin
      repeat (20000) begin
        @(posedge clk);
        if (fetch_valid && fetch_ready && !fetch.discard) bytes += longint'(fetch.length) + 24;
      end
    end
  join
  // 20,000 cycles are 34,783 ns, or 43,478 byte times at 10 Gb/s
  if (bytes < 42000) error($sformatf("%0d byte times in 20,000 cycles", bytes));
  report("line_rate", start_errors);
endtask

// the scrubber empties the slots of streams that no longer route to the port
task automatic test_scrubber();
  int start_errors;
  longint first;
  int unsigned scrubbed_streams[$];
  start_errors = errors;
  reset_all();
  for (int s = 0; s < int'(STREAMS); s++) begin
    stream_rec[s] = '0;
    stream_rec[s].valid = 1'b1;
    stream_rec[s].tclass = HG_TC_TT;
    stream_rec[s].port_mask = hg_port_mask_t'(1) << PORT;
  end
  // a deleted stream, a stream moved to another port and a stream that is
  // no longer TT; stream 40 keeps its frame
  stream_rec[33].valid = 1'b0;
  stream_rec[34].port_mask = hg_port_mask_t'(1);
  stream_rec[35].tclass = HG_TC_BE0;
  scrubbed_streams = '{33, 34, 35};
  foreach (scrubbed_streams[i]) begin
    enqueue(scrubbed_streams[i], 0);
    enqueue(scrubbed_streams[i], 0);
    scrub_expect.push_back(slot_m[scrubbed_streams[i]][0].handle);
    scrub_expect.push_back(slot_m[scrubbed_streams[i]][1].handle);
    slot_m[scrubbed_streams[i]].delete();
  end
  enqueue(40, 0);
  use_scrubber = 1;
  scrub_active = 1;
  first = now_ns();
  while (scrub_expect.size() != 0 && now_ns() < first + 100000) @(posedge clk);
  if (scrub_expect.size() != 0) error("frames left after 100 us");
  $display("scrubbed in %0d ns", now_ns() - first);
  // with no stream routed every slot is scrubbed, four cycles a stream
  for (int s = 0; s < int'(STREAMS); s++) stream_rec[s].valid = 1'b0;
  scrub_expect.push_back(slot_m[40][0].handle);
  slot_m[40].delete();
  while (!(read_request.stream == 0 && read_gnt)) @(posedge clk);
  @(posedge clk);
  while (!(read_request.stream == 0 && read_gnt)) @(posedge clk);
  first = now_ns();
  @(posedge clk);
  while (!(read_request.stream == 0 && read_gnt)) @(posedge clk);
  $display("sweep of %0d unrouted streams in %0d ns", STREAMS, now_ns() - first);
  if (now_ns() - first > longint'(STREAMS) * 5 * 1739 / 1000) error("sweep too slow");
  if (scrub_count != 7 || scrub_expect.size() != 0) begin
    error($sformatf("%0d frames scrubbed", scrub_count));
  end
  use_scrubber = 0;
  scrub_active = 0;
  report("scrubber", start_errors);
endtask

// the wire keeps running through a step or set of synchronized time
function automatic void shift_wire(longint step);
  wire_free += step;
  foreach (wire_q[i]) begin
    wire_q[i].start += step;
    wire_q[i].stop += step;
  end
endfunction

// Time sets 2 core cycles apart, each 3 ns back, while the schedule is
// stopped and 60 to 64-byte frames wait on every queue, half of them sync
// frames. Lower classes keep the line busy through the chain, and the model
// checks every lower-class launch in the timeline of its fetch.
task automatic test_set_chain();
  int start_errors;
  int sync_before;
  longint bytes;
  start_errors = errors;
  reset_all();
  lower_enable = '1;
  lower_min_len = 60;
  lower_max_len = 64;
  sync_percent = 50;
  launch_checks = 1;
  repeat (2000) @(posedge clk);
  bytes = 0;
  sync_before = lower_sync_count;
  fork
    begin
      for (int set = 0; set < 3000; set++) begin
        @(negedge clk);
        step_pulse = 1'b0;
        step_add = -3;
        jump_now = 1'b1;
        invalid_left = 1;
        @(negedge clk);
        step_pulse = 1'b1;
        jump_now = 1'b0;
        step_sum -= 3;
        shift_wire(-3);
      end
      @(negedge clk);
      step_pulse = 1'b0;
    end
    begin
      // 4,000 cycles in the middle of the chain are 6,957 ns, or 8,696 byte times
      repeat (1000) @(posedge clk);
      repeat (4000) begin
        @(posedge clk);
        if (fetch_valid && fetch_ready && !fetch.discard) bytes += longint'(fetch.length) + 24;
      end
    end
  join
  if (bytes < 8000) error($sformatf("%0d byte times in 4,000 cycles of the chain", bytes));
  if (lower_sync_count - sync_before < 20) error("too few sync frames in the chain");
  repeat (60) @(posedge clk);
  invalid_left = 0;
  repeat (2000) @(posedge clk);
  report("set_chain", start_errors);
endtask

// Frames with a launch on every queue, backlogged, with the schedule
// stopped. Launches converted with different observations keep their
// projected spacing in whole lanes.
task automatic test_launch_spacing();
  int start_errors;
  start_errors = errors;
  reset_all();
  lower_enable = '1;
  lower_min_len = 60;
  lower_max_len = 130;
  sync_percent = 100;
  launch_checks = 1;
  launch_pairs = 0;
  launch_error_min = 1.0e9;
  launch_error_max = -1.0e9;
  repeat (60000) @(posedge clk);
  if (launch_pairs < 500) error($sformatf("%0d launch pairs", launch_pairs));
  $display("launch_spacing: %0d pairs, lane error %.2f to %.2f ns", launch_pairs, launch_error_min,
           launch_error_max);
  launch_checks = 0;
  report("launch_spacing", start_errors);
endtask

// One entry at three quarters of a short cycle, TT frames of at most 100 bytes,
// and lower classes on every queue up to the largest usable gap
task automatic short_cycle_table(longint length);
  cycle_len = length;
  write_entry(0, 0, length * 3 / 4, 7, 0);
  set_length(0, 1);
  tt_streams = '{7};
  tt_skip_percent = 0;
  tt_max_len = 100;
  lower_enable = '1;
  short_cycle_gap(length);
endtask

// the cycle less the spacing of a 100-byte TT frame
task automatic short_cycle_gap(longint length);
  table_info[0].largest_gap <= hg_cycle_ns_t'(length - 120);
  gap_limit_m = int'((length - 140) + (length - 140) / 4 - 12);
  lower_max_len = gap_limit_m;
endtask

// position invalid for 60 cycles, after a step of the given size or a new
// cycle length
task automatic lose_position(longint step, longint length);
  guard_checks = 0;
  step_add = step;
  jump_now = step != 0;
  step_sum += step;
  // the wire keeps running through the step
  wire_free += step;
  foreach (wire_q[i]) begin
    wire_q[i].start += step;
    wire_q[i].stop += step;
  end
  invalid_left = 60;
  step_pulse = step != 0;
  model_reseed = 1;
  exp_q.delete();
  if (length != cycle_len) begin
    cycle_len = length;
    short_cycle_gap(length);
  end
  @(posedge clk);
  step_pulse = 0;
  jump_now = 0;
  while (invalid_left != 0) begin
    @(posedge clk);
    invalid_left--;
  end
endtask

// The seek after a start passes over the entries of the activation margin,
// so with a short cycle the first entry handled lies several cycles ahead.
// Its guard time must hold still while lower classes run in front of it.
task automatic test_short_start();
  int start_errors;
  int lower_before;
  int sent_before;
  longint lengths[$] = '{512, 1200, 5987, 7000, 700};
  start_errors = errors;
  foreach (lengths[i]) begin
    reset_all();
    sent_before = sent_count;
    short_cycle_table(lengths[i]);
    start_schedule(lengths[i] / 4);
    tt_run = 1;
    fork
      tt_traffic();
    join_none
    // the seek ends within 2.5 us, and the guard settles on the first entry
    repeat (1800) @(posedge clk);
    lower_before = lower_count;
    while (now_ns() < start_limit_ns - 3 * cycle_len) @(posedge clk);
    if (lengths[i] < 2000 && lower_count == lower_before) begin
      error($sformatf("no lower-class frame ahead of the first entry with a %0d ns cycle",
                      lengths[i]));
    end
    run_cycles(int'(12288 / cycle_len) + 8);
    settle_check();
    if (sent_count - sent_before < 5) error($sformatf("%0d frames sent", sent_count - sent_before));
    stop_schedule();
  end
  report("short_start", start_errors);
endtask

// The same cycles around a step, a time set and a cycle length change, each
// during the seek after a start, which then starts again with the margin,
// and each while the schedule runs
task automatic test_short_step();
  int start_errors;
  start_errors = errors;
  reset_all();
  short_cycle_table(512);
  start_schedule(128);
  tt_run = 1;
  fork
    tt_traffic();
  join_none

  // forward step in the start seek
  repeat (10) @(posedge clk);
  lose_position(3 * 512 + 40, 512);
  start_limit_ns = now_ns() + 12288 + 20;
  repeat (2000) @(posedge clk);
  guard_checks = 1;
  run_cycles(30);
  settle_check();

  // time set back while the schedule runs
  lose_position(-20 * 512 - 100, 512);
  repeat (2000) @(posedge clk);
  guard_checks = 1;
  run_cycles(10);
  settle_check();

  // longer cycle while the schedule runs
  lose_position(0, 1200);
  repeat (2000) @(posedge clk);
  guard_checks = 1;
  run_cycles(10);
  settle_check();
  stop_schedule();

  // shorter cycle in the start seek, then a time set back in the new seek
  tt_run = 1;
  fork
    tt_traffic();
  join_none
  start_schedule(300);
  repeat (5) @(posedge clk);
  lose_position(0, 512);
  repeat (20) @(posedge clk);
  lose_position(-7 * 512, 512);
  start_limit_ns = now_ns() + 12288 + 20;
  repeat (2000) @(posedge clk);
  guard_checks = 1;
  run_cycles(30);
  settle_check();

  // forward step while the schedule runs
  lose_position(5 * 512 + 300, 512);
  repeat (2000) @(posedge clk);
  guard_checks = 1;
  run_cycles(10);
  settle_check();
  if (sent_count < 30 || lower_count < 100) begin
    error($sformatf("%0d frames sent, %0d lower", sent_count, lower_count));
  end
  stop_schedule();
  report("short_step", start_errors);
endtask

// A cycle just under 2^30 ns, started 8 us before its end. The seek passes
// over entry 0 of the next cycle, and the entry after it stays more than 2^30
// ns ahead for 7.5 us, while lower classes run in front of it.
task automatic test_long_start();
  int start_errors;
  int lower_before;
  longint length;
  start_errors = errors;
  reset_all();
  length = (longint'(1) << 30) - 1000;
  cycle_len = length;
  write_entry(0, 0, 500, 7, 0);
  set_length(0, 1);
  lower_enable = '1;
  lose_position(length - 10000, length);
  guard_checks = 1;
  model_reseed = 0;
  start_schedule(length - 8000);
  repeat (1800) @(posedge clk);
  lower_before = lower_count;
  while (now_ns() < length - 600) @(posedge clk);
  if (lower_count == lower_before) error("no lower-class frame ahead of the first entry");
  repeat (2000) @(posedge clk);
  stop_schedule();
  report("long_start", start_errors);
endtask

initial begin
  rst_n = 1'b0;
  cycle_len = 20000;
  fetch_room = 1'b0;
  qhead = '0;
  if (ENTRIES >= 1024) begin
    test_full_table();
    test_short_start();
  end else begin
    test_line_rate();
    test_set_chain();
    test_launch_spacing();
    test_basic();
    test_gap_drop();
    test_one_entry();
    test_step();
    test_late_hold();
    test_commit();
    test_scrubber();
    test_dense_empty();
    test_short_start();
    test_short_step();
    test_long_start();
  end
  $display("%0d passed, %0d failed", passed, failed);
  $finish;
end
