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

    input  hg_timebus_t timebus_i,
    output logic        time_set_valid_o,
    output hg_ns_t      time_set_ns_o,

    output logic       control_valid_o,
    output logic       control_active_bank_o,
    output logic       control_started_o,
    input  logic       active_bank_i,
    input  logic       schedule_started_i,
    input  logic [1:0] bank_writable_i,
    output logic [1:0] bank_written_o,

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
    input logic [HG_CELL_W:0] lost_cells_i,

    output logic        sched_req_valid_o,
    input  logic        sched_req_ready_i,
    output hg_reg_req_t sched_req_o,
    input  logic        sched_rsp_valid_i,
    input  hg_reg_rsp_t sched_rsp_i,
    output logic        sync_req_valid_o,
    input  logic        sync_req_ready_i,
    output hg_reg_req_t sync_req_o,
    input  logic        sync_rsp_valid_i,
    input  hg_reg_rsp_t sync_rsp_i,

    input logic sched_write_refused_i,
    input logic validate_done_i,
    input logic commit_activated_i,
    input logic commit_refused_i,
    input logic sync_state_i
);

  `include "hg_assert.svh"

  localparam logic [31:0] BLOCK_ID = 32'h4847_5445;
  localparam int unsigned IRQ_W = 17;
  localparam int unsigned IRQ_CELLS_LOST = 8;
  localparam int unsigned IRQ_QUEUE_DISCARD = 9;
  localparam int unsigned IRQ_TBL_DONE = 10;
  localparam int unsigned IRQ_WRITE_REFUSED = 11;
  localparam int unsigned IRQ_INJECT_DONE = 12;
  localparam int unsigned IRQ_VALIDATE_DONE = 13;
  localparam int unsigned IRQ_COMMIT_ACTIVATED = 14;
  localparam int unsigned IRQ_COMMIT_REFUSED = 15;
  localparam int unsigned IRQ_SYNC_STATE = 16;

  localparam logic [7:0] REGION_SCHEDULE = 8'h0A;
  localparam logic [7:0] REGION_SYNC = 8'h0B;

  typedef enum logic [3:0] {
    REG_NONE,
    REG_ID,
    REG_STATUS,
    REG_CONTROL,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_FREE_CELLS,
    REG_FREE_CELLS_MIN,
    REG_LOST_CELLS,
    REG_ECC_INJECT,
    REG_ECC_CLEAR,
    REG_ECC_CORR_COUNT,
    REG_ECC_UNCORR_COUNT,
    REG_ECC_FIRST,
    REG_ECC_LAST
  } reg_e;

  typedef struct packed {
    reg_e       id;
    logic [1:0] ram;
  } reg_sel_t;

  // global registers at 0x0000, ecc logs at 0x0700
  function automatic reg_sel_t decode(logic [15:2] address);
    reg_sel_t sel;
    sel     = '0;
    sel.ram = address[6:5];
    unique case (address)
      14'h0000: sel.id = REG_ID;
      14'h0001: sel.id = REG_STATUS;
      14'h0002: sel.id = REG_CONTROL;
      14'h0003: sel.id = REG_FREE_CELLS_MIN;
      14'h0004: sel.id = REG_IRQ_STATUS;
      14'h0005: sel.id = REG_IRQ_ENABLE;
      14'h0006: sel.id = REG_FREE_CELLS;
      14'h0007: sel.id = REG_LOST_CELLS;
      14'h0018: sel.id = REG_ECC_INJECT;
      14'h0019: sel.id = REG_ECC_CLEAR;
      default:  sel.id = REG_NONE;
    endcase
    if (address[15:7] == 9'h00E && address[4] == 1'b0) begin
      unique case (address[3:2])
        2'd0: sel.id = REG_ECC_CORR_COUNT;
        2'd1: sel.id = REG_ECC_UNCORR_COUNT;
        2'd2: sel.id = REG_ECC_FIRST;
        default: sel.id = REG_ECC_LAST;
      endcase
    end
    return sel;
  endfunction

  // units of the register file
  logic                                               read_in_map;
  logic                                               write_in_map;
  logic                                               read_done;
  logic                                               write_done;
  logic                                               core_read_hit;
  logic                                               core_write_hit;
  logic                                               config_read_hit;
  logic                                               config_write_hit;
  logic                                               config_write_error;
  logic          [        31:0]                       config_read_data;
  logic                                               config_refused;
  logic                                               time_read_hit;
  logic                                               time_write_hit;
  logic                                               time_write_error;
  logic          [        31:0]                       time_read_data;
  logic                                               access_read_hit;
  logic                                               access_write_hit;
  logic                                               access_write_error;
  logic          [        31:0]                       access_read_data;
  logic                                               access_read_wait;
  logic                                               access_write_wait;
  logic                                               bridge_read_hit;
  logic                                               bridge_write_hit;
  logic                                               bridge_read_done;
  logic                                               bridge_write_done;
  logic          [        31:0]                       bridge_read_data;
  logic                                               bridge_read_error;
  logic                                               bridge_write_error;

  hg_vid_t       [HG_PORTS-1:0]                       default_vid;
  logic          [HG_PORTS-1:0][           1:0][15:0] drr_quantum;
  hg_rate_cfg_t  [         1:0][  HG_PORTS-1:0]       be_rate;
  hg_share_cfg_t [HG_PORTS-1:0][HG_CLASSES-1:0]       share;
  hg_cycle_ns_t                                       cycle_len;
  logic          [        63:0]                       increment;

  assign read_in_map  = (read_addr_i[15:12] == 4'h0);
  assign write_in_map = (write_addr_i[15:12] == 4'h0);

  hg_regs_config u_config (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_i        (write_done && write_in_map),
      .write_addr_i   (write_addr_i[11:2]),
      .write_data_i   (write_data_i),
      .write_strb_i   (write_strb_i),
      .write_hit_o    (config_write_hit),
      .write_error_o  (config_write_error),
      .read_i         (read_done && read_in_map),
      .read_addr_i    (read_addr_i[11:2]),
      .read_hit_o     (config_read_hit),
      .read_data_o    (config_read_data),
      .arrival_i      (arrival_i),
      .bank_writable_i(bank_writable_i),
      .bank_written_o (bank_written_o),
      .refused_o      (config_refused),
      .default_vid_o  (default_vid),
      .drr_quantum_o  (drr_quantum),
      .be_rate_o      (be_rate),
      .share_o        (share)
  );

  hg_regs_time u_time (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .write_i         (write_done && write_in_map),
      .write_addr_i    (write_addr_i[11:2]),
      .write_data_i    (write_data_i),
      .write_strb_i    (write_strb_i),
      .write_hit_o     (time_write_hit),
      .write_error_o   (time_write_error),
      .read_i          (read_done && read_in_map),
      .read_addr_i     (read_addr_i[11:2]),
      .read_hit_o      (time_read_hit),
      .read_data_o     (time_read_data),
      .timebus_i       (timebus_i),
      .cycle_len_o     (cycle_len),
      .increment_o     (increment),
      .time_set_valid_o(time_set_valid_o),
      .time_set_ns_o   (time_set_ns_o)
  );

  hg_regs_access #(
      .STREAMS(STREAMS)
  ) u_access (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .write_i         (write_done && write_in_map),
      .write_addr_i    (write_addr_i[11:2]),
      .write_data_i    (write_data_i),
      .write_strb_i    (write_strb_i),
      .write_hit_o     (access_write_hit),
      .write_error_o   (access_write_error),
      .write_wait_o    (access_write_wait),
      .read_addr_i     (read_addr_i[11:2]),
      .read_hit_o      (access_read_hit),
      .read_data_o     (access_read_data),
      .read_wait_o     (access_read_wait),
      .table_start_o   (table_start_o),
      .table_command_o (table_command_o),
      .table_busy_i    (table_busy_i),
      .table_status_i  (table_status_i),
      .table_stream_i  (table_stream_i),
      .table_result_i  (table_result_i),
      .select_valid_o  (select_valid_o),
      .select_block_o  (select_block_o),
      .select_row_o    (select_row_o),
      .counter_busy_i  (counter_busy_i),
      .counter_frames_i(counter_frames_i),
      .counter_bytes_i (counter_bytes_i),
      .counter_drops_i (counter_drops_i)
  );

  // schedule and sync register blocks
  logic        [1:0] sub_req_valid;
  logic        [1:0] sub_req_ready;
  hg_reg_req_t       sub_req;
  logic        [1:0] sub_rsp_valid;
  hg_reg_rsp_t [1:0] sub_rsp;

  hg_reg_bridge #(
      .BLOCKS(2),
      .REGION({REGION_SYNC, REGION_SCHEDULE})
  ) u_bridge (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .write_valid_i(write_valid_i),
      .write_addr_i (write_addr_i[15:2]),
      .write_data_i (write_data_i),
      .write_strb_i (write_strb_i),
      .write_hit_o  (bridge_write_hit),
      .write_done_o (bridge_write_done),
      .write_error_o(bridge_write_error),
      .read_valid_i (read_valid_i),
      .read_addr_i  (read_addr_i[15:2]),
      .read_hit_o   (bridge_read_hit),
      .read_done_o  (bridge_read_done),
      .read_data_o  (bridge_read_data),
      .read_error_o (bridge_read_error),
      .req_valid_o  (sub_req_valid),
      .req_ready_i  (sub_req_ready),
      .req_o        (sub_req),
      .rsp_valid_i  (sub_rsp_valid),
      .rsp_i        (sub_rsp)
  );

  assign sched_req_valid_o = sub_req_valid[0];
  assign sched_req_o       = sub_req;
  assign sync_req_valid_o  = sub_req_valid[1];
  assign sync_req_o        = sub_req;
  assign sub_req_ready     = {sync_req_ready_i, sched_req_ready_i};
  assign sub_rsp_valid     = {sync_rsp_valid_i, sched_rsp_valid_i};
  assign sub_rsp           = {sync_rsp_i, sched_rsp_i};

  // core registers
  logic                   sync_enable_q;
  logic     [  IRQ_W-1:0] irq_status_q;
  logic     [  IRQ_W-1:0] irq_enable_q;
  logic                   irq_q;
  logic     [        3:0] inject_arm_q;
  logic                   inject_double_q;
  logic     [HG_CELL_W:0] lost_cells_q;
  logic     [HG_CELL_W:0] free_cells_min_q;

  // read side
  reg_sel_t               read_sel;
  logic     [       31:0] core_read_data;
  logic     [       31:0] unit_read_data;

  assign read_sel      = decode(read_addr_i[15:2]);
  assign core_read_hit = (read_sel.id != REG_NONE);

  always_comb begin
    core_read_data = '0;
    unique case (read_sel.id)
      REG_ID:               core_read_data = BLOCK_ID;
      REG_STATUS: begin
        core_read_data = {
          27'd0, counter_busy_i, table_busy_i, timebus_i.cycle_valid, timebus_i.synced, init_done_i
        };
      end
      REG_CONTROL: begin
        core_read_data = {29'd0, schedule_started_i, active_bank_i, sync_enable_q};
      end
      REG_IRQ_STATUS:       core_read_data = 32'(irq_status_q);
      REG_IRQ_ENABLE:       core_read_data = 32'(irq_enable_q);
      REG_FREE_CELLS:       core_read_data = 32'(free_cells_i);
      REG_FREE_CELLS_MIN:   core_read_data = 32'(free_cells_min_q);
      REG_LOST_CELLS:       core_read_data = 32'(lost_cells_i);
      REG_ECC_INJECT:       core_read_data = {23'd0, inject_double_q, 4'd0, inject_arm_q};
      REG_ECC_CORR_COUNT:   core_read_data = ecc_correctable_count_i[read_sel.ram];
      REG_ECC_UNCORR_COUNT: core_read_data = ecc_uncorrectable_count_i[read_sel.ram];
      REG_ECC_FIRST:        core_read_data = ecc_first_i[read_sel.ram];
      REG_ECC_LAST:         core_read_data = ecc_last_i[read_sel.ram];
      default:              ;
    endcase
  end

  assign unit_read_data = core_read_data | config_read_data | time_read_data | access_read_data;

  always_comb begin
    if (bridge_read_hit) begin
      read_ready_o = bridge_read_done;
      read_data_o  = bridge_read_data;
      read_error_o = bridge_read_error;
    end else begin
      read_ready_o = !(read_in_map && access_read_wait);
      read_data_o = read_in_map ? unit_read_data : '0;
      read_error_o = !(read_in_map && (core_read_hit || config_read_hit || time_read_hit
                                       || access_read_hit));
    end
  end

  assign read_done = read_valid_i && read_ready_o;

  // write side
  // writes ignore the ecc ram index
  /* verilator lint_off UNUSEDSIGNAL */
  reg_sel_t        write_sel;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [31:0] write_mask;
  logic     [31:0] write_bits;
  logic            write_error;
  logic            bus_write_error;
  logic            write_fire;

  assign write_sel = decode(write_addr_i[15:2]);
  assign write_mask = {
    {8{write_strb_i[3]}}, {8{write_strb_i[2]}}, {8{write_strb_i[1]}}, {8{write_strb_i[0]}}
  };
  assign write_bits = write_data_i & write_mask;
  assign core_write_hit = (write_sel.id != REG_NONE);

  always_comb begin
    write_error = 1'b0;
    unique case (write_sel.id)
      REG_ID, REG_STATUS, REG_FREE_CELLS, REG_LOST_CELLS, REG_ECC_CORR_COUNT,
      REG_ECC_UNCORR_COUNT, REG_ECC_FIRST, REG_ECC_LAST: begin
        write_error = 1'b1;
      end
      default: ;
    endcase
  end

  always_comb begin
    if (bridge_write_hit) begin
      write_ready_o   = bridge_write_done;
      bus_write_error = bridge_write_error;
    end else begin
      write_ready_o = !(write_in_map && access_write_wait);
      bus_write_error = !(write_in_map && (core_write_hit || config_write_hit || time_write_hit
                                           || access_write_hit))
                        || write_error || config_write_error || time_write_error
                        || access_write_error;
    end
  end

  assign write_error_o = bus_write_error;
  assign write_done    = write_valid_i && write_ready_o && !bridge_write_hit;
  assign write_fire    = write_done && write_in_map && core_write_hit && !write_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_enable_q <= 1'b0;
      irq_enable_q  <= '0;
    end else if (write_fire) begin
      unique case (write_sel.id)
        REG_CONTROL: begin
          if (write_strb_i[0]) begin
            sync_enable_q <= write_data_i[0];
          end
        end
        REG_IRQ_ENABLE: begin
          irq_enable_q <= IRQ_W'((32'(irq_enable_q) & ~write_mask) | write_bits);
        end
        default: ;
      endcase
    end
  end

  // bank selection and start go to the reconfiguration controller
  assign control_valid_o       = write_fire && write_sel.id == REG_CONTROL && write_strb_i[0];
  assign control_active_bank_o = write_data_i[1];
  assign control_started_o     = write_data_i[2];

  // low-water mark of the free count, loaded with the count on any write
  logic free_cells_clear;

  assign free_cells_clear = write_fire && write_sel.id == REG_FREE_CELLS_MIN;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_cells_min_q <= (HG_CELL_W + 1)'(HG_CELLS);
    end else if (free_cells_clear || free_cells_i < free_cells_min_q) begin
      free_cells_min_q <= free_cells_i;
    end
  end

  // error injection
  logic [3:0] inject_set;

  assign inject_set  = (write_fire && write_sel.id == REG_ECC_INJECT) ? write_bits[3:0] : '0;
  assign ecc_clear_o = (write_fire && write_sel.id == REG_ECC_CLEAR) ? write_bits[3:0] : '0;

  // The units hold their own arm and take it from a one-cycle pulse. The
  // level stays here for the read-back until the unit reports the write,
  // because a level would arm the unit again for writes that follow closely.
  logic [3:0] inject_pulse_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_arm_q    <= '0;
      inject_pulse_q  <= '0;
      inject_double_q <= 1'b0;
    end else begin
      inject_arm_q   <= (inject_arm_q & ~inject_done_i) | inject_set;
      inject_pulse_q <= inject_set;
      if (write_fire && write_sel.id == REG_ECC_INJECT && write_strb_i[1]) begin
        inject_double_q <= write_data_i[8];
      end
    end
  end

  assign inject_arm_o    = inject_pulse_q;
  assign inject_double_o = inject_double_q;

  // interrupts
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;

  always_comb begin
    irq_set                       = '0;
    irq_set[3:0]                  = ecc_uncorrectable_i;
    irq_set[7:4]                  = ecc_correctable_i;
    irq_set[IRQ_CELLS_LOST]       = (lost_cells_i > lost_cells_q);
    irq_set[IRQ_QUEUE_DISCARD]    = queue_discard_i;
    irq_set[IRQ_TBL_DONE]         = table_done_i;
    irq_set[IRQ_WRITE_REFUSED]    = config_refused || table_refused_i || sched_write_refused_i;
    irq_set[IRQ_INJECT_DONE]      = (inject_done_i & inject_arm_q) != '0;
    irq_set[IRQ_VALIDATE_DONE]    = validate_done_i;
    irq_set[IRQ_COMMIT_ACTIVATED] = commit_activated_i;
    irq_set[IRQ_COMMIT_REFUSED]   = commit_refused_i;
    irq_set[IRQ_SYNC_STATE]       = sync_state_i;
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

  // configuration out, the bank fields come from the reconfiguration controller
  always_comb begin
    cfg_o.default_vid      = default_vid;
    cfg_o.be_rate          = be_rate;
    cfg_o.drr_quantum      = drr_quantum;
    cfg_o.share            = share;
    cfg_o.cycle_len_ns     = cycle_len;
    cfg_o.increment        = increment;
    cfg_o.sync_enable      = sync_enable_q;
    cfg_o.active_bank      = active_bank_i;
    cfg_o.schedule_started = schedule_started_i;
  end

  `HG_INVARIANT(a_regs_one_access, clk_i, rst_ni, !(write_fire && bus_write_error))
  `HG_ASSERT(a_free_cells_min_follows, clk_i, rst_ni, 1'b1 |=> free_cells_min_q <= $past
                                                      (free_cells_i))
  `HG_INVARIANT(a_regs_one_unit_read, clk_i, rst_ni, $onehot0({core_read_hit, config_read_hit,
                                                               time_read_hit, access_read_hit,
                                                               bridge_read_hit}))
  `HG_INVARIANT(a_regs_one_unit_write, clk_i, rst_ni, $onehot0({core_write_hit, config_write_hit,
                                                                time_write_hit, access_write_hit,
                                                                bridge_write_hit}))

endmodule
