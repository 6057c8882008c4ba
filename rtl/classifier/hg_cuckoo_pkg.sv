package hg_cuckoo_pkg;

  import hg_pkg::*;

  localparam int unsigned HG_KEY_W = 60;
  localparam int unsigned HG_HASH_W = 16;

  // CRC-16/T10-DIF for way 0, CRC-16/CCITT for way 1
  localparam logic [HG_HASH_W-1:0] HG_HASH_POLY_WAY0 = 16'h8BB7;
  localparam logic [HG_HASH_W-1:0] HG_HASH_POLY_WAY1 = 16'h1021;

  typedef struct packed {
    hg_mac_addr_t mac;
    hg_vid_t      vid;
  } hg_cuckoo_key_t;

  typedef struct packed {
    logic           valid;
    hg_cuckoo_key_t key;
    hg_stream_t     stream;
  } hg_cuckoo_entry_t;

  localparam int unsigned HG_ENTRY_W = $bits(hg_cuckoo_entry_t);

  // bucket index of a key is the low bits of this value
  function automatic logic [HG_HASH_W-1:0] hg_cuckoo_hash(logic way, hg_cuckoo_key_t key);
    logic [HG_HASH_W-1:0] poly;
    logic [HG_HASH_W-1:0] crc;
    logic [HG_KEY_W-1:0] bits;
    logic feedback;
    poly = way ? HG_HASH_POLY_WAY1 : HG_HASH_POLY_WAY0;
    bits = key;
    crc  = '0;
    for (int index = HG_KEY_W - 1; index >= 0; index--) begin
      feedback = crc[HG_HASH_W-1] ^ bits[index];
      crc = {crc[HG_HASH_W-2:0], 1'b0} ^ (feedback ? poly : '0);
    end
    return crc;
  endfunction

endpackage
