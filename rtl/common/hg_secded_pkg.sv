package hg_secded_pkg;

  // extended Hamming code: data bit k sits at the k-th position of the
  // Hamming word that is not a power of two, check bit i covers positions
  // with bit i set, and the top bit is overall parity

  localparam int unsigned MAX_DATA_W = 128;

  typedef logic [MAX_DATA_W-1:0][7:0] position_t;

  function automatic int unsigned check_bits(int unsigned data_w);
    int unsigned bits;
    bits = 1;
    while ((1 << bits) < data_w + bits + 1) begin
      bits++;
    end
    return bits;
  endfunction

  function automatic position_t positions(int unsigned data_w);
    position_t result;
    int unsigned position;
    result = '0;
    position = 1;
    for (int unsigned bit_index = 0; bit_index < data_w; bit_index++) begin
      position++;
      while ((position & (position - 1)) == 0) begin
        position++;
      end
      result[bit_index] = 8'(position);
    end
    return result;
  endfunction

endpackage
