// results
int unsigned passed;
int unsigned failed;

function automatic void check(bit ok, string what);
  if (ok) begin
    passed++;
  end else begin
    failed++;
    if (failed <= 30) $display("[%0t] FAIL %s", $time, what);
  end
endfunction

// frames as the testbench sees them
class frame_c;
  int unsigned                 id;
  int unsigned                 port;
  hg_class_e                   tclass;
  int unsigned                 beats;
  logic        [HG_BEAT_W-1:0] data        [$];
  hg_chain_t                   chain;
  bit                          chain_seen;
  bit                          drop;
  hg_desc_t                    desc;
  int unsigned                 copies_left;
  hg_cell_t                    cells       [$];
  int                          error_beat;
  bit                          single_beat;
  bit                          broken;
  bit                          done;
endclass

typedef struct {
  frame_c frame;
  bit     walk_only;
} job_t;

// shared state of the scoreboard
int unsigned                   next_id;
int unsigned                   live_frames;
int                            owner             [   CELLS];
frame_c                        send_queue        [HG_PORTS] [$];
frame_c                        chain_wait        [HG_PORTS] [$];
frame_c                        admit_queue       [       $];
job_t                          egress_queue      [HG_PORTS] [$];
frame_c                        free_queue        [       $];
bit                            egress_hold;
int unsigned                   drop_percent;
int unsigned                   gap_percent;
int unsigned                   egress_wait_max;
int unsigned                   multicast_percent;
int unsigned                   max_beats;
bit                            expect_broken;
hg_cell_t                      broken_cell;

// responses, captured per port at the negative edge
hg_desc_t                      desc_rsp_queue    [HG_PORTS] [$];
hg_cell_t                      link_rsp_queue    [HG_PORTS] [$];
bit                            link_broken_queue [HG_PORTS] [$];
logic          [HG_BEAT_W-1:0] data_rsp_queue    [HG_PORTS] [$];
bit                            data_error_queue  [HG_PORTS] [$];
hg_ecc_event_t                 ecc_log           [       3] [$];
int unsigned                   inject_count      [       3];

always @(negedge clk) begin
  if (rst_n) begin
    for (int port = 0; port < HG_PORTS; port++) begin
      if (desc_rd_rsp_valid[port]) desc_rsp_queue[port].push_back(desc_rd_rsp);
      if (link_rd_rsp_valid[port]) begin
        link_rsp_queue[port].push_back(link_rd_next);
        link_broken_queue[port].push_back(link_rd_broken);
      end
      if (data_rd_rsp_valid[port]) begin
        data_rsp_queue[port].push_back(data_rd_data);
        data_error_queue[port].push_back(data_rd_error);
      end
      if (chain_valid[port]) begin
        if (chain_wait[port].size() == 0) begin
          check(0, $sformatf("chain on port %0d without a frame", port));
        end else begin
          frame_c frame;
          frame            = chain_wait[port].pop_front();
          frame.chain      = chain;
          frame.chain_seen = 1'b1;
          admit_queue.push_back(frame);
        end
      end
    end
    for (int ram = 0; ram < 3; ram++) begin
      if (ecc_valid[ram]) ecc_log[ram].push_back(ecc_event[ram]);
      if (inject_done[ram]) inject_count[ram]++;
    end
  end
end

// nothing is accepted before the sweep ends
always @(negedge clk) begin
  if (rst_n && !init_done) begin
    if ((beat_ready | desc_rd_ready | link_rd_ready | data_rd_ready | release_ready) != '0
        || free_ready) begin
      check(0, "transfer accepted before init_done");
    end
  end
end

function automatic logic [HG_BEAT_W-1:0] random_beat();
  logic [HG_BEAT_W-1:0] value;
  for (int word = 0; word < HG_BEAT_W / 32; word++) value[32*word+:32] = $urandom;
  return value;
endfunction

