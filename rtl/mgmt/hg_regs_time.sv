module hg_regs_time
  import hg_pkg::*;
(
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic        write_i,
    input  logic [11:2] write_addr_i,
    input  logic [31:0] write_data_i,
    input  logic [ 3:0] write_strb_i,
    output logic        write_hit_o,
    output logic        write_error_o,
    input  logic        read_i,
    input  logic [11:2] read_addr_i,
    output logic        read_hit_o,
    output logic [31:0] read_data_o,

    // cycle_len_ns only echoes CYCLE_LEN, which reads back from its own register
    /* verilator lint_off UNUSEDSIGNAL */
    input  hg_timebus_t         timebus_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output hg_cycle_ns_t        cycle_len_o,
    output logic         [63:0] increment_o,
    output logic                time_set_valid_o,
    output hg_ns_t              time_set_ns_o
);

  `include "hg_assert.svh"

  localparam hg_cycle_ns_t CYCLE_LEN_RESET = 30'd1_000_000;

  typedef enum logic [3:0] {
    REG_NONE,
    REG_CYCLE_LEN,
    REG_INCREMENT_FRAC,
    REG_INCREMENT_NS,
    REG_TIME_SET_LO,
    REG_TIME_SET_HI,
    REG_TIME_NS_LO,
    REG_TIME_NS_HI,
    REG_TIME_FRAC,
    REG_TIME_CYCLE_NUM,
    REG_TIME_CYCLE_NS,
    REG_TIME_CONT_LO,
    REG_TIME_CONT_HI
  } reg_e;

  function automatic reg_e decode(logic [11:2] address);
    unique case (address)
      10'h008: return REG_CYCLE_LEN;
      10'h009: return REG_INCREMENT_FRAC;
      10'h00A: return REG_INCREMENT_NS;
      10'h00C: return REG_TIME_SET_LO;
      10'h00D: return REG_TIME_SET_HI;
      10'h010: return REG_TIME_NS_LO;
      10'h011: return REG_TIME_NS_HI;
      10'h012: return REG_TIME_FRAC;
      10'h013: return REG_TIME_CYCLE_NUM;
      10'h014: return REG_TIME_CYCLE_NS;
      10'h015: return REG_TIME_CONT_LO;
      10'h016: return REG_TIME_CONT_HI;
      default: return REG_NONE;
    endcase
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old_word, logic [31:0] data,
                                        logic [31:0] mask);
    return (old_word & ~mask) | (data & mask);
  endfunction

  hg_cycle_ns_t         cycle_len_q;
  logic          [63:0] increment_q;
  logic          [31:0] increment_frac_q;
  logic          [31:0] time_set_lo_q;
  logic          [31:0] time_set_hi_q;
  logic                 time_set_valid_q;
  logic          [31:0] time_ns_hi_q;
  logic          [31:0] time_frac_q;
  hg_cycle_num_t        time_cycle_num_q;
  hg_cycle_ns_t         time_cycle_ns_q;
  hg_ns_t               time_cont_q;

  // read side
  reg_e                 read_sel;
  logic          [31:0] read_data;

  assign read_sel = decode(read_addr_i);

  always_comb begin
    read_data = '0;
    unique case (read_sel)
      REG_CYCLE_LEN:      read_data = 32'(cycle_len_q);
      REG_INCREMENT_FRAC: read_data = increment_frac_q;
      REG_INCREMENT_NS:   read_data = increment_q[63:32];
      REG_TIME_SET_LO:    read_data = time_set_lo_q;
      REG_TIME_SET_HI:    read_data = time_set_hi_q;
      REG_TIME_NS_LO:     read_data = timebus_i.now.ns[31:0];
      REG_TIME_NS_HI:     read_data = time_ns_hi_q;
      REG_TIME_FRAC:      read_data = time_frac_q;
      REG_TIME_CYCLE_NUM: read_data = time_cycle_num_q;
      REG_TIME_CYCLE_NS:  read_data = 32'(time_cycle_ns_q);
      REG_TIME_CONT_LO:   read_data = time_cont_q[31:0];
      REG_TIME_CONT_HI:   read_data = time_cont_q[63:32];
      default:            ;
    endcase
  end

  assign read_hit_o  = (read_sel != REG_NONE);
  assign read_data_o = read_data;

  // write side
  reg_e        write_sel;
  logic [31:0] write_mask;
  logic        write_fire;

  assign write_sel = decode(write_addr_i);
  assign write_mask = {
    {8{write_strb_i[3]}}, {8{write_strb_i[2]}}, {8{write_strb_i[1]}}, {8{write_strb_i[0]}}
  };
  assign write_hit_o = (write_sel != REG_NONE);
  assign write_error_o = write_hit_o && write_sel >= REG_TIME_NS_LO;
  assign write_fire = write_i && write_hit_o && !write_error_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_len_q      <= CYCLE_LEN_RESET;
      increment_q      <= HG_NOMINAL_INCREMENT;
      increment_frac_q <= HG_NOMINAL_INCREMENT[31:0];
    end else if (write_fire) begin
      unique case (write_sel)
        REG_CYCLE_LEN: begin
          cycle_len_q <= hg_cycle_ns_t'(merge(32'(cycle_len_q), write_data_i, write_mask));
        end
        REG_INCREMENT_FRAC: begin
          increment_frac_q <= merge(increment_frac_q, write_data_i, write_mask);
        end
        REG_INCREMENT_NS: begin
          increment_q <= {merge(increment_q[63:32], write_data_i, write_mask), increment_frac_q};
        end
        default: ;
      endcase
    end
  end

  // time set and latched reads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_set_lo_q    <= '0;
      time_set_hi_q    <= '0;
      time_set_valid_q <= 1'b0;
      time_ns_hi_q     <= '0;
      time_frac_q      <= '0;
      time_cycle_num_q <= '0;
      time_cycle_ns_q  <= '0;
      time_cont_q      <= '0;
    end else begin
      time_set_valid_q <= 1'b0;
      if (write_fire && write_sel == REG_TIME_SET_LO) begin
        time_set_lo_q <= merge(time_set_lo_q, write_data_i, write_mask);
      end
      if (write_fire && write_sel == REG_TIME_SET_HI) begin
        time_set_hi_q    <= merge(time_set_hi_q, write_data_i, write_mask);
        time_set_valid_q <= 1'b1;
      end
      if (read_i && read_sel == REG_TIME_NS_LO) begin
        time_ns_hi_q     <= timebus_i.now.ns[63:32];
        time_frac_q      <= timebus_i.now.frac;
        time_cycle_num_q <= timebus_i.cycle_num;
        time_cycle_ns_q  <= timebus_i.cycle_ns;
        time_cont_q      <= timebus_i.continuous_ns;
      end
    end
  end

  assign cycle_len_o      = cycle_len_q;
  assign increment_o      = increment_q;
  assign time_set_valid_o = time_set_valid_q;
  assign time_set_ns_o    = {time_set_hi_q, time_set_lo_q};

  `HG_ASSERT(a_time_set_pulse, clk_i, rst_ni, time_set_valid_o |=> !time_set_valid_o)

endmodule
