module hg_regs_config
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

    input  hg_ns_t [HG_PORTS-1:0] arrival_i,
    input  logic   [         1:0] bank_writable_i,
    output logic   [         1:0] bank_written_o,
    output logic                  refused_o,

    output hg_vid_t       [HG_PORTS-1:0]                       default_vid_o,
    output logic          [HG_PORTS-1:0][           1:0][15:0] drr_quantum_o,
    output hg_rate_cfg_t  [         1:0][  HG_PORTS-1:0]       be_rate_o,
    output hg_share_cfg_t [HG_PORTS-1:0][HG_CLASSES-1:0]       share_o
);

  `include "hg_assert.svh"

  localparam hg_vid_t DEFAULT_VID_RESET = 12'd1;
  localparam logic [15:0] DRR_QUANTUM_RESET = 16'd1518;
  localparam logic [23:0] BE_BURST_RESET = 24'd16384;
  localparam hg_len_t SHARE_RESERVED_RESET = 14'd4;
  localparam hg_len_t SHARE_THRESHOLD_RESET = 14'd512;

  typedef enum logic [2:0] {
    REG_NONE,
    REG_DEFAULT_VID,
    REG_DRR_QUANTUM,
    REG_ARRIVAL_LO,
    REG_ARRIVAL_HI,
    REG_BE_RATE,
    REG_BE_BURST,
    REG_SHARE
  } reg_e;

  typedef struct packed {
    reg_e       id;
    logic [3:0] port;
    logic       bank;
    logic [3:0] tclass;
  } reg_sel_t;

  // ports at 0x0100, rates at 0x0200 and 0x0300, sharing at 0x0400
  function automatic reg_sel_t decode(logic [11:2] address);
    reg_sel_t sel;
    sel    = '0;
    sel.id = REG_NONE;
    if (address[11:8] == 4'h1 && address[7:4] < 4'(HG_PORTS)) begin
      sel.port = address[7:4];
      unique case (address[3:2])
        2'd0: sel.id = REG_DEFAULT_VID;
        2'd1: sel.id = REG_DRR_QUANTUM;
        2'd2: sel.id = REG_ARRIVAL_LO;
        default: sel.id = REG_ARRIVAL_HI;
      endcase
    end
    if (address[11:9] == 3'h1 && address[7:3] < 5'(HG_PORTS)) begin
      sel.bank = address[8];
      sel.port = address[6:3];
      sel.id   = address[2] ? REG_BE_BURST : REG_BE_RATE;
    end
    if (address[11:10] == 2'h1 && address[9:6] < 4'(HG_PORTS) && address[5:2] < 4'(HG_CLASSES))
    begin
      sel.port   = address[9:6];
      sel.tclass = address[5:2];
      sel.id     = REG_SHARE;
    end
    return sel;
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old_word, logic [31:0] data,
                                        logic [31:0] mask);
    return (old_word & ~mask) | (data & mask);
  endfunction

  hg_vid_t       [HG_PORTS-1:0]                       default_vid_q;
  logic          [HG_PORTS-1:0][           1:0][15:0] drr_quantum_q;
  hg_rate_cfg_t  [         1:0][  HG_PORTS-1:0]       be_rate_q;
  hg_share_cfg_t [HG_PORTS-1:0][HG_CLASSES-1:0]       share_q;
  logic          [        31:0]                       arrival_hi_q;

  // read side
  reg_sel_t                                           read_sel;
  logic          [        31:0]                       read_data;

  assign read_sel = decode(read_addr_i);

  always_comb begin
    read_data = '0;
    unique case (read_sel.id)
      REG_DEFAULT_VID: read_data = 32'(default_vid_q[read_sel.port]);
      REG_DRR_QUANTUM: read_data = drr_quantum_q[read_sel.port];
      REG_ARRIVAL_LO:  read_data = arrival_i[read_sel.port][31:0];
      REG_ARRIVAL_HI:  read_data = arrival_hi_q;
      REG_BE_RATE: begin
        read_data = {
          be_rate_q[read_sel.bank][read_sel.port].enable,
          7'd0,
          be_rate_q[read_sel.bank][read_sel.port].rate
        };
      end
      REG_BE_BURST:    read_data = 32'(be_rate_q[read_sel.bank][read_sel.port].burst);
      REG_SHARE: begin
        read_data = {
          2'd0,
          share_q[read_sel.port][read_sel.tclass].threshold,
          2'd0,
          share_q[read_sel.port][read_sel.tclass].reserved
        };
      end
      default:         ;
    endcase
  end

  assign read_hit_o  = (read_sel.id != REG_NONE);
  assign read_data_o = read_data;

  // write side
  reg_sel_t        write_sel;
  logic     [31:0] write_mask;
  logic            rate_write;
  logic            rate_locked;
  logic            write_fire;

  assign write_sel = decode(write_addr_i);
  assign write_mask = {
    {8{write_strb_i[3]}}, {8{write_strb_i[2]}}, {8{write_strb_i[1]}}, {8{write_strb_i[0]}}
  };
  assign rate_write = (write_sel.id == REG_BE_RATE || write_sel.id == REG_BE_BURST);
  assign rate_locked = rate_write && !bank_writable_i[write_sel.bank];

  assign write_hit_o = (write_sel.id != REG_NONE);
  assign write_error_o = rate_locked || write_sel.id == REG_ARRIVAL_LO
                         || write_sel.id == REG_ARRIVAL_HI;
  assign write_fire = write_i && write_hit_o && !write_error_o;

  assign refused_o = write_i && rate_locked;

  always_comb begin
    bank_written_o = '0;
    if (write_fire && rate_write) begin
      bank_written_o[write_sel.bank] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int port = 0; port < HG_PORTS; port++) begin
        default_vid_q[port]    <= DEFAULT_VID_RESET;
        drr_quantum_q[port][0] <= DRR_QUANTUM_RESET;
        drr_quantum_q[port][1] <= DRR_QUANTUM_RESET;
        for (int bank = 0; bank < 2; bank++) begin
          be_rate_q[bank][port].enable <= 1'b0;
          be_rate_q[bank][port].rate   <= '0;
          be_rate_q[bank][port].burst  <= BE_BURST_RESET;
        end
        for (int tclass = 0; tclass < HG_CLASSES; tclass++) begin
          share_q[port][tclass].reserved  <= SHARE_RESERVED_RESET;
          share_q[port][tclass].threshold <= SHARE_THRESHOLD_RESET;
        end
      end
    end else if (write_fire) begin
      unique case (write_sel.id)
        REG_DEFAULT_VID: begin
          default_vid_q[write_sel.port] <=
              hg_vid_t'(merge(32'(default_vid_q[write_sel.port]), write_data_i, write_mask));
        end
        REG_DRR_QUANTUM: begin
          drr_quantum_q[write_sel.port] <=
              merge(drr_quantum_q[write_sel.port], write_data_i, write_mask);
        end
        REG_BE_RATE: begin
          be_rate_q[write_sel.bank][write_sel.port].enable <= write_strb_i[3] ? write_data_i[31]
              : be_rate_q[write_sel.bank][write_sel.port].enable;
          be_rate_q[write_sel.bank][write_sel.port].rate <= 24'(merge(
              32'(be_rate_q[write_sel.bank][write_sel.port].rate), write_data_i, write_mask
          ));
        end
        REG_BE_BURST: begin
          be_rate_q[write_sel.bank][write_sel.port].burst <=
              24'(merge(32'(be_rate_q[write_sel.bank][write_sel.port].burst), write_data_i,
                        write_mask));
        end
        REG_SHARE: begin
          share_q[write_sel.port][write_sel.tclass].reserved <= hg_len_t'(merge(
              32'(share_q[write_sel.port][write_sel.tclass].reserved), write_data_i, write_mask
          ));
          share_q[write_sel.port][write_sel.tclass].threshold <= hg_len_t'(merge(
              32'(share_q[write_sel.port][write_sel.tclass].threshold),
              write_data_i >> 16,
              write_mask >> 16
          ));
        end
        default: ;
      endcase
    end
  end

  // arrival high word, latched by its low word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrival_hi_q <= '0;
    end else if (read_i && read_sel.id == REG_ARRIVAL_LO) begin
      arrival_hi_q <= arrival_i[read_sel.port][63:32];
    end
  end

  assign default_vid_o = default_vid_q;
  assign drr_quantum_o = drr_quantum_q;
  assign be_rate_o     = be_rate_q;
  assign share_o       = share_q;

  `HG_INVARIANT(a_config_bank_write_allowed, clk_i, rst_ni,
                (bank_written_o & ~bank_writable_i) == '0)

endmodule
