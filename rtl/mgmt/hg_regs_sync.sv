module hg_regs_sync
  import hg_pkg::*;
  import hg_sync_pkg::*;
(
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic        req_valid_i,
    output logic        req_ready_o,
    // byte strobes are ignored, every write stores the whole word
    /* verilator lint_off UNUSEDSIGNAL */
    input  hg_reg_req_t req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        rsp_valid_o,
    output hg_reg_rsp_t rsp_o,
    input  logic        enable_i,
    output logic        write_refused_o,

    output hg_sync_cfg_t    cfg_o,
    output logic            config_write_o,
    input  hg_sync_status_t status_i,

    input logic                                   record_event_i,
    input hg_sync_reason_e                        record_reason_i,
    input logic                 [HG_MASTER_W-1:0] record_master_i,
    input logic                 [           31:0] record_offset_i,
    input hg_sync_close_event_t                   close_event_i,

    input  logic state_change_i,
    output logic sync_state_o
);

  `include "hg_assert.svh"

  localparam logic [3:0] REGION = 4'hB;
  localparam int unsigned REASONS = 6;
  localparam int unsigned CLOSE_KINDS = 4;

  // word offsets within the region
  localparam logic [5:0] REG_STATUS = 6'h00;
  localparam logic [5:0] REG_COLLECTION = 6'h01;
  localparam logic [5:0] REG_OFFSET = 6'h02;
  localparam logic [5:0] REG_RATE = 6'h03;
  localparam logic [5:0] REG_CYCLE_LEN = 6'h04;
  localparam logic [5:0] REG_CLOSE_DELAY = 6'h05;
  localparam logic [5:0] REG_WINDOW = 6'h06;
  localparam logic [5:0] REG_PRECISION = 6'h07;
  localparam logic [5:0] REG_LIMITS = 6'h08;
  localparam logic [5:0] REG_GAIN = 6'h09;
  localparam logic [5:0] REG_RATE_LIMIT = 6'h0A;
  localparam logic [5:0] REG_DROP_FIRST = 6'h10;
  localparam logic [5:0] REG_CLOSE_FIRST = 6'h18;
  localparam logic [5:0] REG_MASTER_FIRST = 6'h20;

  localparam hg_cycle_ns_t CYCLE_LEN_RESET = hg_cycle_ns_t'(50_000);
  localparam hg_cycle_ns_t CLOSE_DELAY_RESET = hg_cycle_ns_t'(10_000);
  localparam logic [HG_SYNC_WINDOW_W-1:0] WINDOW_RESET = HG_SYNC_WINDOW_W'(1_000);
  localparam logic [HG_SYNC_PRECISION_W-1:0] PRECISION_RESET = HG_SYNC_PRECISION_W'(16);
  localparam logic [HG_SYNC_CYCLES_W-1:0] MIN_MASTERS_RESET = HG_SYNC_CYCLES_W'(3);
  localparam logic [HG_SYNC_CYCLES_W-1:0] SYNC_CYCLES_RESET = HG_SYNC_CYCLES_W'(4);
  localparam logic [HG_SYNC_CYCLES_W-1:0] LOSS_CYCLES_RESET = HG_SYNC_CYCLES_W'(3);
  localparam logic [HG_SYNC_SHIFT_W-1:0] KP_SHIFT_RESET = HG_SYNC_SHIFT_W'(9);
  localparam logic [HG_SYNC_SHIFT_W-1:0] KI_SHIFT_RESET = HG_SYNC_SHIFT_W'(10);
  localparam logic [HG_SYNC_LIMIT_W-1:0] RATE_LIMIT_RESET = HG_SYNC_LIMIT_W'(24'h40_0000);

  // decode
  logic       access;
  logic       in_region;
  logic [5:0] word;
  logic       master_area;
  logic [2:0] master;
  logic [1:0] master_word;

  assign access      = req_valid_i && req_ready_o;
  assign in_region   = req_i.address[11:8] == REGION;
  assign word        = req_i.address[7:2];
  assign master_area = word >= REG_MASTER_FIRST;
  assign master      = word[4:2];
  assign master_word = word[1:0];

  // configuration
  hg_sync_cfg_t cfg_q;
  logic         config_write_q;
  logic         writable;
  logic         locked;

  always_comb begin
    writable = 1'b0;
    if (in_region) begin
      if (master_area) begin
        writable = master_word == 2'd0 || master_word == 2'd1;
      end else begin
        writable = word >= REG_CYCLE_LEN && word <= REG_RATE_LIMIT;
      end
    end
  end

  // The close points take about 70 cycles to follow a change of these two,
  // so they are refused while records are checked.
  assign locked = enable_i && in_region && !master_area
                  && (word == REG_CYCLE_LEN || word == REG_CLOSE_DELAY);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q.cycle_len   <= CYCLE_LEN_RESET;
      cfg_q.close_delay <= CLOSE_DELAY_RESET;
      cfg_q.window      <= WINDOW_RESET;
      cfg_q.precision   <= PRECISION_RESET;
      cfg_q.min_masters <= MIN_MASTERS_RESET;
      cfg_q.sync_cycles <= SYNC_CYCLES_RESET;
      cfg_q.loss_cycles <= LOSS_CYCLES_RESET;
      cfg_q.kp_shift    <= KP_SHIFT_RESET;
      cfg_q.ki_shift    <= KI_SHIFT_RESET;
      cfg_q.rate_limit  <= RATE_LIMIT_RESET;
      cfg_q.master      <= '0;
      config_write_q    <= 1'b0;
    end else begin
      config_write_q <= 1'b0;
      if (access && req_i.write && writable && !locked) begin
        if (master_area) begin
          if (master_word == 2'd0) begin
            cfg_q.master[master].enable <= req_i.wdata[0];
            cfg_q.master[master].port   <= req_i.wdata[7:4];
            cfg_q.master[master].stream <= req_i.wdata[27:16];
          end else begin
            cfg_q.master[master].delay <= req_i.wdata;
          end
        end else begin
          case (word)
            REG_CYCLE_LEN: begin
              cfg_q.cycle_len <= req_i.wdata[HG_CYCLE_NS_W-1:0];
              config_write_q  <= 1'b1;
            end
            REG_CLOSE_DELAY: begin
              cfg_q.close_delay <= req_i.wdata[HG_CYCLE_NS_W-1:0];
              config_write_q    <= 1'b1;
            end
            REG_WINDOW:    cfg_q.window <= req_i.wdata[HG_SYNC_WINDOW_W-1:0];
            REG_PRECISION: cfg_q.precision <= req_i.wdata[HG_SYNC_PRECISION_W-1:0];
            REG_LIMITS: begin
              cfg_q.min_masters <= req_i.wdata[3:0];
              cfg_q.sync_cycles <= req_i.wdata[11:8];
              cfg_q.loss_cycles <= req_i.wdata[19:16];
            end
            REG_GAIN: begin
              cfg_q.kp_shift <= req_i.wdata[4:0];
              cfg_q.ki_shift <= req_i.wdata[12:8];
            end
            default: cfg_q.rate_limit <= req_i.wdata[HG_SYNC_LIMIT_W-1:0];
          endcase
        end
      end
    end
  end

  // counters
  logic [    REASONS-1:0][31:0] drop_count_q;
  logic [CLOSE_KINDS-1:0][31:0] close_count_q;
  logic [ HG_MASTERS-1:0][31:0] accepted_count_q;
  logic [ HG_MASTERS-1:0][31:0] master_offset_q;
  logic [CLOSE_KINDS-1:0]       close_kind;

  assign close_kind = {
    close_event_i.step, close_event_i.spread, close_event_i.short_count, close_event_i.closed
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_count_q     <= '0;
      close_count_q    <= '0;
      accepted_count_q <= '0;
      master_offset_q  <= '0;
    end else begin
      if (record_event_i) begin
        if (record_reason_i == HG_SYNC_ACCEPTED) begin
          accepted_count_q[record_master_i] <= accepted_count_q[record_master_i] + 1'b1;
          master_offset_q[record_master_i]  <= record_offset_i;
        end else begin
          drop_count_q[32'(record_reason_i)-1] <= drop_count_q[32'(record_reason_i)-1] + 1'b1;
        end
      end
      for (int kind = 0; kind < CLOSE_KINDS; kind++) begin
        if (close_kind[kind]) begin
          close_count_q[kind] <= close_count_q[kind] + 1'b1;
        end
      end
    end
  end

  // read data
  logic [31:0] read_data;
  logic        read_hit;

  always_comb begin
    read_data = '0;
    read_hit  = in_region;
    if (master_area) begin
      case (master_word)
        2'd0: begin
          read_data[0]     = cfg_q.master[master].enable;
          read_data[7:4]   = cfg_q.master[master].port;
          read_data[27:16] = cfg_q.master[master].stream;
        end
        2'd1:    read_data = cfg_q.master[master].delay;
        2'd2:    read_data = accepted_count_q[master];
        default: read_data = master_offset_q[master];
      endcase
    end else if (word >= REG_DROP_FIRST && word < REG_DROP_FIRST + 6'(REASONS)) begin
      read_data = drop_count_q[word-REG_DROP_FIRST];
    end else if (word >= REG_CLOSE_FIRST && word < REG_CLOSE_FIRST + 6'(CLOSE_KINDS)) begin
      read_data = close_count_q[word-REG_CLOSE_FIRST];
    end else begin
      case (word)
        REG_STATUS: begin
          read_data[1:0]   = status_i.state;
          read_data[2]     = status_i.synced;
          read_data[7:4]   = status_i.count;
          read_data[11:8]  = status_i.good;
          read_data[15:12] = status_i.bad;
        end
        REG_COLLECTION:  read_data = status_i.collection;
        REG_OFFSET:      read_data = status_i.offset;
        REG_RATE:        read_data = status_i.rate;
        REG_CYCLE_LEN:   read_data = 32'(cfg_q.cycle_len);
        REG_CLOSE_DELAY: read_data = 32'(cfg_q.close_delay);
        REG_WINDOW:      read_data = 32'(cfg_q.window);
        REG_PRECISION:   read_data = 32'(cfg_q.precision);
        REG_LIMITS: begin
          read_data[3:0]   = cfg_q.min_masters;
          read_data[11:8]  = cfg_q.sync_cycles;
          read_data[19:16] = cfg_q.loss_cycles;
        end
        REG_GAIN: begin
          read_data[4:0]  = cfg_q.kp_shift;
          read_data[12:8] = cfg_q.ki_shift;
        end
        REG_RATE_LIMIT:  read_data = 32'(cfg_q.rate_limit);
        default:         read_hit = 1'b0;
      endcase
    end
  end

  // one response per request, in the next cycle
  logic        rsp_valid_q;
  hg_reg_rsp_t rsp_q;
  logic        refused_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_q       <= '0;
      refused_q   <= 1'b0;
    end else begin
      rsp_valid_q <= access;
      refused_q   <= access && req_i.write && locked;
      if (access) begin
        rsp_q.error <= req_i.write ? !writable || locked : !read_hit;
        rsp_q.rdata <= (req_i.write || !read_hit) ? '0 : read_data;
      end
    end
  end

  logic sync_state_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_state_q <= 1'b0;
    end else begin
      sync_state_q <= state_change_i;
    end
  end

  assign req_ready_o     = 1'b1;
  assign rsp_valid_o     = rsp_valid_q;
  assign rsp_o           = rsp_q;
  assign write_refused_o = refused_q;
  assign cfg_o           = cfg_q;
  assign config_write_o  = config_write_q;
  assign sync_state_o    = sync_state_q;

  `HG_ASSERT(a_sync_one_rsp, clk_i, rst_ni, req_valid_i && req_ready_o |=> rsp_valid_o)
  `HG_ASSERT(a_locked_cycle_len, clk_i, rst_ni, access && req_i.write && locked |=> $stable
                                                (cfg_q.cycle_len))
  `HG_ASSERT(a_locked_close_delay, clk_i, rst_ni, access && req_i.write && locked |=> $stable
                                                  (cfg_q.close_delay))
  `HG_ASSERT(a_reason_counted, clk_i, rst_ni, record_event_i |-> 32'(record_reason_i) <= REASONS)

endmodule
