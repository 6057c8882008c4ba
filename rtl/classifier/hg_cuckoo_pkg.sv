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

  typedef logic [HG_HASH_W-1:0][HG_KEY_W-1:0] hg_hash_matrix_t;

  // serial form, evaluated only at elaboration
  function automatic logic [HG_HASH_W-1:0] hg_cuckoo_crc(logic [HG_HASH_W-1:0] poly,
                                                         logic [HG_KEY_W-1:0] bits);
    logic [HG_HASH_W-1:0] crc;
    logic feedback;
    crc = '0;
    for (int index = HG_KEY_W - 1; index >= 0; index--) begin
      feedback = crc[HG_HASH_W-1] ^ bits[index];
      crc = {crc[HG_HASH_W-2:0], 1'b0} ^ (feedback ? poly : '0);
    end
    return crc;
  endfunction

  // The CRC starts from zero and has no final XOR, so it is linear in the key. Each hash bit is
  // then the parity of the key bits in one row of this matrix, which maps onto a balanced XOR
  // tree where the serial form would leave a chain of 60 steps.
  function automatic hg_hash_matrix_t hg_cuckoo_matrix(logic [HG_HASH_W-1:0] poly);
    hg_hash_matrix_t matrix;
    logic [HG_HASH_W-1:0] column;
    logic [HG_KEY_W-1:0] unit;
    for (int unsigned bit_index = 0; bit_index < HG_KEY_W; bit_index++) begin
      unit            = '0;
      unit[bit_index] = 1'b1;
      column          = hg_cuckoo_crc(poly, unit);
      for (int unsigned row = 0; row < HG_HASH_W; row++) begin
        matrix[row][bit_index] = column[row];
      end
    end
    return matrix;
  endfunction

  localparam hg_hash_matrix_t HG_HASH_MATRIX_WAY0 = hg_cuckoo_matrix(HG_HASH_POLY_WAY0);
  localparam hg_hash_matrix_t HG_HASH_MATRIX_WAY1 = hg_cuckoo_matrix(HG_HASH_POLY_WAY1);

  function automatic logic [HG_HASH_W-1:0] hg_cuckoo_parity(hg_hash_matrix_t matrix,
                                                            hg_cuckoo_key_t key);
    logic [HG_HASH_W-1:0] hash;
    logic [ HG_KEY_W-1:0] bits;
    bits = key;
    for (int unsigned row = 0; row < HG_HASH_W; row++) begin
      hash[row] = ^(matrix[row] & bits);
    end
    return hash;
  endfunction

  // bucket index of a key is the low bits of these values
  function automatic logic [HG_HASH_W-1:0] hg_cuckoo_hash0(hg_cuckoo_key_t key);
    return hg_cuckoo_parity(HG_HASH_MATRIX_WAY0, key);
  endfunction

  function automatic logic [HG_HASH_W-1:0] hg_cuckoo_hash1(hg_cuckoo_key_t key);
    return hg_cuckoo_parity(HG_HASH_MATRIX_WAY1, key);
  endfunction

  // both hashes are formed before the select, so a variable way costs one mux level
  function automatic logic [HG_HASH_W-1:0] hg_cuckoo_hash(logic way, hg_cuckoo_key_t key);
    logic [HG_HASH_W-1:0] hash0;
    logic [HG_HASH_W-1:0] hash1;
    hash0 = hg_cuckoo_hash0(key);
    hash1 = hg_cuckoo_hash1(key);
    return way ? hash1 : hash0;
  endfunction

endpackage
