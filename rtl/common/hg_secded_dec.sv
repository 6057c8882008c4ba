module hg_secded_dec #(
  parameter int unsigned DATA_W = 64,
  localparam int unsigned CHECK_W = hg_secded_pkg::check_bits(DATA_W),
  localparam int unsigned CODE_W = DATA_W + CHECK_W + 1
) (
  input  logic               clk_i,
  input  logic               rst_ni,
  input  logic               valid_i,
  input  logic [CODE_W-1:0]  code_i,
  output logic               valid_o,
  output logic [DATA_W-1:0]  data_o,
  output logic [CHECK_W:0]   syndrome_o,
  output logic               corrected_o,
  output logic               uncorrectable_o
);

  localparam hg_secded_pkg::position_t POSITION = hg_secded_pkg::positions(DATA_W);

  logic [DATA_W-1:0]  data;
  logic [CHECK_W-1:0] check;
  logic [CHECK_W-1:0] syndrome_d;
  logic               parity_error_d;

  assign data   = code_i[DATA_W-1:0];
  assign check  = code_i[DATA_W+:CHECK_W];

  // syndrome
  always_comb begin
    syndrome_d = check;
    for (int bit_index = 0; bit_index < DATA_W; bit_index++) begin
      for (int check_index = 0; check_index < CHECK_W; check_index++) begin
        if (POSITION[bit_index][check_index]) begin
          syndrome_d[check_index] ^= data[bit_index];
        end
      end
    end
    parity_error_d = ^code_i;
  end

  // the syndrome is registered before correction to keep the xor trees and
  // the flip decode in separate cycles
  logic               valid_q;
  logic [DATA_W-1:0]  data_q;
  logic [CHECK_W-1:0] syndrome_q;
  logic               parity_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    data_q         <= data;
    syndrome_q     <= syndrome_d;
    parity_error_q <= parity_error_d;
  end

  // correction
  always_comb begin
    data_o = data_q;
    for (int bit_index = 0; bit_index < DATA_W; bit_index++) begin
      if (parity_error_q && syndrome_q == CHECK_W'(POSITION[bit_index])) begin
        data_o[bit_index] = ~data_q[bit_index];
      end
    end
  end

  assign valid_o         = valid_q;
  assign syndrome_o      = {parity_error_q, syndrome_q};
  assign corrected_o     = valid_q && parity_error_q;
  assign uncorrectable_o = valid_q && !parity_error_q && (syndrome_q != '0);

endmodule
