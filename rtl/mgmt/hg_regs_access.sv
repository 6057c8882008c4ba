module hg_regs_access
  import hg_pkg::*;
#(
    parameter int unsigned STREAMS = HG_STREAMS
) (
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
    output logic        write_wait_o,
    input  logic [11:2] read_addr_i,
    output logic        read_hit_o,
    output logic [31:0] read_data_o,
    output logic        read_wait_o,

    output logic             table_start_o,
    output hg_table_req_t    table_command_o,
    input  logic             table_busy_i,
    input  hg_table_status_e table_status_i,
    input  hg_stream_t       table_stream_i,
    input  hg_stream_rec_t   table_result_i,

    output logic        select_valid_o,
    output logic [ 1:0] select_block_o,
    output logic [11:0] select_row_o,
    input  logic        counter_busy_i,
    input  logic [63:0] counter_frames_i,
    input  logic [63:0] counter_bytes_i,
    input  logic [63:0] counter_drops_i
);

  `include "hg_assert.svh"

  localparam int unsigned IN_ROWS = HG_PORTS * 16;
  localparam int unsigned EG_ROWS = HG_PORTS * 16;
  localparam logic [2:0] TBL_OP_LAST = 3'd4;

  typedef enum logic [3:0] {
    REG_NONE,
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
    logic [2:0] word;
  } reg_sel_t;

  // table at 0x0800, record words at 0x0820 and 0x0840, counters at 0x0900
  function automatic reg_sel_t decode(logic [11:2] address);
    reg_sel_t sel;
    sel      = '0;
    sel.word = address[4:2];
    unique case (address)
      10'h200: sel.id = REG_TBL_COMMAND;
      10'h201: sel.id = REG_TBL_STATUS;
      10'h202: sel.id = REG_TBL_MAC_LO;
      10'h203: sel.id = REG_TBL_MAC_HI;
      10'h204: sel.id = REG_TBL_VID;
      10'h205: sel.id = REG_TBL_STREAM;
      10'h240: sel.id = REG_CNT_SELECT;
      10'h241: sel.id = REG_CNT_STATUS;
      default: sel.id = REG_NONE;
    endcase
    if (address[11:5] == 7'h41 && address[4:2] < 3'd6) begin
      sel.id = REG_TBL_REC;
    end
    if (address[11:5] == 7'h42 && address[4:2] < 3'd6) begin
      sel.id = REG_TBL_RES;
    end
    if (address[11:5] == 7'h48 && address[4] == 1'b1) begin
      sel.id   = REG_CNT_DATA;
      sel.word = {1'b0, address[3:2]};
    end
    if (address[11:5] == 7'h49 && address[4:3] == 2'd0) begin
      sel.id   = REG_CNT_DATA;
      sel.word = {2'b10, address[2]};
    end
    return sel;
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

  logic           [ 2:0] tbl_op_q;
  logic                  tbl_bank_q;
  hg_mac_addr_t          tbl_mac_q;
  hg_vid_t               tbl_vid_q;
  hg_stream_t            tbl_stream_q;
  hg_stream_rec_t        tbl_rec_q;
  logic           [ 1:0] cnt_block_q;
  logic           [11:0] cnt_row_q;

  // read side
  reg_sel_t              read_sel;
  logic           [31:0] read_data;

  assign read_sel    = decode(read_addr_i);
  assign read_wait_o = (read_sel.id == REG_CNT_DATA && counter_busy_i);

  always_comb begin
    read_data = '0;
    unique case (read_sel.id)
      REG_TBL_COMMAND: read_data = {23'd0, tbl_bank_q, 5'd0, tbl_op_q};
      REG_TBL_STATUS: begin
        read_data = {4'd0, table_stream_i, 9'd0, table_status_i, 3'd0, table_busy_i};
      end
      REG_TBL_MAC_LO:  read_data = tbl_mac_q[31:0];
      REG_TBL_MAC_HI:  read_data = 32'(tbl_mac_q[47:32]);
      REG_TBL_VID:     read_data = 32'(tbl_vid_q);
      REG_TBL_STREAM:  read_data = 32'(tbl_stream_q);
      REG_TBL_REC:     read_data = record_word(tbl_rec_q, read_sel.word);
      REG_TBL_RES:     read_data = record_word(table_result_i, read_sel.word);
      REG_CNT_SELECT:  read_data = {14'd0, cnt_block_q, 4'd0, cnt_row_q};
      REG_CNT_STATUS:  read_data = {31'd0, counter_busy_i};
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
      default:         ;
    endcase
  end

  assign read_hit_o  = (read_sel.id != REG_NONE);
  assign read_data_o = read_data;

  // write side
  reg_sel_t        write_sel;
  logic     [31:0] write_mask;
  // command words leave their reserved bits unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [31:0] write_bits;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            write_error;
  logic            write_fire;
  logic     [ 1:0] select_block;
  logic     [11:0] select_row;
  logic            select_in_range;

  assign write_sel = decode(write_addr_i);
  assign write_mask = {
    {8{write_strb_i[3]}}, {8{write_strb_i[2]}}, {8{write_strb_i[1]}}, {8{write_strb_i[0]}}
  };
  assign write_bits = write_data_i & write_mask;
  assign write_wait_o = (write_sel.id == REG_CNT_SELECT && counter_busy_i);
  assign select_block = write_bits[17:16];
  assign select_row = write_bits[11:0];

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
      REG_TBL_STATUS, REG_TBL_RES, REG_CNT_STATUS, REG_CNT_DATA: write_error = 1'b1;
      REG_TBL_COMMAND: begin
        write_error = write_strb_i[0] && (table_busy_i || write_bits[2:0] > TBL_OP_LAST);
      end
      REG_CNT_SELECT: write_error = write_strb_i[0] && !select_in_range;
      default: ;
    endcase
  end

  assign write_hit_o   = (write_sel.id != REG_NONE);
  assign write_error_o = write_error;
  assign write_fire    = write_i && write_hit_o && !write_error;

  // table arguments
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

  assign table_start_o          = write_fire && write_sel.id == REG_TBL_COMMAND && write_strb_i[0];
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

  `HG_INVARIANT(a_access_no_start_busy, clk_i, rst_ni, !(table_start_o && table_busy_i))
  `HG_INVARIANT(a_access_no_select_busy, clk_i, rst_ni, !(select_valid_o && counter_busy_i))

endmodule
