module hg_regfile
  import hg_pkg::*;
#(
    parameter int unsigned STREAMS = HG_STREAMS
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic init_done_i,

    input  logic        write_valid_i,
    output logic        write_ready_o,
    // byte offsets within a word are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [15:0] write_addr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [31:0] write_data_i,
    input  logic [ 3:0] write_strb_i,
    output logic        write_error_o,
    input  logic        read_valid_i,
    output logic        read_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [15:0] read_addr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [31:0] read_data_o,
    output logic        read_error_o,

    output logic    irq_o,
    output hg_cfg_t cfg_o,

    // cycle_len_ns only echoes CYCLE_LEN, which reads back from its own register
    /* verilator lint_off UNUSEDSIGNAL */
    input  hg_timebus_t timebus_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        time_set_valid_o,
    output hg_ns_t      time_set_ns_o,

    output logic             table_start_o,
    output hg_table_req_t    table_command_o,
    input  logic             table_busy_i,
    input  logic             table_done_i,
    input  logic             table_refused_i,
    input  hg_table_status_e table_status_i,
    input  hg_stream_t       table_stream_i,
    input  hg_stream_rec_t   table_result_i,

    output logic                  select_valid_o,
    output logic   [         1:0] select_block_o,
    output logic   [        11:0] select_row_o,
    input  logic                  counter_busy_i,
    input  logic   [        63:0] counter_frames_i,
    input  logic   [        63:0] counter_bytes_i,
    input  logic   [        63:0] counter_drops_i,
    input  hg_ns_t [HG_PORTS-1:0] arrival_i,

    input  logic [3:0]       ecc_correctable_i,
    input  logic [3:0]       ecc_uncorrectable_i,
    input  logic [3:0][31:0] ecc_correctable_count_i,
    input  logic [3:0][31:0] ecc_uncorrectable_count_i,
    input  logic [3:0][31:0] ecc_first_i,
    input  logic [3:0][31:0] ecc_last_i,
    output logic [3:0]       ecc_clear_o,
    output logic [3:0]       inject_arm_o,
    output logic             inject_double_o,
    input  logic [3:0]       inject_done_i,

    input logic               queue_discard_i,
    input logic [HG_CELL_W:0] free_cells_i,
    input logic [HG_CELL_W:0] lost_cells_i
);

  `include "hg_assert.svh"

  localparam logic [31:0] BLOCK_ID = 32'h4847_5445;
  localparam int unsigned IRQ_W = 13;
  localparam int unsigned IRQ_CELLS_LOST = 8;
  localparam int unsigned IRQ_QUEUE_DISCARD = 9;
  localparam int unsigned IRQ_TBL_DONE = 10;
  localparam int unsigned IRQ_WRITE_REFUSED = 11;
  localparam int unsigned IRQ_INJECT_DONE = 12;

  localparam hg_vid_t DEFAULT_VID_RESET = 12'd1;
  localparam logic [15:0] DRR_QUANTUM_RESET = 16'd1518;
  localparam logic [23:0] BE_BURST_RESET = 24'd16384;
  localparam hg_len_t SHARE_RESERVED_RESET = 14'd4;
  localparam hg_len_t SHARE_THRESHOLD_RESET = 14'd512;
  localparam hg_cycle_ns_t CYCLE_LEN_RESET = 30'd1_000_000;

  localparam int unsigned IN_ROWS = HG_PORTS * 16;
  localparam int unsigned EG_ROWS = HG_PORTS * 8;

  typedef enum logic [5:0] {
    REG_NONE,
    REG_ID,
    REG_STATUS,
    REG_CONTROL,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_FREE_CELLS,
    REG_LOST_CELLS,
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
    REG_TIME_CONT_HI,
    REG_ECC_INJECT,
    REG_ECC_CLEAR,
    REG_DEFAULT_VID,
    REG_DRR_QUANTUM,
    REG_ARRIVAL_LO,
    REG_ARRIVAL_HI,
    REG_BE_RATE,
    REG_BE_BURST,
    REG_SHARE,
    REG_ECC_CORR_COUNT,
    REG_ECC_UNCORR_COUNT,
    REG_ECC_FIRST,
    REG_ECC_LAST,
    REG_TBL_COMMAND,
    REG_TBL_STATUS,
    REG_TBL_MAC_LO,
    REG_TBL_MAC_HI,
    REG_TBL_VID,
    REG_TBL_STREAM,
    REG_TBL_REC,
    REG_TBL_RES,
    REG_CNT_SELECT,
    REG_CNT_STATUS,
    REG_CNT_DATA
  } reg_e;

  typedef struct packed {
    reg_e       id;
    logic [3:0] port;
    logic       bank;
    logic [3:0] tclass;
    logic [1:0] ram;
    logic [2:0] word;
  } reg_sel_t;

  // address decode on word addresses
  function automatic reg_sel_t decode(logic [15:2] address);
    reg_sel_t sel;
    sel      = '0;
    sel.id   = REG_NONE;
    sel.port = address[7:4];
    sel.word = address[4:2];
    case (address)
      14'h0000: sel.id = REG_ID;
      14'h0001: sel.id = REG_STATUS;
      14'h0002: sel.id = REG_CONTROL;
      14'h0004: sel.id = REG_IRQ_STATUS;
      14'h0005: sel.id = REG_IRQ_ENABLE;
      14'h0006: sel.id = REG_FREE_CELLS;
      14'h0007: sel.id = REG_LOST_CELLS;
      14'h0008: sel.id = REG_CYCLE_LEN;
      14'h0009: sel.id = REG_INCREMENT_FRAC;
      14'h000A: sel.id = REG_INCREMENT_NS;
      14'h000C: sel.id = REG_TIME_SET_LO;
      14'h000D: sel.id = REG_TIME_SET_HI;
      14'h0010: sel.id = REG_TIME_NS_LO;
      14'h0011: sel.id = REG_TIME_NS_HI;
      14'h0012: sel.id = REG_TIME_FRAC;
      14'h0013: sel.id = REG_TIME_CYCLE_NUM;
      14'h0014: sel.id = REG_TIME_CYCLE_NS;
      14'h0015: sel.id = REG_TIME_CONT_LO;
      14'h0016: sel.id = REG_TIME_CONT_HI;
      14'h0018: sel.id = REG_ECC_INJECT;
      14'h0019: sel.id = REG_ECC_CLEAR;
      14'h0200: sel.id = REG_TBL_COMMAND;
      14'h0201: sel.id = REG_TBL_STATUS;
      14'h0202: sel.id = REG_TBL_MAC_LO;
      14'h0203: sel.id = REG_TBL_MAC_HI;
      14'h0204: sel.id = REG_TBL_VID;
      14'h0205: sel.id = REG_TBL_STREAM;
      14'h0240: sel.id = REG_CNT_SELECT;
      14'h0241: sel.id = REG_CNT_STATUS;
      default:  ;
    endcase

    // port registers at 0x0100
    if (address[15:8] == 8'h01 && address[7:4] < 4'(HG_PORTS)) begin
      sel.port = address[7:4];
      unique case (address[3:2])
        2'd0: sel.id = REG_DEFAULT_VID;
        2'd1: sel.id = REG_DRR_QUANTUM;
        2'd2: sel.id = REG_ARRIVAL_LO;
        default: sel.id = REG_ARRIVAL_HI;
      endcase
    end

    // rate registers at 0x0200 and 0x0300
    if (address[15:9] == 7'h01 && address[7:3] < 5'(HG_PORTS)) begin
      sel.bank = address[8];
      sel.port = address[6:3];
      sel.id   = address[2] ? REG_BE_BURST : REG_BE_RATE;
    end

    // sharing registers at 0x0400
    if (address[15:10] == 6'h01 && address[9:6] < 4'(HG_PORTS)
        && address[5:2] < 4'(HG_CLASSES)) begin
      sel.port   = address[9:6];
      sel.tclass = address[5:2];
      sel.id     = REG_SHARE;
    end

    // ecc logs at 0x0700
    if (address[15:7] == 9'h00E && address[4] == 1'b0) begin
      sel.ram = address[6:5];
      unique case (address[3:2])
        2'd0: sel.id = REG_ECC_CORR_COUNT;
        2'd1: sel.id = REG_ECC_UNCORR_COUNT;
        2'd2: sel.id = REG_ECC_FIRST;
        default: sel.id = REG_ECC_LAST;
      endcase
    end

    // record words at 0x0820 and 0x0840, counter words at 0x0910
    if (address[15:5] == 11'h041 && address[4:2] < 3'd6) begin
      sel.id = REG_TBL_REC;
    end
    if (address[15:5] == 11'h042 && address[4:2] < 3'd6) begin
      sel.id = REG_TBL_RES;
    end
    if (address[15:5] == 11'h048 && address[4] == 1'b1) begin
      sel.id   = REG_CNT_DATA;
      sel.word = {1'b0, address[3:2]};
    end
    if (address[15:5] == 11'h049 && address[4:3] == 2'd0) begin
      sel.id   = REG_CNT_DATA;
      sel.word = {2'b10, address[2]};
    end
    return sel;
  endfunction

  function automatic logic [31:0] strobe_mask(logic [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old_word, logic [31:0] data,
                                        logic [31:0] mask);
    return (old_word & ~mask) | (data & mask);
  endfunction

  function automatic logic [31:0] record_word(hg_stream_rec_t rec, logic [2:0] word);
    unique case (word)
      3'd0:
      return {7'd0, rec.port_mask, 4'd0, rec.pcp_rewrite, rec.pcp, rec.tclass, 3'd0, rec.valid};
      3'd1: return 32'(rec.max_len);
      3'd2: return 32'(rec.window_open);
      3'd3: return 32'(rec.window_close);
      3'd4: return rec.rc_interval;
      default: return rec.rc_jitter;
    endcase
  endfunction

  // register state
  hg_vid_t        [HG_PORTS-1:0]                       default_vid_q;
  logic           [HG_PORTS-1:0][           1:0][15:0] drr_quantum_q;
  hg_rate_cfg_t   [         1:0][  HG_PORTS-1:0]       be_rate_q;
  hg_share_cfg_t  [HG_PORTS-1:0][HG_CLASSES-1:0]       share_q;
  hg_cycle_ns_t                                        cycle_len_q;
  logic           [        63:0]                       increment_q;
  logic           [        31:0]                       increment_frac_q;
  logic                                                sync_enable_q;
  logic                                                active_bank_q;
  logic                                                started_q;
  logic           [        31:0]                       time_set_lo_q;
  logic           [        31:0]                       time_set_hi_q;
  logic                                                time_set_valid_q;
  logic           [   IRQ_W-1:0]                       irq_status_q;
  logic           [   IRQ_W-1:0]                       irq_enable_q;
  logic                                                irq_q;
  logic           [        31:0]                       time_ns_hi_q;
  logic           [        31:0]                       time_frac_q;
  hg_cycle_num_t                                       time_cycle_num_q;
  hg_cycle_ns_t                                        time_cycle_ns_q;
  hg_ns_t                                              time_cont_q;
  logic           [        31:0]                       arrival_hi_q;
  logic           [         3:0]                       inject_arm_q;
  logic                                                inject_double_q;
  logic           [ HG_CELL_W:0]                       lost_cells_q;
  logic           [         2:0]                       tbl_op_q;
  logic                                                tbl_bank_q;
  hg_mac_addr_t                                        tbl_mac_q;
  hg_vid_t                                             tbl_vid_q;
  hg_stream_t                                          tbl_stream_q;
  hg_stream_rec_t                                      tbl_rec_q;
  logic           [         1:0]                       cnt_block_q;
  logic           [        11:0]                       cnt_row_q;

  // read side
  reg_sel_t                                            read_sel;
  logic           [        31:0]                       read_data;
  logic                                                read_error;
  logic                                                read_done;

  assign read_sel     = decode(read_addr_i[15:2]);
  assign read_ready_o = !(read_sel.id == REG_CNT_DATA && counter_busy_i);
  assign read_done    = read_valid_i && read_ready_o;

  always_comb begin
    read_data  = '0;
    read_error = 1'b0;
    unique case (read_sel.id)
      REG_ID:               read_data = BLOCK_ID;
      REG_STATUS: begin
        read_data = {
          27'd0, counter_busy_i, table_busy_i, timebus_i.cycle_valid, timebus_i.synced, init_done_i
        };
      end
      REG_CONTROL:          read_data = {29'd0, started_q, active_bank_q, sync_enable_q};
      REG_IRQ_STATUS:       read_data = 32'(irq_status_q);
      REG_IRQ_ENABLE:       read_data = 32'(irq_enable_q);
      REG_FREE_CELLS:       read_data = 32'(free_cells_i);
      REG_LOST_CELLS:       read_data = 32'(lost_cells_i);
      REG_CYCLE_LEN:        read_data = 32'(cycle_len_q);
      REG_INCREMENT_FRAC:   read_data = increment_frac_q;
      REG_INCREMENT_NS:     read_data = increment_q[63:32];
      REG_TIME_SET_LO:      read_data = time_set_lo_q;
      REG_TIME_SET_HI:      read_data = time_set_hi_q;
      REG_TIME_NS_LO:       read_data = timebus_i.now.ns[31:0];
      REG_TIME_NS_HI:       read_data = time_ns_hi_q;
      REG_TIME_FRAC:        read_data = time_frac_q;
      REG_TIME_CYCLE_NUM:   read_data = time_cycle_num_q;
      REG_TIME_CYCLE_NS:    read_data = 32'(time_cycle_ns_q);
      REG_TIME_CONT_LO:     read_data = time_cont_q[31:0];
      REG_TIME_CONT_HI:     read_data = time_cont_q[63:32];
      REG_ECC_INJECT:       read_data = {23'd0, inject_double_q, 4'd0, inject_arm_q};
      REG_ECC_CLEAR:        read_data = '0;
      REG_DEFAULT_VID:      read_data = 32'(default_vid_q[read_sel.port]);
      REG_DRR_QUANTUM:      read_data = drr_quantum_q[read_sel.port];
      REG_ARRIVAL_LO:       read_data = arrival_i[read_sel.port][31:0];
      REG_ARRIVAL_HI:       read_data = arrival_hi_q;
      REG_BE_RATE: begin
        read_data = {
          be_rate_q[read_sel.bank][read_sel.port].enable,
          7'd0,
          be_rate_q[read_sel.bank][read_sel.port].rate
        };
      end
      REG_BE_BURST:         read_data = 32'(be_rate_q[read_sel.bank][read_sel.port].burst);
      REG_SHARE: begin
        read_data = {
          2'd0,
          share_q[read_sel.port][read_sel.tclass].threshold,
          2'd0,
          share_q[read_sel.port][read_sel.tclass].reserved
        };
      end
      REG_ECC_CORR_COUNT:   read_data = ecc_correctable_count_i[read_sel.ram];
      REG_ECC_UNCORR_COUNT: read_data = ecc_uncorrectable_count_i[read_sel.ram];
      REG_ECC_FIRST:        read_data = ecc_first_i[read_sel.ram];
      REG_ECC_LAST:         read_data = ecc_last_i[read_sel.ram];
      REG_TBL_COMMAND:      read_data = {23'd0, tbl_bank_q, 5'd0, tbl_op_q};
      REG_TBL_STATUS: begin
        read_data = {4'd0, table_stream_i, 9'd0, table_status_i, 3'd0, table_busy_i};
      end
      REG_TBL_MAC_LO:       read_data = tbl_mac_q[31:0];
      REG_TBL_MAC_HI:       read_data = 32'(tbl_mac_q[47:32]);
      REG_TBL_VID:          read_data = 32'(tbl_vid_q);
      REG_TBL_STREAM:       read_data = 32'(tbl_stream_q);
      REG_TBL_REC:          read_data = record_word(tbl_rec_q, read_sel.word);
      REG_TBL_RES:          read_data = record_word(table_result_i, read_sel.word);
      REG_CNT_SELECT:       read_data = {14'd0, cnt_block_q, 4'd0, cnt_row_q};
      REG_CNT_STATUS:       read_data = {31'd0, counter_busy_i};
      REG_CNT_DATA: begin
        unique case (read_sel.word)
          3'd0: read_data = counter_frames_i[31:0];
          3'd1: read_data = counter_frames_i[63:32];
          3'd2: read_data = counter_bytes_i[31:0];
          3'd3: read_data = counter_bytes_i[63:32];
          3'd4: read_data = counter_drops_i[31:0];
          default: read_data = counter_drops_i[63:32];
        endcase
      end
      default:              read_error = 1'b1;
    endcase
  end

  assign read_data_o  = read_data;
  assign read_error_o = read_error;

  // write side
  logic     [31:0] write_mask;

  // writes ignore the ecc ram index and the reserved bits of command words
  /* verilator lint_off UNUSEDSIGNAL */
  reg_sel_t        write_sel;
  logic     [31:0] write_bits;
  /* verilator lint_on UNUSEDSIGNAL */

  logic            write_error;
  logic            write_fire;
  logic            rate_locked;
  logic            refused;
  logic     [ 1:0] select_block;
  logic     [11:0] select_row;
  logic            select_in_range;

  assign write_sel     = decode(write_addr_i[15:2]);
  assign write_mask    = strobe_mask(write_strb_i);
  assign write_bits    = write_data_i & write_mask;
  assign write_ready_o = !(write_sel.id == REG_CNT_SELECT && counter_busy_i);
  assign rate_locked   = started_q && (write_sel.bank == active_bank_q);
  assign select_block  = write_bits[17:16];
  assign select_row    = write_bits[11:0];

  always_comb begin
    unique case (select_block)
      2'd0: select_in_range = (32'(select_row) < IN_ROWS);
      2'd1: select_in_range = (32'(select_row) < EG_ROWS);
      2'd2: select_in_range = (32'(select_row) < STREAMS);
      default: select_in_range = 1'b0;
    endcase
  end

  always_comb begin
    write_error = 1'b0;
    unique case (write_sel.id)
      REG_NONE, REG_ID, REG_STATUS, REG_FREE_CELLS, REG_LOST_CELLS, REG_TIME_NS_LO,
      REG_TIME_NS_HI, REG_TIME_FRAC, REG_TIME_CYCLE_NUM, REG_TIME_CYCLE_NS,
      REG_TIME_CONT_LO, REG_TIME_CONT_HI, REG_ARRIVAL_LO, REG_ARRIVAL_HI,
      REG_ECC_CORR_COUNT, REG_ECC_UNCORR_COUNT, REG_ECC_FIRST, REG_ECC_LAST,
      REG_TBL_STATUS, REG_TBL_RES, REG_CNT_STATUS, REG_CNT_DATA: begin
        write_error = 1'b1;
      end
      REG_BE_RATE, REG_BE_BURST: write_error = rate_locked;
      REG_TBL_COMMAND: write_error = write_strb_i[0] && (table_busy_i || write_bits[2:0] > 3'd4);
      REG_CNT_SELECT: write_error = write_strb_i[0] && !select_in_range;
      default: ;
    endcase
  end

  assign write_error_o = write_error;
  assign write_fire = write_valid_i && write_ready_o && !write_error;
  assign refused       = write_valid_i && write_ready_o && rate_locked
                         && (write_sel.id == REG_BE_RATE || write_sel.id == REG_BE_BURST);

  // configuration registers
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
      cycle_len_q      <= CYCLE_LEN_RESET;
      increment_q      <= HG_NOMINAL_INCREMENT;
      increment_frac_q <= HG_NOMINAL_INCREMENT[31:0];
      sync_enable_q    <= 1'b0;
      active_bank_q    <= 1'b0;
      started_q        <= 1'b0;
      irq_enable_q     <= '0;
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
        REG_CYCLE_LEN: begin
          cycle_len_q <= hg_cycle_ns_t'(merge(32'(cycle_len_q), write_data_i, write_mask));
        end
        REG_INCREMENT_FRAC: begin
          increment_frac_q <= merge(increment_frac_q, write_data_i, write_mask);
        end
        REG_INCREMENT_NS: begin
          increment_q <= {merge(increment_q[63:32], write_data_i, write_mask), increment_frac_q};
        end
        REG_CONTROL: begin
          if (write_strb_i[0]) begin
            sync_enable_q <= write_data_i[0];
            started_q     <= write_data_i[2];
            if (!started_q || !write_data_i[2]) begin
              active_bank_q <= write_data_i[1];
            end
          end
        end
        REG_IRQ_ENABLE: begin
          irq_enable_q <= IRQ_W'(merge(32'(irq_enable_q), write_data_i, write_mask));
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
      arrival_hi_q     <= '0;
    end else begin
      time_set_valid_q <= 1'b0;
      if (write_fire && write_sel.id == REG_TIME_SET_LO) begin
        time_set_lo_q <= merge(time_set_lo_q, write_data_i, write_mask);
      end
      if (write_fire && write_sel.id == REG_TIME_SET_HI) begin
        time_set_hi_q    <= merge(time_set_hi_q, write_data_i, write_mask);
        time_set_valid_q <= 1'b1;
      end
      if (read_done && read_sel.id == REG_TIME_NS_LO) begin
        time_ns_hi_q     <= timebus_i.now.ns[63:32];
        time_frac_q      <= timebus_i.now.frac;
        time_cycle_num_q <= timebus_i.cycle_num;
        time_cycle_ns_q  <= timebus_i.cycle_ns;
        time_cont_q      <= timebus_i.continuous_ns;
      end
      if (read_done && read_sel.id == REG_ARRIVAL_LO) begin
        arrival_hi_q <= arrival_i[read_sel.port][63:32];
      end
    end
  end

  assign time_set_valid_o = time_set_valid_q;
  assign time_set_ns_o    = {time_set_hi_q, time_set_lo_q};

  // table arguments
  logic table_start;

  assign table_start = write_fire && write_sel.id == REG_TBL_COMMAND && write_strb_i[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tbl_op_q     <= '0;
      tbl_bank_q   <= 1'b0;
      tbl_mac_q    <= '0;
      tbl_vid_q    <= '0;
      tbl_stream_q <= '0;
      tbl_rec_q    <= '0;
    end else if (write_fire) begin
      unique case (write_sel.id)
        REG_TBL_COMMAND: begin
          tbl_op_q   <= write_bits[2:0];
          tbl_bank_q <= write_bits[8];
        end
        REG_TBL_MAC_LO: tbl_mac_q[31:0] <= merge(tbl_mac_q[31:0], write_data_i, write_mask);
        REG_TBL_MAC_HI: begin
          tbl_mac_q[47:32] <= 16'(merge(32'(tbl_mac_q[47:32]), write_data_i, write_mask));
        end
        REG_TBL_VID:    tbl_vid_q <= hg_vid_t'(merge(32'(tbl_vid_q), write_data_i, write_mask));
        REG_TBL_STREAM: begin
          tbl_stream_q <= hg_stream_t'(merge(32'(tbl_stream_q), write_data_i, write_mask));
        end
        REG_TBL_REC: begin
          unique case (write_sel.word)
            3'd0: begin
              if (write_strb_i[0]) begin
                tbl_rec_q.valid  <= write_data_i[0];
                tbl_rec_q.tclass <= hg_class_e'(write_data_i[7:4]);
              end
              if (write_strb_i[1]) begin
                tbl_rec_q.pcp         <= write_data_i[10:8];
                tbl_rec_q.pcp_rewrite <= write_data_i[11];
              end
              tbl_rec_q.port_mask <= hg_port_mask_t'(merge(
                  32'(tbl_rec_q.port_mask), write_data_i >> 16, write_mask >> 16
              ));
            end
            3'd1:
            tbl_rec_q.max_len <= hg_len_t'(merge(32'(tbl_rec_q.max_len), write_data_i, write_mask));
            3'd2: begin
              tbl_rec_q.window_open <=
                  hg_cycle_ns_t'(merge(32'(tbl_rec_q.window_open), write_data_i, write_mask));
            end
            3'd3: begin
              tbl_rec_q.window_close <=
                  hg_cycle_ns_t'(merge(32'(tbl_rec_q.window_close), write_data_i, write_mask));
            end
            3'd4: tbl_rec_q.rc_interval <= merge(tbl_rec_q.rc_interval, write_data_i, write_mask);
            default: tbl_rec_q.rc_jitter <= merge(tbl_rec_q.rc_jitter, write_data_i, write_mask);
          endcase
        end
        default:        ;
      endcase
    end
  end

  assign table_start_o          = table_start;
  assign table_command_o.op     = hg_table_op_e'(write_bits[2:0]);
  assign table_command_o.bank   = write_bits[8];
  assign table_command_o.mac    = tbl_mac_q;
  assign table_command_o.vid    = tbl_vid_q;
  assign table_command_o.stream = tbl_stream_q;
  assign table_command_o.rec    = tbl_rec_q;

  // counter selection
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_block_q <= '0;
      cnt_row_q   <= '0;
    end else if (select_valid_o) begin
      cnt_block_q <= select_block;
      cnt_row_q   <= select_row;
    end
  end

  assign select_valid_o = write_fire && write_sel.id == REG_CNT_SELECT && write_strb_i[0];
  assign select_block_o = select_block;
  assign select_row_o   = select_row;

  // error injection
  logic [3:0] inject_set;

  assign inject_set  = (write_fire && write_sel.id == REG_ECC_INJECT) ? write_bits[3:0] : '0;
  assign ecc_clear_o = (write_fire && write_sel.id == REG_ECC_CLEAR) ? write_bits[3:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_arm_q    <= '0;
      inject_double_q <= 1'b0;
    end else begin
      inject_arm_q <= (inject_arm_q & ~inject_done_i) | inject_set;
      if (write_fire && write_sel.id == REG_ECC_INJECT && write_strb_i[1]) begin
        inject_double_q <= write_data_i[8];
      end
    end
  end

  assign inject_arm_o    = inject_arm_q;
  assign inject_double_o = inject_double_q;

  // interrupts
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;

  always_comb begin
    irq_set                    = '0;
    irq_set[3:0]               = ecc_uncorrectable_i;
    irq_set[7:4]               = ecc_correctable_i;
    irq_set[IRQ_CELLS_LOST]    = (lost_cells_i != lost_cells_q);
    irq_set[IRQ_QUEUE_DISCARD] = queue_discard_i;
    irq_set[IRQ_TBL_DONE]      = table_done_i;
    irq_set[IRQ_WRITE_REFUSED] = refused || table_refused_i;
    irq_set[IRQ_INJECT_DONE]   = (inject_done_i & inject_arm_q) != '0;
  end

  assign irq_clear = (write_fire && write_sel.id == REG_IRQ_STATUS) ? IRQ_W'(write_bits) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_q        <= 1'b0;
      lost_cells_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      irq_q        <= (irq_status_q & irq_enable_q) != '0;
      lost_cells_q <= lost_cells_i;
    end
  end

  assign irq_o = irq_q;

  // configuration out
  always_comb begin
    cfg_o.default_vid      = default_vid_q;
    cfg_o.be_rate          = be_rate_q;
    cfg_o.drr_quantum      = drr_quantum_q;
    cfg_o.share            = share_q;
    cfg_o.cycle_len_ns     = cycle_len_q;
    cfg_o.increment        = increment_q;
    cfg_o.sync_enable      = sync_enable_q;
    cfg_o.active_bank      = active_bank_q;
    cfg_o.schedule_started = started_q;
  end

  `HG_INVARIANT(a_regs_one_access, clk_i, rst_ni, !(write_fire && write_error))
  `HG_INVARIANT(a_regs_no_start_busy, clk_i, rst_ni, !(table_start && table_busy_i))
  `HG_INVARIANT(a_regs_no_select_busy, clk_i, rst_ni, !(select_valid_o && counter_busy_i))
  `HG_ASSERT(a_regs_time_set_pulse, clk_i, rst_ni, time_set_valid_o |=> !time_set_valid_o)

endmodule