function automatic frame_c new_frame(int unsigned port, hg_class_e tclass, int unsigned beats);
  frame_c frame;
  frame            = new();
  frame.id         = next_id++;
  frame.port       = port;
  frame.tclass     = tclass;
  frame.beats      = beats;
  frame.error_beat = -1;
  for (int unsigned index = 0; index < beats; index++) frame.data.push_back(random_beat());
  live_frames++;
  return frame;
endfunction

function automatic int unsigned frame_cells(frame_c frame);
  return (frame.beats + 1) / 2;
endfunction

task automatic idle_cycles(int unsigned count);
  repeat (count) @(negedge clk);
endtask

// valid/ready transfers, driven after the negative edge; the transfer is
// taken at the next positive edge when ready is high once inputs settle
task automatic send_beats(int unsigned port, frame_c frame);
  for (int unsigned index = 0; index < frame.beats; index++) begin
    while ($urandom_range(99) < gap_percent) @(negedge clk);
    beat_valid[port]  = 1'b1;
    beat[port].sof    = index == 0;
    beat[port].eof    = index == frame.beats - 1;
    beat[port].tclass = frame.tclass;
    beat[port].data   = frame.data[index];
    if (index == frame.beats - 1) chain_wait[port].push_back(frame);
    #1;
    while (!beat_ready[port]) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    beat_valid[port] = 1'b0;
  end
endtask

task automatic read_desc(int unsigned port, hg_cell_t handle, output hg_desc_t desc);
  desc_rd_valid[port]  = 1'b1;
  desc_rd_handle[port] = handle;
  #1;
  while (!desc_rd_ready[port]) begin
    @(negedge clk);
    #1;
  end
  @(negedge clk);
  desc_rd_valid[port] = 1'b0;
  while (desc_rsp_queue[port].size() == 0) @(negedge clk);
  desc = desc_rsp_queue[port].pop_front();
endtask

task automatic read_link(int unsigned port, hg_cell_t cell_number, output hg_cell_t next,
                         output bit broken);
  link_rd_valid[port] = 1'b1;
  link_rd_cell[port]  = cell_number;
  #1;
  while (!link_rd_ready[port]) begin
    @(negedge clk);
    #1;
  end
  @(negedge clk);
  link_rd_valid[port] = 1'b0;
  while (link_rsp_queue[port].size() == 0) @(negedge clk);
  next   = link_rsp_queue[port].pop_front();
  broken = link_broken_queue[port].pop_front();
endtask

task automatic request_data(int unsigned port, hg_beat_addr_t address);
  data_rd_valid[port] = 1'b1;
  data_rd_addr[port]  = address;
  #1;
  while (!data_rd_ready[port]) begin
    @(negedge clk);
    #1;
  end
  @(negedge clk);
  data_rd_valid[port] = 1'b0;
endtask

task automatic send_release(int unsigned port, frame_c frame);
  release_valid[port]                = 1'b1;
  release_request[port].handle       = frame.chain.head;
  release_request[port].tail         = frame.desc.tail;
  release_request[port].cells        = frame.desc.cells;
  release_request[port].destinations = frame.desc.destinations;
  release_request[port].in_port      = frame.desc.in_port;
  release_request[port].tclass       = frame.desc.tclass;
  #1;
  while (!release_ready[port]) begin
    @(negedge clk);
    #1;
  end
  @(negedge clk);
  release_valid[port] = 1'b0;
endtask

task automatic send_free(frame_c frame);
  free_valid           = 1'b1;
  free_request.head    = frame.chain.head;
  free_request.tail    = frame.chain.tail;
  free_request.cells   = frame.chain.cells;
  free_request.in_port = hg_port_t'(frame.port);
  free_request.tclass  = frame.tclass;
  #1;
  while (!free_ready) begin
    @(negedge clk);
    #1;
  end
  @(negedge clk);
  free_valid = 1'b0;
endtask

