typedef byte unsigned hg_bytes_t[$];

int unsigned error_count;
string first_error;

function automatic void tb_error(string message);
  error_count++;
  if (error_count == 1) first_error = message;
  if (error_count <= 20) $display("[%0t] ERROR %s", $realtime, message);
endfunction

function automatic void tb_info(string message);
  $display("[%0t] %s", $realtime, message);
endfunction

function automatic realtime core_period_from_plusargs();
  real ppm;
  if (!$value$plusargs("CORE_PPM=%f", ppm)) ppm = 0.0;
  return 1.0e6 / 575.0 * (1.0 + ppm * 1.0e-6);
endfunction

// ethernet crc, reflected polynomial
bit [31:0] crc_table[256];
bit crc_table_ready;

function automatic bit [31:0] crc32(const ref hg_bytes_t data, input int unsigned count);
  bit [31:0] crc;
  if (!crc_table_ready) begin
    for (int n = 0; n < 256; n++) begin
      bit [31:0] value = n;
      for (int k = 0; k < 8; k++) value = value[0] ? (value >> 1) ^ 32'hEDB88320 : value >> 1;
      crc_table[n] = value;
    end
    crc_table_ready = 1'b1;
  end
  crc = '1;
  for (int unsigned i = 0; i < count; i++) crc = (crc >> 8) ^ crc_table[(crc[7:0]^data[i])];
  return ~crc;
endfunction

function automatic string hex_bytes(const ref hg_bytes_t data, input int unsigned count);
  string text = "";
  for (int unsigned i = 0; i < count && i < data.size(); i++)
  text = {text, $sformatf("%02x", data[i])};
  return text;
endfunction

class hg_frame;
  hg_bytes_t          data;
  int unsigned        id;
  int                 ingress        = -1;
  int                 egress         = -1;
  int                 stream         = -1;

  // receive side (egress capture)
  realtime            start_time;
  int                 start_lane;
  bit                 error_char;
  bit          [ 7:0] end_char;
  bit                 fcs_ok         = 1'b1;
  bit                 framing_error;

  // injected faults and wire options
  bit                 bad_fcs;
  int                 code_error_at  = -1;
  bit                 host_bad;
  bit                 bad_preamble;
  bit                 bad_sfd;
  bit          [ 7:0] code_char      = 8'hfe;
  bit                 before_ready;
  bit          [15:0] allow_extra;
  int                 force_lane     = -1;
  realtime            not_before;

  // bytes from the terminate of the frame ahead to this start, rounded up to lane 0 or 4
  int                 gap_bytes      = -1;

  // bytes between the SFD and the terminate, FCS included, when cut short
  int                 wire_length    = -1;

  // host input beats with their own tkeep, filled from data in order
  bit          [ 7:0] host_keep      [$];

  // host input held without tvalid after this beat, for host_pause
  int                 host_pause_beat = -1;
  realtime            host_pause;

  // tuser bits that the switch ignores, driven on every beat, bit 0 only before the last
  bit          [15:0] host_user;

  // host input: the core cycle aimed at for the first beat, and the one that took it
  longint             host_aim       = -1;
  longint             host_cycle     = -1;

  // a frame whose start character takes the place of byte code_error_at, with no gap
  hg_frame            restart;

  // the receiver must ignore every byte of this frame
  bit                 unseen;

  function new(const ref hg_bytes_t bytes);
    data = bytes;
  endfunction

  function int unsigned length();
    return data.size();
  endfunction

  // called by the link model when the frame's start time is fixed, before its bytes
  // and FCS are put on the wire
  virtual function void prepare_wire(realtime start);
  endfunction

  function bit same_bytes_as(const ref hg_bytes_t bytes);
    if (bytes.size() != data.size()) return 1'b0;
    foreach (data[i]) if (data[i] != bytes[i]) return 1'b0;
    return 1'b1;
  endfunction

  function string describe();
    return
        $sformatf("frame %0d len %0d in %0d [%s..]", id, data.size(), ingress, hex_bytes(data, 24));
  endfunction
endclass

// classic pcap, microsecond stamps, linktype ethernet
class hg_pcap_writer;
  int    fd;
  string path;
  int    count;

  function new(string file_path);
    path = file_path;
    fd   = $fopen(path, "wb");
    if (fd == 0) tb_error($sformatf("cannot open %s", path));
    else begin
      put32(32'ha1b2c3d4);
      put32(32'h00040002);
      put32(0);
      put32(0);
      put32(65535);
      put32(1);
    end
  endfunction

  function void put32(bit [31:0] value);
    for (int i = 0; i < 4; i++) $fwrite(fd, "%c", value[8*i+:8]);
  endfunction

  function void write(hg_frame frame);
    longint unsigned usec;
    if (fd == 0) return;
    usec = longint'(frame.start_time / 1.0e6);
    put32(32'(usec / 1000000));
    put32(32'(usec % 1000000));
    put32(frame.data.size());
    put32(frame.data.size());
    foreach (frame.data[i]) $fwrite(fd, "%c", frame.data[i]);
    count++;
  endfunction

  function void close();
    if (fd != 0) $fclose(fd);
    fd = 0;
  endfunction
endclass

class hg_pcap_reader;
  static function bit [31:0] get32(int fd, bit swap);
    bit [31:0] value;
    for (int i = 0; i < 4; i++) begin
      int ch = $fgetc(fd);
      if (ch < 0) return '1;
      if (swap) value[8*(3-i)+:8] = 8'(ch);
      else value[8*i+:8] = 8'(ch);
    end
    return value;
  endfunction

  static function int read(string path, ref hg_frame frames[$]);
    int fd = $fopen(path, "rb");
    bit [31:0] magic;
    bit swap;
    if (fd == 0) begin
      tb_error($sformatf("cannot open %s", path));
      return 0;
    end
    magic = get32(fd, 1'b0);
    if (magic == 32'ha1b2c3d4) swap = 1'b0;
    else if (magic == 32'hd4c3b2a1) swap = 1'b1;
    else begin
      tb_error($sformatf("%s is not a classic pcap file", path));
      $fclose(fd);
      return 0;
    end
    for (int i = 0; i < 5; i++) void'(get32(fd, swap));
    forever begin
      bit [31:0] captured;
      hg_bytes_t bytes;
      hg_frame frame;
      if ($feof(fd)) break;
      void'(get32(fd, swap));
      if ($feof(fd)) break;
      void'(get32(fd, swap));
      captured = get32(fd, swap);
      void'(get32(fd, swap));
      if (captured > 65535) break;
      for (int unsigned i = 0; i < captured; i++) begin
        int ch = $fgetc(fd);
        bytes.push_back(8'(ch));
      end
      frame = new(bytes);
      frame.id = frames.size();
      frames.push_back(frame);
    end
    $fclose(fd);
    return frames.size();
  endfunction
endclass

// receives frames from the link and host models as they start and as they are captured
virtual class hg_frame_sink;
  pure virtual function void ingress_started(hg_frame frame, int port);
  pure virtual function void egress_captured(hg_frame frame);
endclass
