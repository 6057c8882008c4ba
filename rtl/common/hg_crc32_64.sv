module hg_crc32_64 (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        valid_i,
    input  logic        start_i,
    input  logic [63:0] data_i,
    input  logic [ 2:0] last_bytes_i,
    output logic [31:0] crc_o
);

  `include "hg_assert.svh"

  localparam int STATE_W = 32;
  localparam int INPUT_W = 96;
  localparam logic [31:0] POLYNOMIAL = 32'hEDB8_8320;
  localparam logic [31:0] INIT = 32'hFFFF_FFFF;

  // byte-serial reference, only evaluated at elaboration
  function automatic logic [31:0] crc_bytes(logic [31:0] state, logic [63:0] data, int bytes);
    for (int b = 0; b < bytes; b++) begin
      state = state ^ {24'd0, data[8*b+:8]};
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        state = state[0] ? ((state >> 1) ^ POLYNOMIAL) : (state >> 1);
      end
    end
    return state;
  endfunction

  // XOR masks over {data, state} for 1, 2, 4 and 8 bytes
  typedef logic [3:0][STATE_W-1:0][INPUT_W-1:0] mask_t;

  function automatic mask_t build_masks();
    mask_t masks;
    logic [31:0] response;
    logic [INPUT_W-1:0] unit;
    for (int step = 0; step < 4; step++) begin
      for (int k = 0; k < INPUT_W; k++) begin
        unit = '0;
        unit[k] = 1'b1;
        response = crc_bytes(unit[STATE_W-1:0], unit[INPUT_W-1:STATE_W], 1 << step);
        for (int i = 0; i < STATE_W; i++) begin
          masks[step][i][k] = response[i];
        end
      end
    end
    return masks;
  endfunction

  localparam mask_t MASKS = build_masks();

  function automatic logic [31:0] advance(int step, logic [31:0] state, logic [63:0] data);
    logic [INPUT_W-1:0] operand;
    logic [31:0] result;
    operand = {data, state};
    for (int i = 0; i < STATE_W; i++) begin
      result[i] = ^(operand & MASKS[step][i]);
    end
    return result;
  endfunction

  logic [STATE_W-1:0] state_q;
  logic [STATE_W-1:0] state_in;
  logic [STATE_W-1:0] full_next;
  logic [STATE_W-1:0] after_four;
  logic [STATE_W-1:0] after_two;
  logic [STATE_W-1:0] partial_next;
  logic [        3:0] count;
  logic [       15:0] pair;
  logic [        7:0] single;

  assign state_in   = start_i ? INIT : state_q;
  assign count      = {1'b0, last_bytes_i} + 4'd1;

  // a full word takes one tree; a shorter last word takes 4, 2 and 1 bytes
  // in series, which is less than half the area of one tree per length
  assign full_next  = advance(3, state_in, data_i);
  assign after_four = count[2] ? advance(2, state_in, {32'd0, data_i[31:0]}) : state_in;
  assign pair       = count[2] ? data_i[47:32] : data_i[15:0];
  assign after_two  = count[1] ? advance(1, after_four, {48'd0, pair}) : after_four;

  always_comb begin
    case (count[2:1])
      2'b00:   single = data_i[7:0];
      2'b01:   single = data_i[23:16];
      2'b10:   single = data_i[39:32];
      default: single = data_i[55:48];
    endcase
  end

  assign partial_next = count[0] ? advance(0, after_two, {56'd0, single}) : after_two;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= INIT;
    end else if (valid_i) begin
      state_q <= count[3] ? full_next : partial_next;
    end
  end

  assign crc_o = ~state_q;

  `HG_ASSERT(a_crc_inputs_known, clk_i, rst_ni, valid_i |-> !$isunknown({start_i, last_bytes_i}))

endmodule