// ownership: a cell_number belongs to at most one live frame
function automatic void record_cell(frame_c frame, int unsigned index, hg_cell_t cell_number);
  if (frame.cells.size() == index) begin
    check(32'(cell_number) < CELLS, $sformatf(
          "frame %0d cell_number %0d in range", frame.id, cell_number));
    if (32'(cell_number) < CELLS) begin
      check(owner[cell_number] < 0 || owner[cell_number] == int'(frame.id), $sformatf(
            "cell_number %0d of frame %0d already held by frame %0d",
            cell_number,
            frame.id,
            owner[cell_number]
            ));
      owner[cell_number] = int'(frame.id);
    end
    frame.cells.push_back(cell_number);
  end else begin
    check(frame.cells[index] == cell_number, $sformatf(
          "frame %0d copies walk the same chain", frame.id));
  end
endfunction

function automatic void retire(frame_c frame);
  foreach (frame.cells[index]) begin
    if (32'(frame.cells[index]) < CELLS && owner[frame.cells[index]] == int'(frame.id)) begin
      owner[frame.cells[index]] = -1;
    end
  end
  frame.done = 1'b1;
  live_frames--;
endfunction

// one copy of a frame through an egress port: descriptor, chain walk, beats
task automatic egress_copy(int unsigned port, frame_c frame, bit walk_only);
  hg_desc_t    desc;
  hg_cell_t    cell_number;
  hg_cell_t    next;
  bit          broken;
  int unsigned beat_index;

  if (!walk_only) begin
    read_desc(port, frame.chain.head, desc);
    check(desc == frame.desc, $sformatf("descriptor of frame %0d on port %0d", frame.id, port));
  end

  cell_number = frame.chain.head;
  beat_index  = 0;
  for (int unsigned index = 0; index < frame.chain.cells; index++) begin
    int unsigned first;
    record_cell(frame, index, cell_number);

    if (!walk_only) begin
      first = beat_index;
      for (int half = 0; half < 2 && beat_index < frame.beats; half++) begin
        request_data(port, {cell_number, half[0]});
        beat_index++;
      end
      for (int unsigned index_beat = first; index_beat < beat_index; index_beat++) begin
        logic [HG_BEAT_W-1:0] word;
        bit                   error;
        while (data_rsp_queue[port].size() == 0) @(negedge clk);
        word  = data_rsp_queue[port].pop_front();
        error = data_error_queue[port].pop_front();
        if (int'(index_beat) == frame.error_beat) begin
          check(error, $sformatf("frame %0d beat %0d flagged uncorrectable", frame.id, index_beat));
        end else begin
          check(!error && word == frame.data[index_beat], $sformatf(
                "frame %0d beat %0d read back on port %0d", frame.id, index_beat, port));
        end
      end
    end

    if (index + 1 < frame.chain.cells) begin
      read_link(port, cell_number, next, broken);
      if (broken) begin
        check(expect_broken && cell_number == broken_cell, $sformatf(
              "frame %0d chain broken at cell_number %0d", frame.id, cell_number));
        frame.broken = 1'b1;
        break;
      end
      cell_number = next;
    end
  end

  if (!frame.broken) begin
    check(cell_number == frame.chain.tail, $sformatf("frame %0d walk ends at its tail", frame.id));
  end
endtask

// processes
task automatic ingress_process(int unsigned port);
  forever begin
    while (send_queue[port].size() == 0) @(negedge clk);
    send_beats(port, send_queue[port][0]);
    void'(send_queue[port].pop_front());
  end
endtask

task automatic admission_process();
  forever begin
    frame_c frame;
    while (admit_queue.size() == 0) @(negedge clk);
    frame = admit_queue.pop_front();

    if (!frame.chain.denied) begin
      check(32'(frame.chain.cells) == frame_cells(frame), $sformatf(
            "frame %0d chain holds %0d cells", frame.id, frame.chain.cells));
    end else begin
      check(32'(frame.chain.cells) < frame_cells(frame), $sformatf(
            "denied frame %0d holds fewer cells", frame.id));
    end

    if (frame.chain.denied || frame.drop || $urandom_range(99) < drop_percent) begin
      frame.drop = 1'b1;
      if (frame.chain.cells == '0) begin
        retire(frame);
      end else begin
        job_t job;
        job.frame     = frame;
        job.walk_only = 1'b1;
        egress_queue[$urandom_range(HG_PORTS-1)].push_back(job);
      end
    end else begin
      hg_port_mask_t mask;
      int unsigned   copies;
      mask   = '0;
      copies = $urandom_range(99) < multicast_percent ? $urandom_range(HG_PORTS, 2) : 1;
      while ($countones(mask) < copies) mask[$urandom_range(HG_PORTS-1)] = 1'b1;
      frame.desc.length       = hg_len_t'(frame.beats * 32);
      frame.desc.tail         = frame.chain.tail;
      frame.desc.cells        = frame.chain.cells;
      frame.desc.in_port      = hg_port_t'(frame.port);
      frame.desc.tclass       = frame.tclass;
      frame.desc.epoch        = 1'($urandom);
      frame.desc.stream       = hg_stream_t'($urandom);
      frame.desc.pcp_rewrite  = 1'($urandom);
      frame.desc.pcp          = 3'($urandom);
      frame.desc.is_sync      = 1'($urandom);
      frame.desc.destinations = 4'(copies);
      frame.copies_left       = copies;
      desc_wr_valid           = 1'b1;
      desc_wr_handle          = frame.chain.head;
      desc_wr                 = frame.desc;
      @(negedge clk);
      desc_wr_valid = 1'b0;
      for (int port = 0; port < HG_PORTS; port++) begin
        if (mask[port]) begin
          job_t job;
          job.frame     = frame;
          job.walk_only = 1'b0;
          egress_queue[port].push_back(job);
        end
      end
    end
  end
endtask

task automatic egress_process(int unsigned port);
  forever begin
    job_t job;
    while (egress_queue[port].size() == 0 || egress_hold) @(negedge clk);
    job = egress_queue[port].pop_front();
    idle_cycles($urandom_range(egress_wait_max));
    egress_copy(port, job.frame, job.walk_only);
    if (job.walk_only) begin
      free_queue.push_back(job.frame);
    end else begin
      idle_cycles($urandom_range(egress_wait_max));
      job.frame.copies_left--;
      if (job.frame.copies_left == 0) retire(job.frame);
      send_release(port, job.frame);
    end
  end
endtask

task automatic free_process();
  forever begin
    frame_c frame;
    while (free_queue.size() == 0) @(negedge clk);
    frame = free_queue.pop_front();
    retire(frame);
    send_free(frame);
  end
endtask

function automatic void withdraw_jobs(frame_c frame);
  for (int port = 0; port < HG_PORTS; port++) begin
    job_t kept[$];
    foreach (egress_queue[port][index]) begin
      if (egress_queue[port][index].frame != frame) kept.push_back(egress_queue[port][index]);
    end
    egress_queue[port] = kept;
  end
endfunction

task automatic wait_quiet(string phase);
  int unsigned limit;
  limit = 0;
  while (live_frames != 0 && limit < 2_000_000) begin
    @(negedge clk);
    limit++;
  end
  check(live_frames == 0, $sformatf("%s: every frame completed (%0d left)", phase, live_frames));
  idle_cycles(40);
endtask

task automatic check_pool(string phase, int unsigned lost);
  check(32'(free_cells) + 32'(lost_cells) == CELLS, $sformatf(
        "%s: free %0d + lost %0d = %0d cells", phase, free_cells, lost_cells, CELLS));
  check(32'(lost_cells) == lost, $sformatf(
        "%s: %0d lost cells, %0d expected", phase, lost_cells, lost));
endtask
