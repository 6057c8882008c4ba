module hg_secded_enc #(
  parameter int unsigned DATA_W = 64,
  localparam int unsigned CHECK_W = hg_secded_pkg::check_bits(DATA_W),
  localparam int unsigned CODE_W = DATA_W + CHECK_W + 1
) (
  input  logic [DATA_W-1:0] data_i,
  output logic [CODE_W-1:0] code_o
);

  localparam hg_secded_pkg::position_t POSITION = hg_secded_pkg::positions(DATA_W);

  logic [CHECK_W-1:0] check;

  always_comb begin
    check = '0;
    for (int bit_index = 0; bit_index < DATA_W; bit_index++) begin
      for (int check_index = 0; check_index < CHECK_W; check_index++) begin
        if (POSITION[bit_index][check_index]) begin
          check[check_index] ^= data_i[bit_index];
        end
      end
    end
  end

  assign code_o = {^{check, data_i}, check, data_i};

endmodule
