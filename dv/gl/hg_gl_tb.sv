`timescale 1ps / 1ps

module hg_gl_tb #(
    parameter integer MAC_PORTS = 2,
    parameter integer CELLS = 512,
    parameter integer STREAMS = 16,
    parameter integer BUCKETS = 8,
    parameter integer DISPATCH_ENTRIES = 16
);

  localparam integer CoreHigh = 869;
  localparam integer CoreLow = 870;
  localparam integer XgmiiHalf = 3200;
  localparam integer LaneDepth = 8192;
  localparam integer FrameDepth = 16;
  localparam integer ByteDepth = 4096;
  localparam integer FrameWaitCycles = 3000;
  localparam integer StrayWaitCycles = 500;
  localparam integer ReadyHoldCycles = 100;
  localparam integer MaxCycles = 8000;
  localparam integer MaxErrors = 20;

  // registers and table commands
  localparam [15:0] RegId = 16'h0000;
  localparam [15:0] RegStatus = 16'h0004;
  localparam [15:0] RegTblCommand = 16'h0800;
  localparam [15:0] RegTblStatus = 16'h0804;
  localparam [15:0] RegTblMacLo = 16'h0808;
  localparam [15:0] RegTblMacHi = 16'h080c;
  localparam [15:0] RegTblVid = 16'h0810;
  localparam [15:0] RegTblStream = 16'h0814;
  localparam [15:0] RegTblRecCtrl = 16'h0820;
  localparam [15:0] RegTblRecMaxLen = 16'h0824;
  localparam [31:0] IdValue = 32'h4847_5445;
  localparam [7:0] OpInsert = 8'd0;
  localparam [7:0] OpStreamWrite = 8'd3;

  localparam [8:0] LaneIdle = {1'b1, 8'h07};
  localparam [8:0] LaneStart = {1'b1, 8'hfb};
  localparam [8:0] LaneTerminate = {1'b1, 8'hfd};
  localparam [8:0] LaneError = {1'b1, 8'hfe};

  reg                    clk_core;
  reg                    clk_tx;
  reg  [  MAC_PORTS-1:0] clk_rx;
  reg                    rst_core_n;
  reg                    rst_tx_n;
  reg  [  MAC_PORTS-1:0] rst_rx_n;
  reg  [MAC_PORTS*64-1:0] xgmii_rxd;
  reg  [ MAC_PORTS*8-1:0] xgmii_rxc;
  wire [MAC_PORTS*64-1:0] xgmii_txd;
  wire [ MAC_PORTS*8-1:0] xgmii_txc;

  reg                    host_in_tvalid;
  wire                   host_in_tready;
  wire                   host_out_tvalid;
  wire [           63:0] host_out_tdata;
  wire [            7:0] host_out_tkeep;
  wire                   host_out_tlast;
  wire [           16:0] host_out_tuser;

  reg  [           15:0] awaddr;
  reg                    awvalid;
  wire                   awready;
  reg  [           31:0] wdata;
  reg                    wvalid;
  wire                   wready;
  wire [            1:0] bresp;
  wire                   bvalid;
  reg                    bready;
  reg  [           15:0] araddr;
  reg                    arvalid;
  wire                   arready;
  wire [           31:0] rdata;
  wire [            1:0] rresp;
  wire                   rvalid;
  reg                    rready;
  wire                   irq;

  integer                errors;
  integer                core_cycles;
  integer                progress_cycles;
  string                 test_name;

  // the netlist has its sizes built in
`ifdef HG_GL_NETLIST
  hg_top dut (
`else
  hg_top #(
      .MAC_PORTS       (MAC_PORTS),
      .CELLS           (CELLS),
      .STREAMS         (STREAMS),
      .BUCKETS         (BUCKETS),
      .DISPATCH_ENTRIES(DISPATCH_ENTRIES)
  ) dut (
`endif
      .clk_core_i       (clk_core),
      .rst_core_ni      (rst_core_n),
      .clk_tx_i         (clk_tx),
      .rst_tx_ni        (rst_tx_n),
      .clk_rx_i         (clk_rx),
      .rst_rx_ni        (rst_rx_n),
      .xgmii_rxd_i      (xgmii_rxd),
      .xgmii_rxc_i      (xgmii_rxc),
      .xgmii_txd_o      (xgmii_txd),
      .xgmii_txc_o      (xgmii_txc),
      .host_in_tvalid_i (host_in_tvalid),
      .host_in_tready_o (host_in_tready),
      .host_in_tdata_i  (64'd0),
      .host_in_tkeep_i  (8'd0),
      .host_in_tlast_i  (1'b0),
      .host_in_tuser_i  (16'd0),
      .host_out_tvalid_o(host_out_tvalid),
      .host_out_tready_i(1'b1),
      .host_out_tdata_o (host_out_tdata),
      .host_out_tkeep_o (host_out_tkeep),
      .host_out_tlast_o (host_out_tlast),
      .host_out_tuser_o (host_out_tuser),
      .s_axil_awaddr_i  (awaddr),
      .s_axil_awprot_i  (3'b000),
      .s_axil_awvalid_i (awvalid),
      .s_axil_awready_o (awready),
      .s_axil_wdata_i   (wdata),
      .s_axil_wstrb_i   (4'hf),
      .s_axil_wvalid_i  (wvalid),
      .s_axil_wready_o  (wready),
      .s_axil_bresp_o   (bresp),
      .s_axil_bvalid_o  (bvalid),
      .s_axil_bready_i  (bready),
      .s_axil_araddr_i  (araddr),
      .s_axil_arprot_i  (3'b000),
      .s_axil_arvalid_i (arvalid),
      .s_axil_arready_o (arready),
      .s_axil_rdata_o   (rdata),
      .s_axil_rresp_o   (rresp),
      .s_axil_rvalid_o  (rvalid),
      .s_axil_rready_i  (rready),
      .irq_o            (irq)
  );

  // clocks
  initial begin
    clk_core = 1'b0;
    forever begin
      #(CoreLow) clk_core = 1'b1;
      #(CoreHigh) clk_core = 1'b0;
    end
  end

  initial begin
    clk_tx = 1'b0;
    #(1234);
    forever #(XgmiiHalf) clk_tx = ~clk_tx;
  end

  genvar port;
  for (port = 0; port < MAC_PORTS; port = port + 1) begin : g_rx_clock
    initial begin
      clk_rx[port] = 1'b0;
      #(307 + 731 * port);
      forever #(XgmiiHalf) clk_rx[port] = ~clk_rx[port];
    end
  end

  always @(posedge clk_core) core_cycles <= core_cycles + 1;

  // Ethernet FCS, reflected, computed here rather than taken from the design
  function [31:0] crc_byte(input [31:0] crc, input [7:0] data);
    integer bit_index;
    reg [31:0] value;
    begin
      value = crc ^ {24'd0, data};
      for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
        value = value[0] ? (value >> 1) ^ 32'hedb8_8320 : value >> 1;
      end
      crc_byte = value;
    end
  endfunction

  // receive lanes waiting to go out on each port
  reg     [8:0] lanes       [0:MAC_PORTS*LaneDepth-1];
  integer       lane_head   [0:MAC_PORTS-1];
  integer       lane_tail   [0:MAC_PORTS-1];

  // frames expected on each transmit port, FCS included
  reg     [7:0] expect_bytes[0:MAC_PORTS*ByteDepth-1];
  integer       expect_len  [0:MAC_PORTS*FrameDepth-1];
  integer       expect_start[0:MAC_PORTS*FrameDepth-1];
  integer       expect_count[0:MAC_PORTS-1];
  integer       expect_fill [0:MAC_PORTS-1];
  integer       seen_count  [0:MAC_PORTS-1];

  task automatic push_lane(input integer target, input [8:0] value);
    begin
      lanes[target*LaneDepth+lane_tail[target]] = value;
      lane_tail[target] = lane_tail[target] + 1;
    end
  endtask

  // A frame of length bytes before the FCS goes to the lanes of source, and
  // to the expected list of destination unless destination is negative.
  task automatic send_frame(input integer source, input integer destination,
                            input [47:0] mac, input integer length, input integer seed);
    reg     [7:0] frame_byte;
    reg    [31:0] crc;
    integer       index;
    integer       slot;
    begin
      while (lane_tail[source] % 8 != 0) push_lane(source, LaneIdle);
      push_lane(source, LaneStart);
      for (index = 0; index < 6; index = index + 1) push_lane(source, {1'b0, 8'h55});
      push_lane(source, {1'b0, 8'hd5});
      if (destination >= 0) begin
        slot = destination * FrameDepth + expect_count[destination];
        expect_start[slot] = expect_fill[destination];
        expect_len[slot] = length + 4;
        expect_count[destination] = expect_count[destination] + 1;
      end
      crc = 32'hffff_ffff;
      for (index = 0; index < length + 4; index = index + 1) begin
        if (index < 6) frame_byte = mac[8*index+:8];
        else if (index < 11) frame_byte = index == 6 ? 8'h02 : (index == 10 ? 8'h10 : 8'h00);
        else if (index == 11) frame_byte = source[7:0];
        else if (index == 12) frame_byte = 8'h88;
        else if (index == 13) frame_byte = 8'hb6;
        else if (index < length) frame_byte = (index * 7 + seed) & 8'hff;
        else frame_byte = ~crc[8*(index-length)+:8];
        if (index < length) crc = crc_byte(crc, frame_byte);
        push_lane(source, {1'b0, frame_byte});
        if (destination >= 0) begin
          expect_bytes[destination*ByteDepth+expect_fill[destination]] = frame_byte;
          expect_fill[destination] = expect_fill[destination] + 1;
        end
      end
      push_lane(source, LaneTerminate);
      for (index = 0; index < 12; index = index + 1) push_lane(source, LaneIdle);
    end
  endtask

  // receive drivers, one word per receive clock
  for (port = 0; port < MAC_PORTS; port = port + 1) begin : g_driver
    integer lane;
    always @(negedge clk_rx[port]) begin
      for (lane = 0; lane < 8; lane = lane + 1) begin
        if (lane_head[port] < lane_tail[port]) begin
          {xgmii_rxc[8*port+lane], xgmii_rxd[64*port+8*lane+:8]} =
              lanes[port*LaneDepth+lane_head[port]];
          lane_head[port] = lane_head[port] + 1;
        end else begin
          {xgmii_rxc[8*port+lane], xgmii_rxd[64*port+8*lane+:8]} = LaneIdle;
        end
      end
    end
  end

  // Transmit monitors take the bytes after a start character up to the
  // terminate. The transmitter sends /E/ until it runs after a reset.
  for (port = 0; port < MAC_PORTS; port = port + 1) begin : g_monitor
    reg     [7:0] got       [0:ByteDepth-1];
    integer       got_len;
    reg           in_frame;
    integer       lane;
    integer       index;
    integer       slot;
    integer       wrong;
    reg     [8:0] value;

    initial begin
      in_frame = 1'b0;
      got_len  = 0;
    end

    always @(negedge clk_tx) begin
      if (rst_tx_n) begin
        for (lane = 0; lane < 8; lane = lane + 1) begin
          value = {xgmii_txc[8*port+lane], xgmii_txd[64*port+8*lane+:8]};
          if (!in_frame) begin
            if (value == LaneStart) begin
              in_frame = 1'b1;
              got_len  = 0;
            end else if (value !== LaneIdle && value !== LaneError) begin
              $display("ERROR port %0d: lane %0d reads %03x between frames", port, lane, value);
              errors = errors + 1;
            end
          end else if (value == LaneTerminate) begin
            in_frame = 1'b0;
            slot = port * FrameDepth + seen_count[port];
            wrong = 0;
            if (seen_count[port] >= expect_count[port]) begin
              $display("ERROR port %0d: unexpected frame of %0d bytes", port, got_len - 7);
              wrong = 1;
            end else if (got_len - 7 != expect_len[slot]) begin
              $display("ERROR port %0d: frame %0d has %0d bytes, expected %0d", port,
                       seen_count[port], got_len - 7, expect_len[slot]);
              wrong = 1;
            end else begin
              for (index = 0; index < 7; index = index + 1) begin
                if (got[index] !== (index == 6 ? 8'hd5 : 8'h55)) wrong = 1;
              end
              for (index = 0; index < expect_len[slot]; index = index + 1) begin
                if (got[index+7] !== expect_bytes[port*ByteDepth+expect_start[slot]+index])
                  wrong = 1;
              end
              if (wrong) $display("ERROR port %0d: frame %0d differs", port, seen_count[port]);
            end
            if (wrong) errors = errors + 1;
            else $display("port %0d: frame %0d of %0d bytes matches", port, seen_count[port],
                          got_len - 7);
            seen_count[port] = seen_count[port] + 1;
          end else if (value[8] || got_len >= ByteDepth) begin
            $display("ERROR port %0d: control character %02x inside a frame", port, value[7:0]);
            errors   = errors + 1;
            in_frame = 1'b0;
          end else begin
            got[got_len] = value[7:0];
            got_len = got_len + 1;
          end
        end
      end
    end
  end

  // no traffic here goes to the host
  always @(negedge clk_core) begin
    if (rst_core_n && host_out_tvalid === 1'b1) begin
      $display("ERROR host output valid with no frame for the host");
      errors = errors + 1;
    end
  end

  // Control outputs must be known from the release of reset onwards. The
  // receive resets are released with the transmit reset.
  always @(negedge clk_core) begin
    if (rst_core_n && ^{host_in_tready, host_out_tvalid, awready, wready, bvalid, bresp,
                        arready, rvalid, rresp, irq} === 1'bx) begin
      $display("ERROR unknown control output at core cycle %0d: ready %b%b%b%b valid %b%b%b",
               core_cycles, host_in_tready, awready, wready, arready, host_out_tvalid, bvalid,
               rvalid);
      $display("  bresp %b rresp %b irq %b", bresp, rresp, irq);
      errors = errors + 1;
    end
  end

  always @(negedge clk_tx) begin
    if (rst_tx_n && ^xgmii_txc === 1'bx) begin
      $display("ERROR unknown XGMII transmit control lanes %b at core cycle %0d", xgmii_txc,
               core_cycles);
      errors = errors + 1;
    end
  end

  task automatic finish_test;
    begin
      if (errors == 0) $display("TEST %s PASS", test_name);
      else $display("TEST %s FAIL: %0d errors", test_name, errors);
      $fflush;
      $finish;
    end
  endtask

  // The run is bounded in core cycles and shows its progress, because a
  // netlist runs only a few core cycles a second in Icarus.
  always @(negedge clk_core) begin
    if (core_cycles % progress_cycles == 0) begin
      $display("core cycle %0d at %0t", core_cycles, $time);
      $fflush;
    end
    if (core_cycles >= MaxCycles) begin
      $display("ERROR no result after %0d core cycles", core_cycles);
      errors = errors + 1;
      finish_test();
    end
    if (errors > MaxErrors) begin
      $display("ERROR more than %0d errors, stopped at core cycle %0d", MaxErrors, core_cycles);
      finish_test();
    end
  end

  // axi4-lite, one request at a time, handshakes sampled before each edge
  task automatic axil_write(input [15:0] address, input [31:0] data);
    reg     aw_done;
    reg     w_done;
    reg     aw_fire;
    reg     w_fire;
    reg     b_fire;
    integer waited;
    begin
      @(negedge clk_core);
      awaddr  = address;
      wdata   = data;
      awvalid = 1'b1;
      wvalid  = 1'b1;
      bready  = 1'b1;
      aw_done = 1'b0;
      w_done  = 1'b0;
      b_fire  = 1'b0;
      waited  = 0;
      while (!b_fire) begin
        #1;
        aw_fire = awvalid && awready === 1'b1;
        w_fire  = wvalid && wready === 1'b1;
        b_fire  = aw_done && w_done && bvalid === 1'b1;
        if (b_fire && bresp !== 2'b00) begin
          $display("ERROR write 0x%04x: response %b", address, bresp);
          errors = errors + 1;
        end
        @(negedge clk_core);
        if (aw_fire) begin
          aw_done = 1'b1;
          awvalid = 1'b0;
        end
        if (w_fire) begin
          w_done = 1'b1;
          wvalid = 1'b0;
        end
        waited = waited + 1;
        if (waited > 1000) begin
          $display("ERROR write 0x%04x: no response", address);
          errors = errors + 1;
          finish_test();
        end
      end
      bready = 1'b0;
    end
  endtask

  task automatic axil_read(input [15:0] address, output [31:0] data);
    reg     ar_done;
    reg     ar_fire;
    reg     r_fire;
    integer waited;
    begin
      @(negedge clk_core);
      araddr  = address;
      arvalid = 1'b1;
      rready  = 1'b1;
      ar_done = 1'b0;
      r_fire  = 1'b0;
      waited  = 0;
      while (!r_fire) begin
        #1;
        ar_fire = arvalid && arready === 1'b1;
        r_fire  = ar_done && rvalid === 1'b1;
        if (r_fire) begin
          data = rdata;
          if (rresp !== 2'b00) begin
            $display("ERROR read 0x%04x: response %b", address, rresp);
            errors = errors + 1;
          end
        end
        @(negedge clk_core);
        if (ar_fire) begin
          ar_done = 1'b1;
          arvalid = 1'b0;
        end
        waited = waited + 1;
        if (waited > 1000) begin
          $display("ERROR read 0x%04x: no response", address);
          errors = errors + 1;
          finish_test();
        end
      end
      rready = 1'b0;
    end
  endtask

  task automatic table_command(input [7:0] op);
    reg     [31:0] status;
    integer        polls;
    begin
      axil_write(RegTblCommand, {24'd0, op});
      status = 32'd1;
      polls  = 0;
      while (status[0] !== 1'b0 && polls < 1000) begin
        axil_read(RegTblStatus, status);
        polls = polls + 1;
      end
      if (status[0] !== 1'b0 || status[6:4] !== 3'd0) begin
        $display("ERROR table command %0d: status 0x%08x", op, status);
        errors = errors + 1;
      end
    end
  endtask

  // a best-effort stream of class 0 keyed on mac and VLAN 1
  task automatic add_stream(input [47:0] mac, input integer stream, input [8:0] mask);
    begin
      axil_write(RegTblStream, stream);
      axil_write(RegTblRecCtrl, {7'd0, mask, 15'd0, 1'b1});
      axil_write(RegTblRecMaxLen, 32'd9216);
      table_command(OpStreamWrite);
      axil_write(RegTblMacLo, mac[31:0]);
      axil_write(RegTblMacHi, {16'd0, mac[47:32]});
      axil_write(RegTblVid, 32'd1);
      axil_write(RegTblStream, stream);
      table_command(OpInsert);
    end
  endtask

  localparam [47:0] MacToPort1 = 48'h01_00_00_00_00_02;
  localparam [47:0] MacToPort0 = 48'h02_00_00_00_00_02;
  localparam [47:0] MacUnknown = 48'h03_00_00_00_00_02;

  integer    index;
  integer    waited;
  integer    total_expected;
  integer    total_seen;
  integer    ready_cycle;
  reg [31:0] value;

  initial begin
    errors         = 0;
    core_cycles    = 0;
    test_name      = $test$plusargs("reset_only") ? "gl_reset" : "gl_forwarding";
    if (!$value$plusargs("progress=%d", progress_cycles)) progress_cycles = 250;
    $timeformat(-9, 1, " ns", 0);
    awaddr         = 16'd0;
    awvalid        = 1'b0;
    wdata          = 32'd0;
    wvalid         = 1'b0;
    bready         = 1'b0;
    araddr         = 16'd0;
    arvalid        = 1'b0;
    rready         = 1'b0;
    host_in_tvalid = 1'b0;
    xgmii_rxd      = {MAC_PORTS * 8{8'h07}};
    xgmii_rxc      = {MAC_PORTS * 8{1'b1}};
    for (index = 0; index < MAC_PORTS; index = index + 1) begin
      lane_head[index]    = 0;
      lane_tail[index]    = 0;
      expect_count[index] = 0;
      expect_fill[index]  = 0;
      seen_count[index]   = 0;
    end

    // every reset asserted from the start, released together
    rst_core_n = 1'b0;
    rst_tx_n   = 1'b0;
    rst_rx_n   = {MAC_PORTS{1'b0}};
    #(40000);
    rst_core_n = 1'b1;
    rst_tx_n   = 1'b1;
    rst_rx_n   = {MAC_PORTS{1'b1}};

    // ready once every table is cleared
    value  = 32'd0;
    waited = 0;
    while (value[0] !== 1'b1 && waited < 400) begin
      axil_read(RegStatus, value);
      waited = waited + 1;
    end
    if (value[0] !== 1'b1) begin
      $display("ERROR STATUS 0x%08x without READY", value);
      errors = errors + 1;
      finish_test();
    end
    ready_cycle = core_cycles;
    $display("ready at core cycle %0d", ready_cycle);
    axil_read(RegId, value);
    if (value !== IdValue) begin
      $display("ERROR ID reads 0x%08x", value);
      errors = errors + 1;
    end

    // the reset check ends here, with the outputs watched a while longer
    if (test_name == "gl_reset") begin
      repeat (ReadyHoldCycles) @(negedge clk_core);
      $display("RESULTS ready at core cycle %0d, control outputs known to core cycle %0d",
               ready_cycle, core_cycles);
      finish_test();
    end

    add_stream(MacToPort1, 1, 9'h002);
    add_stream(MacToPort0, 2, 9'h001);
    $display("streams written at core cycle %0d", core_cycles);

    send_frame(0, 1, MacToPort1, 60, 1);
    send_frame(0, -1, MacUnknown, 80, 2);
    send_frame(0, 1, MacToPort1, 124, 3);
    send_frame(1, 0, MacToPort0, 60, 4);
    send_frame(0, 1, MacToPort1, 300, 5);
    send_frame(1, 0, MacToPort0, 200, 6);

    // wait for every expected frame, then a while longer for strays
    total_expected = 0;
    for (index = 0; index < MAC_PORTS; index = index + 1)
      total_expected = total_expected + expect_count[index];
    total_seen = 0;
    waited = 0;
    while (total_seen < total_expected && waited < FrameWaitCycles) begin
      @(negedge clk_core);
      waited = waited + 1;
      total_seen = 0;
      for (index = 0; index < MAC_PORTS; index = index + 1)
        total_seen = total_seen + seen_count[index];
    end
    repeat (StrayWaitCycles) @(negedge clk_core);
    total_seen = 0;
    for (index = 0; index < MAC_PORTS; index = index + 1)
      total_seen = total_seen + seen_count[index];
    if (total_seen != total_expected) begin
      $display("ERROR %0d of %0d frames seen", total_seen, total_expected);
      errors = errors + 1;
    end

    $display("RESULTS frames sent 6, expected %0d, seen %0d, core cycles %0d", total_expected,
             total_seen, core_cycles);
    finish_test();
  end

endmodule
