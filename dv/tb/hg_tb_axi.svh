typedef enum int {
  AddressWithData,
  AddressBeforeData,
  DataBeforeAddress
} hg_axil_order_e;

class hg_axil_bfm;
  virtual hg_axil_if vif;
  int unsigned       timeout_cycles     = 20000;
  realtime           last_address_time;
  realtime           last_response_time;
  hg_axil_order_e    next_order         = AddressWithData;
  bit                rotate_order       = 1'b1;

  // writes that the end-of-test counter check depends on
  bit                sync_enable_written;
  bit        [ 3:0]  ecc_armed;

  function new(virtual hg_axil_if bus);
    vif = bus;
  endfunction

  function void note_write(bit [15:0] address, bit [31:0] data);
    if (address == RegControl && data[0]) sync_enable_written = 1'b1;
    if (address == RegEccInject) ecc_armed |= data[3:0];
  endfunction

  task reset_signals();
    vif.awvalid = 1'b0;
    vif.wvalid  = 1'b0;
    vif.bready  = 1'b0;
    vif.arvalid = 1'b0;
    vif.rready  = 1'b0;
    vif.awaddr  = '0;
    vif.wdata   = '0;
    vif.wstrb   = '0;
    vif.araddr  = '0;
  endtask

  task write_order(bit [15:0] address, bit [31:0] data, hg_axil_order_e order,
                   output bit [1:0] resp, input bit [3:0] strobe = 4'hf);
    bit address_done = 1'b0;
    bit data_done = 1'b0;
    int unsigned waited = 0;

    note_write(address, data);
    @(negedge vif.clk);
    vif.awaddr  = address;
    vif.wdata   = data;
    vif.wstrb   = strobe;
    vif.awvalid = order != DataBeforeAddress;
    vif.wvalid  = order != AddressBeforeData;
    while (!(address_done && data_done)) begin
      bit address_fire;
      bit data_fire;
      #1;
      address_fire = vif.awvalid && vif.awready;
      data_fire = vif.wvalid && vif.wready;
      @(negedge vif.clk);
      if (address_fire) begin
        address_done = 1'b1;
        vif.awvalid  = 1'b0;
      end
      if (data_fire) begin
        data_done  = 1'b1;
        vif.wvalid = 1'b0;
      end
      if (address_done && !data_done && !vif.wvalid) vif.wvalid = 1'b1;
      if (data_done && !address_done && !vif.awvalid) vif.awvalid = 1'b1;
      if (++waited > timeout_cycles) begin
        tb_error($sformatf("axi-lite write 0x%04x: no address or data ready", address));
        reset_signals();
        resp = 2'b11;
        return;
      end
    end
    // bready is high from the first sample on, so the response is taken in the first
    // cycle of bvalid
    vif.bready = 1'b1;
    waited = 0;
    forever begin
      bit response_fire;
      realtime edge_before = $realtime;
      #1;
      response_fire = vif.bvalid;
      resp = vif.bresp;
      @(negedge vif.clk);
      if (response_fire) begin
        last_response_time = (edge_before + $realtime) / 2.0;
        break;
      end
      if (++waited > timeout_cycles) begin
        tb_error($sformatf("axi-lite write 0x%04x: no response", address));
        resp = 2'b11;
        break;
      end
    end
    vif.bready = 1'b0;
  endtask

  task write(bit [15:0] address, bit [31:0] data);
    bit [1:0] resp;
    write_order(address, data, next_order, resp);
    if (rotate_order) next_order = hg_axil_order_e'((int'(next_order) + 1) % 3);
    if (resp != 2'b00)
      tb_error($sformatf("axi-lite write 0x%04x = 0x%08x: response %0d", address, data, resp));
  endtask

  // writes back to back, each followed by a read of probe_address started once its response is in
  task write_chain(bit [15:0] addresses[$], bit [31:0] values[$], bit [15:0] probe_address,
                   output bit [1:0] responses[$], output bit [31:0] probes[$]);
    int writes = addresses.size();
    int next_address = 0;
    int next_data = 0;
    int reads_wanted = 0;
    int reads_started = 0;
    int unsigned waited = 0;
    responses.delete();
    probes.delete();
    if (writes == 0) return;
    foreach (addresses[i]) note_write(addresses[i], values[i]);

    @(negedge vif.clk);
    vif.awaddr  = addresses[0];
    vif.wdata   = values[0];
    vif.wstrb   = 4'hf;
    vif.awvalid = 1'b1;
    vif.wvalid  = 1'b1;
    vif.bready  = 1'b1;
    while (responses.size() < writes || probes.size() < writes) begin
      bit address_fire;
      bit data_fire;
      bit response_fire;
      bit [1:0] response;
      bit read_address_fire;
      bit read_data_fire;
      bit [31:0] read_data;
      #1;
      address_fire = vif.awvalid && vif.awready;
      data_fire = vif.wvalid && vif.wready;
      response_fire = vif.bvalid && vif.bready;
      response = vif.bresp;
      read_address_fire = vif.arvalid && vif.arready;
      read_data_fire = vif.rvalid && vif.rready;
      read_data = vif.rdata;
      @(negedge vif.clk);

      if (address_fire) begin
        next_address++;
        if (next_address < writes) vif.awaddr = addresses[next_address];
        else vif.awvalid = 1'b0;
      end
      if (data_fire) begin
        next_data++;
        if (next_data < writes) vif.wdata = values[next_data];
        else vif.wvalid = 1'b0;
      end
      if (response_fire) begin
        responses.push_back(response);
        reads_wanted++;
        if (responses.size() == writes) vif.bready = 1'b0;
      end

      if (read_address_fire) begin
        vif.arvalid = 1'b0;
        vif.rready  = 1'b1;
      end
      if (read_data_fire) begin
        probes.push_back(read_data);
        vif.rready = 1'b0;
      end
      if (!vif.arvalid && !vif.rready && reads_started < reads_wanted) begin
        vif.araddr  = probe_address;
        vif.arvalid = 1'b1;
        reads_started++;
      end

      if (++waited > timeout_cycles) begin
        tb_error($sformatf("axi-lite write chain from 0x%04x: stuck", addresses[0]));
        reset_signals();
        while (responses.size() < writes) responses.push_back(2'b11);
        while (probes.size() < writes) probes.push_back('0);
        return;
      end
    end
  endtask

  // writes whose address and data go out together, each at its cycle offset from the next
  // falling edge or as soon as the previous one has been accepted; accepted and answered
  // give the cycle offsets of the last handshake and of the response of each write
  task write_timed(bit [15:0] addresses[$], bit [31:0] values[$], int offsets[$],
                   output bit [1:0] responses[$], output int accepted[$], output int answered[$]);
    int writes = addresses.size();
    int next = 0;
    int cycle = 0;
    bit address_done;
    bit data_done;
    responses.delete();
    accepted.delete();
    answered.delete();
    if (writes == 0) return;
    foreach (addresses[i]) note_write(addresses[i], values[i]);

    @(negedge vif.clk);
    vif.wstrb  = 4'hf;
    vif.bready = 1'b1;
    forever begin
      bit address_fire;
      bit data_fire;
      bit response_fire;
      bit [1:0] response;
      if (next < writes && !vif.awvalid && !vif.wvalid && accepted.size() == next
          && cycle >= offsets[next]) begin
        vif.awaddr   = addresses[next];
        vif.wdata    = values[next];
        vif.awvalid  = 1'b1;
        vif.wvalid   = 1'b1;
        address_done = 1'b0;
        data_done    = 1'b0;
        next++;
      end
      #1;
      address_fire = vif.awvalid && vif.awready;
      data_fire = vif.wvalid && vif.wready;
      response_fire = vif.bvalid;
      response = vif.bresp;
      @(negedge vif.clk);

      if (address_fire) begin
        address_done = 1'b1;
        vif.awvalid  = 1'b0;
      end
      if (data_fire) begin
        data_done  = 1'b1;
        vif.wvalid = 1'b0;
      end
      if ((address_fire || data_fire) && address_done && data_done) accepted.push_back(cycle);
      if (response_fire) begin
        responses.push_back(response);
        answered.push_back(cycle);
      end
      if (responses.size() == writes) break;

      if (++cycle > timeout_cycles) begin
        tb_error($sformatf("axi-lite timed writes from 0x%04x: stuck", addresses[0]));
        reset_signals();
        while (responses.size() < writes) responses.push_back(2'b11);
        while (accepted.size() < writes) accepted.push_back(-1);
        while (answered.size() < writes) answered.push_back(-1);
        return;
      end
    end
    vif.bready = 1'b0;
  endtask

  task read_resp(bit [15:0] address, output bit [31:0] data, output bit [1:0] resp);
    int unsigned waited = 0;
    @(negedge vif.clk);
    vif.araddr  = address;
    vif.arvalid = 1'b1;
    forever begin
      bit address_fire;
      realtime edge_before = $realtime;
      #1;
      address_fire = vif.arready;
      @(negedge vif.clk);
      if (address_fire) begin
        last_address_time = (edge_before + $realtime) / 2.0;
        break;
      end
      if (++waited > timeout_cycles) begin
        tb_error($sformatf("axi-lite read 0x%04x: no address ready", address));
        vif.arvalid = 1'b0;
        resp = 2'b11;
        data = '0;
        return;
      end
    end
    vif.arvalid = 1'b0;
    vif.rready = 1'b1;
    waited = 0;
    forever begin
      bit data_fire;
      #1;
      data_fire = vif.rvalid;
      data = vif.rdata;
      resp = vif.rresp;
      @(negedge vif.clk);
      if (data_fire) break;
      if (++waited > timeout_cycles) begin
        tb_error($sformatf("axi-lite read 0x%04x: no data", address));
        resp = 2'b11;
        break;
      end
    end
    vif.rready = 1'b0;
  endtask

  task read(bit [15:0] address, output bit [31:0] data);
    bit [1:0] resp;
    read_resp(address, data, resp);
    if (resp != 2'b00) tb_error($sformatf("axi-lite read 0x%04x: response %0d", address, resp));
  endtask
endclass

class hg_axis_driver;
  virtual hg_axis_if vif;
  virtual hg_tb_ctrl_if ctrl;
  hg_frame           pending      [$];
  hg_frame_sink      sink;
  int unsigned       idle_percent;
  int unsigned       frames_sent;
  bit                busy;

  // the first beat of a waiting frame follows the last beat of the one before
  bit                back_to_back;
  bit                chained;

  function new(virtual hg_axis_if bus);
    vif = bus;
  endfunction

  function void send(hg_frame frame);
    pending.push_back(frame);
  endfunction

  task run();
    vif.tvalid = 1'b0;
    vif.tlast  = 1'b0;
    vif.tkeep  = '0;
    vif.tdata  = '0;
    vif.tuser  = '0;
    forever begin
      hg_frame frame;
      int unsigned beats;
      int unsigned next_byte;
      // poll every few cycles while idle, the frame loop below runs every cycle
      if (!chained) @(negedge vif.clk);
      chained = 1'b0;
      if (pending.size() == 0) begin
        repeat (3) @(negedge vif.clk);
        continue;
      end
      frame = pending.pop_front();
      busy  = 1'b1;

      // tvalid from this falling edge puts the first beat into the aimed cycle
      if (frame.host_aim >= 0) while (ctrl.core_cycles < frame.host_aim) @(negedge vif.clk);
      beats = frame.host_keep.size() > 0 ? frame.host_keep.size() : (frame.data.size() + 7) / 8;
      next_byte = 0;
      for (int unsigned beat = 0; beat < beats; beat++) begin
        while (idle_percent != 0 && $urandom_range(
            99
        ) < idle_percent) begin
          vif.tvalid = 1'b0;
          @(negedge vif.clk);
        end
        if (frame.host_keep.size() > 0) begin
          vif.tkeep = frame.host_keep[beat];
          for (int lane = 0; lane < 8; lane++) begin
            if (frame.host_keep[beat][lane] && next_byte < frame.data.size())
              vif.tdata[8*lane+:8] = frame.data[next_byte++];
            else vif.tdata[8*lane+:8] = 8'h00;
          end
        end else begin
          for (int lane = 0; lane < 8; lane++) begin
            int unsigned index = beat * 8 + lane;
            vif.tkeep[lane] = index < frame.data.size();
            vif.tdata[8*lane+:8] = index < frame.data.size() ? frame.data[index] : 8'h00;
          end
        end
        vif.tlast  = beat == beats - 1;
        vif.tuser  = beat == beats - 1 ? {1'b0, frame.host_user[15:1], frame.host_bad}
                                       : {1'b0, frame.host_user};
        vif.tvalid = 1'b1;
        forever begin
          bit fire;
          #1;
          fire = vif.tready;
          if (fire && beat == 0) begin
            frame.start_time = $realtime;
            if (ctrl != null) frame.host_cycle = ctrl.core_cycles;
            if (sink != null) sink.ingress_started(frame, 8);
          end
          @(negedge vif.clk);
          if (fire) break;
        end
        if (beat == frame.host_pause_beat) begin
          vif.tvalid = 1'b0;
          #(frame.host_pause);
          @(negedge vif.clk);
        end
      end
      frames_sent++;
      if (back_to_back && pending.size() > 0 && pending[0].host_aim < 0) begin
        chained = 1'b1;
        continue;
      end
      vif.tvalid = 1'b0;
      vif.tlast  = 1'b0;
      busy = 1'b0;
    end
  endtask

  function bit idle();
    return pending.size() == 0 && !busy;
  endfunction
endclass

class hg_axis_monitor;
  virtual hg_axis_if vif;
  hg_frame_sink      sink;
  hg_frame           captured        [$];
  hg_pcap_writer     pcap;
  int unsigned       ready_percent        = 100;
  int unsigned       frames;
  int unsigned       protocol_errors;

  function new(virtual hg_axis_if bus);
    vif = bus;
  endfunction

  task run();
    hg_bytes_t        bytes;
    bit        [16:0] first_user;
    bit               in_frame;
    realtime          start_time;
    vif.tready = 1'b0;
    forever begin
      // valid never waits for ready, so it can be sampled at the falling edge
      if (!vif.tvalid) @(posedge vif.tvalid);
      @(negedge vif.clk);
      vif.tready = ready_percent >= 100 || $urandom_range(99) < ready_percent;
      if (vif.tvalid && vif.tready) begin
        bit gap = 1'b0;
        if (!in_frame) begin
          first_user = vif.tuser;
          start_time = $realtime;
          in_frame   = 1'b1;
        end else if (vif.tuser[15:0] != first_user[15:0]) begin
          protocol_errors++;
          tb_error("host output tuser changed inside a frame");
        end
        for (int lane = 0; lane < 8; lane++) begin
          if (vif.tkeep[lane]) begin
            if (gap) begin
              protocol_errors++;
              tb_error("host output tkeep not contiguous");
            end
            bytes.push_back(vif.tdata[8*lane+:8]);
          end else gap = 1'b1;
        end
        if (gap && !vif.tlast) begin
          protocol_errors++;
          tb_error("host output bytes missing edge_before tlast");
        end
        if (vif.tlast) begin
          hg_frame frame = new(bytes);
          frame.egress = 8;
          frame.ingress = int'(vif.tuser[15:12]);
          frame.stream = int'(vif.tuser[11:0]);
          frame.error_char = vif.tuser[16];
          frame.start_time = start_time;
          if (pcap != null) pcap.write(frame);
          if (sink != null) sink.egress_captured(frame);
          frames++;
          bytes.delete();
          in_frame = 1'b0;
        end
      end
    end
  endtask
endclass
