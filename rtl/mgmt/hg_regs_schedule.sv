module hg_regs_schedule
  import hg_pkg::*;
  import hg_reconfig_pkg::*;
#(
    parameter int unsigned MAC_PORTS        = HG_MAC_PORTS,
    parameter int unsigned DISPATCH_ENTRIES = HG_DISPATCH_ENTRIES
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic        req_valid_i,
    output logic        req_ready_o,
    input  hg_reg_req_t req_i,
    output logic        rsp_valid_o,
    output hg_reg_rsp_t rsp_o,

    // state shown in the registers
    input logic                                     validating_i,
    input logic                                     stream_writing_i,
    input logic                                     evaluating_i,
    input logic                                     armed_i,
    input logic                                     pending_i,
    input logic                                     retiring_i,
    input logic                                     running_i,
    input logic                                     active_bank_i,
    input logic             [1:0]                   validated_i,
    input logic             [1:0]                   writable_i,
    input hg_sched_result_e                         result_i,
    input hg_cycle_num_t                            activated_cycle_i,
    input logic                                     validate_done_i,
    input hg_check_result_t                         validate_result_i,
    input hg_cycle_ns_t     [1:0][HG_MAC_PORTS-1:0] largest_gap_i,

    // commands
    output logic                validate_start_o,
    output logic                validate_bank_o,
    output logic                commit_valid_o,
    output hg_cycle_num_t       commit_cycle_o,
    output logic                abort_valid_o,
    output logic          [1:0] bank_written_o,
    output logic          [1:0] entry_writing_o,
    output logic                write_refused_o,

    output hg_entry_count_t [1:0][HG_MAC_PORTS-1:0] length_o,

    // entry access, held while the validator owns the tables
    output logic          entry_req_valid_o,
    input  logic          entry_req_ready_i,
    output hg_port_t      entry_req_port_o,
    output hg_entry_req_t entry_req_o,
    input  logic          entry_rsp_valid_i,
    input  hg_entry_t     entry_rsp_i
);

  `include "hg_assert.svh"

  typedef enum logic [4:0] {
    REG_NONE,
    REG_SCHED_COMMAND,
    REG_SCHED_STATUS,
    REG_COMMIT_CYCLE,
    REG_SCHED_RESULT,
    REG_VALIDATE_RESULT,
    REG_ACTIVATED_CYCLE,
    REG_ENTRY_SELECT,
    REG_ENTRY_OFFSET,
    REG_ENTRY_STREAM,
    REG_ENTRY_COMMAND,
    REG_ENTRY_STATUS,
    REG_ENTRY_RES_OFFSET,
    REG_ENTRY_RES_STREAM,
    REG_TABLE_LENGTH,
    REG_LARGEST_GAP
  } reg_id_e;

  typedef enum logic [1:0] {
    OP_NONE     = 2'd0,
    OP_VALIDATE = 2'd1,
    OP_COMMIT   = 2'd2,
    OP_ABORT    = 2'd3
  } sched_op_e;

  typedef enum logic [1:0] {
    ENTRY_IDLE,
    ENTRY_REQUEST,
    ENTRY_RESPONSE
  } entry_state_e;

  typedef struct packed {
    reg_id_e  id;
    logic     bank;
    hg_port_t port;
  } reg_sel_t;

  function automatic reg_sel_t decode(logic [11:2] address);
    reg_sel_t sel;
    sel = '{id: REG_NONE, bank: address[5], port: hg_port_t'(address[4:2])};
    unique casez (address[11:2])
      10'h280: sel.id = REG_SCHED_COMMAND;
      10'h281: sel.id = REG_SCHED_STATUS;
      10'h282: sel.id = REG_COMMIT_CYCLE;
      10'h283: sel.id = REG_SCHED_RESULT;
      10'h284: sel.id = REG_VALIDATE_RESULT;
      10'h285: sel.id = REG_ACTIVATED_CYCLE;
      10'h288: sel.id = REG_ENTRY_SELECT;
      10'h289: sel.id = REG_ENTRY_OFFSET;
      10'h28A: sel.id = REG_ENTRY_STREAM;
      10'h28B: sel.id = REG_ENTRY_COMMAND;
      10'h28C: sel.id = REG_ENTRY_STATUS;
      10'h28D: sel.id = REG_ENTRY_RES_OFFSET;
      10'h28E: sel.id = REG_ENTRY_RES_STREAM;
      10'b10_1010_????: sel.id = REG_TABLE_LENGTH;
      10'b10_1011_????: sel.id = REG_LARGEST_GAP;
      default: ;
    endcase
    if ((sel.id == REG_TABLE_LENGTH || sel.id == REG_LARGEST_GAP) && 32'(sel.port) >= MAC_PORTS) begin
      sel.id = REG_NONE;
    end
    return sel;
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strobe);
    logic [31:0] result;
    for (int lane = 0; lane < 4; lane++) begin
      result[8*lane+:8] = strobe[lane] ? data[8*lane+:8] : old[8*lane+:8];
    end
    return result;
  endfunction

  // registers
  logic             [31:0]                   command_q;
  hg_cycle_num_t                             commit_cycle_q;
  logic             [31:0]                   select_q;
  hg_cycle_ns_t                              offset_q;
  hg_stream_t                                stream_q;
  logic             [ 1:0]                   entry_op_q;
  hg_entry_t                                 result_entry_q;
  hg_entry_count_t  [ 1:0][HG_MAC_PORTS-1:0] length_q;
  logic                                      validate_seen_q;
  hg_check_result_t                          validate_result_q;
  logic                                      validate_bank_q;
  logic                                      validating_bank_q;

  // access decode
  reg_sel_t                                  sel;
  // command registers use a few bits of the strobed data
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [31:0]                   wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                      access;
  logic                                      write;
  logic                                      command_write;
  sched_op_e                                 op;
  logic                                      target_bank;
  logic             [31:0]                   length_value;
  logic                                      entry_busy;
  hg_port_t                                  select_port;
  logic                                      select_bank;
  logic                                      refused;
  logic                                      error;

  assign sel = decode(req_i.address[11:2]);
  assign access = req_valid_i && req_ready_o;
  assign write = access && req_i.write;
  assign wdata         = req_i.wdata & {{8{req_i.wstrb[3]}}, {8{req_i.wstrb[2]}},
                                        {8{req_i.wstrb[1]}}, {8{req_i.wstrb[0]}}};
  assign command_write = req_i.wstrb[0];
  assign op = sched_op_e'(wdata[1:0]);
  assign target_bank = running_i ? !active_bank_i : wdata[8];
  assign length_value = merge(32'(length_q[sel.bank][sel.port]), req_i.wdata, req_i.wstrb);
  assign select_port = hg_port_t'(select_q[18:16]);
  assign select_bank = select_q[24];

  always_comb begin
    error   = 1'b0;
    refused = 1'b0;
    if (req_i.write) begin
      unique case (sel.id)
        REG_NONE, REG_SCHED_STATUS, REG_SCHED_RESULT, REG_VALIDATE_RESULT, REG_ACTIVATED_CYCLE,
        REG_ENTRY_STATUS, REG_ENTRY_RES_OFFSET, REG_ENTRY_RES_STREAM, REG_LARGEST_GAP: begin
          error = 1'b1;
        end
        REG_SCHED_COMMAND: begin
          if (command_write && op == OP_VALIDATE) begin
            error = validating_i || entry_busy || stream_writing_i || !writable_i[target_bank];
          end else if (command_write && op == OP_ABORT) begin
            error = !armed_i;
          end
        end
        REG_ENTRY_COMMAND: begin
          if (command_write) begin
            refused = wdata[1:0] == 2'd2 && !writable_i[select_bank];
            error = entry_busy || wdata[1:0] == 2'd0 || wdata[1:0] == 2'd3
                    || 32'(select_port) >= MAC_PORTS
                    || 32'(select_q[9:0]) >= DISPATCH_ENTRIES || refused;
          end
        end
        REG_TABLE_LENGTH: begin
          refused = !writable_i[sel.bank];
          error   = refused || length_value > DISPATCH_ENTRIES;
        end
        default: ;
      endcase
    end else begin
      error = sel.id == REG_NONE;
    end
  end

  logic perform;

  assign perform = write && !error;

  // commands
  assign validate_start_o = perform && sel.id == REG_SCHED_COMMAND && command_write
                            && op == OP_VALIDATE;
  assign validate_bank_o = target_bank;
  assign commit_valid_o   = perform && sel.id == REG_SCHED_COMMAND && command_write
                            && op == OP_COMMIT;
  assign commit_cycle_o = commit_cycle_q;
  assign abort_valid_o = perform && sel.id == REG_SCHED_COMMAND && command_write && op == OP_ABORT;
  assign write_refused_o = write && refused;

  always_comb begin
    bank_written_o = '0;
    if (perform && sel.id == REG_TABLE_LENGTH) begin
      bank_written_o[sel.bank] = 1'b1;
    end
    if (perform && sel.id == REG_ENTRY_COMMAND && command_write && wdata[1:0] == 2'd2) begin
      bank_written_o[select_bank] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      command_q      <= '0;
      commit_cycle_q <= '0;
      select_q       <= '0;
      offset_q       <= '0;
      stream_q       <= '0;
      length_q       <= '0;
    end else if (perform) begin
      unique case (sel.id)
        REG_SCHED_COMMAND: command_q <= merge(command_q, req_i.wdata, req_i.wstrb) & 32'h0000_0103;
        REG_COMMIT_CYCLE: commit_cycle_q <= merge(commit_cycle_q, req_i.wdata, req_i.wstrb);
        REG_ENTRY_SELECT: select_q <= merge(select_q, req_i.wdata, req_i.wstrb) & 32'h0107_03FF;
        REG_ENTRY_OFFSET:
        offset_q <= hg_cycle_ns_t'(merge(32'(offset_q), req_i.wdata, req_i.wstrb));
        REG_ENTRY_STREAM: stream_q <= hg_stream_t'(merge(32'(stream_q), req_i.wdata, req_i.wstrb));
        REG_TABLE_LENGTH: length_q[sel.bank][sel.port] <= hg_entry_count_t'(length_value);
        default: ;
      endcase
    end
  end

  // validation result
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      validate_seen_q   <= 1'b0;
      validate_result_q <= '0;
      validate_bank_q   <= 1'b0;
      validating_bank_q <= 1'b0;
    end else begin
      if (validate_start_o) begin
        validating_bank_q <= target_bank;
      end
      if (validate_done_i) begin
        validate_seen_q   <= 1'b1;
        validate_bank_q   <= validating_bank_q;
        validate_result_q <= validate_result_i;
        if (validate_result_i.code == HG_CHECK_OK
            || validate_result_i.code == HG_CHECK_INTERRUPTED) begin
          validate_result_q.port  <= '0;
          validate_result_q.index <= '0;
        end
      end
    end
  end

  // entry commands
  entry_state_e  entry_state_q;
  hg_entry_req_t entry_req_q;
  hg_port_t      entry_port_q;

  assign entry_busy = entry_state_q != ENTRY_IDLE;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_state_q  <= ENTRY_IDLE;
      entry_req_q    <= '0;
      entry_port_q   <= '0;
      entry_op_q     <= '0;
      result_entry_q <= '0;
    end else begin
      unique case (entry_state_q)
        ENTRY_IDLE: begin
          if (perform && sel.id == REG_ENTRY_COMMAND && command_write) begin
            entry_state_q <= ENTRY_REQUEST;
            entry_op_q <= wdata[1:0];
            entry_port_q <= select_port;
            entry_req_q <= '{
                write: wdata[1:0] == 2'd2,
                bank: select_bank,
                index: hg_entry_idx_t'(select_q[9:0]),
                entry: '{offset: offset_q, stream: stream_q, next_cycle: 1'b0}
            };
          end
        end
        ENTRY_REQUEST: begin
          if (entry_req_ready_i) begin
            entry_state_q <= entry_req_q.write ? ENTRY_IDLE : ENTRY_RESPONSE;
          end
        end
        ENTRY_RESPONSE: begin
          if (entry_rsp_valid_i) begin
            entry_state_q  <= ENTRY_IDLE;
            result_entry_q <= entry_rsp_i;
          end
        end
        default: entry_state_q <= ENTRY_IDLE;
      endcase
    end
  end

  always_comb begin
    entry_writing_o = '0;
    if (entry_state_q == ENTRY_REQUEST && entry_req_q.write) begin
      entry_writing_o[entry_req_q.bank] = 1'b1;
    end
  end

  assign entry_req_valid_o = entry_state_q == ENTRY_REQUEST;
  assign entry_req_port_o  = entry_port_q;
  assign entry_req_o       = entry_req_q;
  assign length_o          = length_q;

  // reads
  logic [31:0] read_data;

  always_comb begin
    read_data = '0;
    unique case (sel.id)
      REG_SCHED_COMMAND:    read_data = command_q;
      REG_SCHED_STATUS: begin
        read_data[0]   = validating_i;
        read_data[1]   = armed_i;
        read_data[2]   = pending_i;
        read_data[3]   = retiring_i;
        read_data[4]   = running_i;
        read_data[5]   = active_bank_i;
        read_data[7:6] = validated_i;
        read_data[9:8] = writable_i;
        read_data[10]  = entry_busy;
      end
      REG_COMMIT_CYCLE:     read_data = commit_cycle_q;
      REG_SCHED_RESULT:     read_data = 32'(result_i);
      REG_VALIDATE_RESULT: begin
        read_data[3:0]   = validate_result_q.code;
        read_data[8]     = validate_bank_q;
        read_data[15:12] = validate_result_q.port;
        read_data[27:16] = validate_result_q.index;
        read_data[31]    = validate_seen_q;
      end
      REG_ACTIVATED_CYCLE:  read_data = activated_cycle_i;
      REG_ENTRY_SELECT:     read_data = select_q;
      REG_ENTRY_OFFSET:     read_data = 32'(offset_q);
      REG_ENTRY_STREAM:     read_data = 32'(stream_q);
      REG_ENTRY_COMMAND:    read_data = 32'(entry_op_q);
      REG_ENTRY_STATUS:     read_data = 32'(entry_busy);
      REG_ENTRY_RES_OFFSET: read_data = 32'(result_entry_q.offset);
      REG_ENTRY_RES_STREAM: begin
        read_data[11:0] = result_entry_q.stream;
        read_data[16]   = result_entry_q.next_cycle;
      end
      REG_TABLE_LENGTH:     read_data = 32'(length_q[sel.bank][sel.port]);
      REG_LARGEST_GAP:      read_data = 32'(largest_gap_i[sel.bank][sel.port]);
      default:              ;
    endcase
  end

  // responses; a commit answers once its verdict is in SCHED_RESULT
  logic        rsp_valid_q;
  hg_reg_rsp_t rsp_q;
  logic        verdict_wait_q;
  logic        verdict_armed_q;

  assign req_ready_o = !verdict_wait_q && !verdict_armed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q     <= 1'b0;
      rsp_q           <= '0;
      verdict_wait_q  <= 1'b0;
      verdict_armed_q <= 1'b0;
    end else begin
      rsp_valid_q     <= 1'b0;
      verdict_armed_q <= 1'b0;
      if (commit_valid_o) begin
        verdict_armed_q <= 1'b1;
        rsp_q           <= '{error: 1'b0, rdata: '0};
      end else if (access) begin
        rsp_valid_q <= 1'b1;
        rsp_q       <= '{error: error, rdata: (req_i.write || error) ? '0 : read_data};
      end
      if (verdict_armed_q) begin
        verdict_wait_q <= 1'b1;
      end
      if (verdict_wait_q && !evaluating_i) begin
        verdict_wait_q <= 1'b0;
        rsp_valid_q    <= 1'b1;
      end
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o       = rsp_q;

  `HG_INVARIANT(a_sched_verdict_order, clk_i, rst_ni, !(verdict_armed_q && verdict_wait_q))
  `HG_ASSERT(a_sched_rsp_follows, clk_i, rst_ni, access && !commit_valid_o |=> rsp_valid_o)
  `HG_ASSERT(a_sched_entry_held, clk_i, rst_ni,
             entry_req_valid_o && !entry_req_ready_i |=> entry_req_valid_o && $stable(entry_req_o))

endmodule
