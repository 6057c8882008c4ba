module hg_slot_pipeline
  import hg_pkg::*;
#(
    parameter int unsigned STREAMS = HG_STREAMS
) (
    input  logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input  logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    output logic init_done_o,

    input  logic          enq_valid_i,
    input  hg_stream_t    enq_stream_i,
    input  hg_cell_t      enq_handle_i,
    input  hg_len_t       enq_length_i,
    input  logic          enq_sync_i,
    input  hg_cycle_num_t enq_target_i,
    output logic          enq_rsp_valid_o,
    output logic          enq_refused_o,

    input  logic         req_valid_i,
    input  hg_slot_req_t req_i,
    output logic         rsp_valid_o,
    output hg_slot_rsp_t rsp_o
);

  `include "hg_assert.svh"

  localparam int unsigned ADDR_W = (STREAMS > 1) ? $clog2(STREAMS) : 1;
  localparam int unsigned WAITING = 4;
  localparam int unsigned WAITING_W = $clog2(WAITING);

  typedef logic [ADDR_W-1:0] address_t;

  typedef struct packed {
    hg_cell_t      handle;
    hg_len_t       length;
    logic          is_sync;
    hg_cycle_num_t target_cycle;
  } frame_t;

  typedef struct packed {
    logic [1:0] frames;
    frame_t     newer;
    frame_t     older;
  } slot_t;

  typedef enum logic [1:0] {
    OP_PEEK  = 2'd0,
    OP_TAKE  = 2'd1,
    OP_SCRUB = 2'd2,
    OP_ENQ   = 2'd3
  } op_e;

  // dispatcher requests wait while an admission enqueue holds the pipeline
  hg_slot_req_t                 waiting_q       [WAITING];
  logic         [WAITING_W-1:0] waiting_read_q;
  logic         [WAITING_W-1:0] waiting_write_q;
  logic         [  WAITING_W:0] waiting_fill_q;
  logic                         waiting_push;
  logic                         waiting_pop;
  hg_slot_req_t                 request;
  logic                         request_go;

  assign request      = (waiting_fill_q != '0) ? waiting_q[waiting_read_q] : req_i;
  assign request_go   = !enq_valid_i && ((waiting_fill_q != '0) || req_valid_i);
  assign waiting_pop  = request_go && (waiting_fill_q != '0);
  assign waiting_push = req_valid_i && !(request_go && (waiting_fill_q == '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_read_q  <= '0;
      waiting_write_q <= '0;
      waiting_fill_q  <= '0;
    end else begin
      waiting_fill_q <= waiting_fill_q + (WAITING_W + 1)'(waiting_push)
                      - (WAITING_W + 1)'(waiting_pop);
      if (waiting_push) begin
        waiting_write_q <= waiting_write_q + 1'b1;
      end
      if (waiting_pop) begin
        waiting_read_q <= waiting_read_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (waiting_push) begin
      waiting_q[waiting_write_q] <= req_i;
    end
  end

  // read stage
  logic          read_valid;
  op_e           read_op;
  address_t      read_stream;
  logic          modify_valid_q;
  op_e           modify_op_q;
  address_t      modify_stream_q;
  hg_cycle_num_t modify_cycle_q;
  frame_t        modify_frame_q;

  assign read_valid  = enq_valid_i || request_go;
  assign read_stream = enq_valid_i ? address_t'(enq_stream_i) : address_t'(request.stream);

  always_comb begin
    read_op = OP_ENQ;
    if (!enq_valid_i) begin
      case (request.op)
        HG_SLOT_PEEK:  read_op = OP_PEEK;
        HG_SLOT_TAKE:  read_op = OP_TAKE;
        HG_SLOT_SCRUB: read_op = OP_SCRUB;
        default:       read_op = OP_PEEK;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      modify_valid_q <= 1'b0;
    end else begin
      modify_valid_q <= read_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    modify_op_q <= read_op;
    modify_stream_q <= read_stream;
    modify_cycle_q <= request.cycle;
    modify_frame_q <= '{
        handle: enq_handle_i,
        length: enq_length_i,
        is_sync: enq_sync_i,
        target_cycle: enq_target_i
    };
  end

  // slot RAM and the initialization sweep
  logic     ram_write;
  address_t ram_write_address;
  slot_t    ram_write_data;
  slot_t    ram_read_data;
  logic     init_done_q;
  address_t init_stream_q;

  hg_ram_1r1w #(
      .DEPTH(STREAMS),
      .WIDTH($bits(slot_t))
  ) u_slot_ram (
      .clk_i    (clk_i),
      .wr_en_i  (ram_write),
      .wr_addr_i(ram_write_address),
      .wr_data_i(ram_write_data),
      .rd_en_i  (read_valid),
      .rd_addr_i(read_stream),
      .rd_data_o(ram_read_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q   <= 1'b0;
      init_stream_q <= '0;
    end else if (!init_done_q) begin
      init_stream_q <= init_stream_q + 1'b1;
      if (init_stream_q == address_t'(STREAMS - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  // modify stage
  //
  // The RAM word misses the writes of the two operations ahead, the one in
  // the write stage and the one that landed in the cycle of this read, so
  // their words replace it when they wrote the same stream. The streams are
  // compared in the read stage, which keeps the compare off the target
  // compare path.
  logic          write_valid_q;
  address_t      write_stream_q;
  slot_t         write_slot_q;
  logic          bypass_valid_q;
  address_t      bypass_stream_q;
  slot_t         bypass_slot_q;
  logic          same_as_write_q;
  logic          same_as_bypass_q;
  logic          from_write;
  logic          from_bypass;
  logic          held;
  slot_t         held_slot;
  hg_cycle_num_t held_target;
  hg_cycle_num_t ram_target;
  slot_t         slot;
  slot_t         slot_d;
  logic          slot_write;
  logic          due_ram;
  logic          due_held;
  logic          late_ram;
  logic          late_held;
  logic          due;
  logic          late;
  logic          refused;
  logic          taken;

  always_ff @(posedge clk_i) begin
    same_as_write_q  <= read_stream == modify_stream_q;
    same_as_bypass_q <= read_stream == write_stream_q;
  end

  assign from_write  = write_valid_q && same_as_write_q;
  assign from_bypass = bypass_valid_q && same_as_bypass_q;
  assign held        = from_write || from_bypass;
  assign held_slot   = from_write ? write_slot_q : bypass_slot_q;
  assign slot        = held ? held_slot : ram_read_data;

  // target compares on both sources before the select
  assign ram_target  = ram_read_data.older.target_cycle;
  assign held_target = held_slot.older.target_cycle;
  assign due_ram     = $signed(modify_cycle_q - ram_target) >= 0;
  assign due_held    = $signed(modify_cycle_q - held_target) >= 0;
  assign late_ram    = $signed(ram_target - modify_cycle_q) < 0;
  assign late_held   = $signed(held_target - modify_cycle_q) < 0;
  assign due         = held ? due_held : due_ram;
  assign late        = held ? late_held : late_ram;

  // The new word is formed for every enqueue and take, whatever the
  // outcome, and only slot_write depends on the target compares. The write
  // then leaves from registers a cycle later, and no path runs from the RAM
  // read data to its write port.
  always_comb begin
    slot_d     = slot;
    slot_write = 1'b0;
    refused    = 1'b0;
    taken      = 1'b0;
    unique case (modify_op_q)
      OP_ENQ: begin
        refused       = slot.frames == 2'd2;
        slot_write    = !refused;
        slot_d.frames = slot.frames + 1'b1;
        if (slot.frames == 2'd0) begin
          slot_d.older = modify_frame_q;
        end else begin
          slot_d.newer = modify_frame_q;
        end
      end
      OP_TAKE, OP_SCRUB: begin
        taken         = (slot.frames != 2'd0) && (due || modify_op_q == OP_SCRUB);
        slot_write    = taken;
        slot_d.frames = slot.frames - 1'b1;
        slot_d.older  = slot.newer;
      end
      OP_PEEK: begin
        taken = slot.frames != 2'd0;
      end
    endcase
  end

  // write stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q  <= 1'b0;
      bypass_valid_q <= 1'b0;
    end else begin
      write_valid_q  <= init_done_q && modify_valid_q && slot_write;
      bypass_valid_q <= write_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    write_stream_q  <= modify_stream_q;
    write_slot_q    <= slot_d;
    bypass_stream_q <= write_stream_q;
    bypass_slot_q   <= write_slot_q;
  end

  always_comb begin
    ram_write         = !init_done_q || write_valid_q;
    ram_write_address = init_done_q ? write_stream_q : init_stream_q;
    ram_write_data    = init_done_q ? write_slot_q : '0;
  end

  // responses
  logic         enq_rsp_valid_q;
  logic         enq_refused_q;
  logic         rsp_valid_q;
  hg_slot_rsp_t rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enq_rsp_valid_q <= 1'b0;
      enq_refused_q   <= 1'b0;
      rsp_valid_q     <= 1'b0;
    end else begin
      enq_rsp_valid_q <= modify_valid_q && (modify_op_q == OP_ENQ);
      enq_refused_q   <= modify_valid_q && (modify_op_q == OP_ENQ) && refused;
      rsp_valid_q     <= modify_valid_q && (modify_op_q != OP_ENQ);
    end
  end

  always_ff @(posedge clk_i) begin
    rsp_q <= '{
        present: taken,
        late: late && (slot.frames != 2'd0),
        handle: slot.older.handle,
        length: slot.older.length,
        is_sync: slot.older.is_sync,
        target_cycle: slot.older.target_cycle
    };
  end

  assign init_done_o     = init_done_q;
  assign enq_rsp_valid_o = enq_rsp_valid_q;
  assign enq_refused_o   = enq_refused_q;
  assign rsp_valid_o     = rsp_valid_q;
  assign rsp_o           = rsp_q;

  `HG_ASSERT_IMPLIES(no_operations_during_init, clk_i, rst_ni, !init_done_q,
                     !(enq_valid_i || req_valid_i))
  `HG_ASSERT_IMPLIES(waiting_no_overflow, clk_i, rst_ni, waiting_push,
                     (waiting_fill_q != (WAITING_W + 1)'(WAITING)) || waiting_pop)
  `HG_INVARIANT(slot_frames_in_range, clk_i, rst_ni, !modify_valid_q || (slot.frames != 2'd3))
  `HG_INVARIANT(same_as_write, clk_i, rst_ni,
                same_as_write_q == (write_stream_q == modify_stream_q))
  `HG_INVARIANT(same_as_bypass, clk_i, rst_ni,
                same_as_bypass_q == (bypass_stream_q == modify_stream_q))
  `HG_INVARIANT(written_frames_in_range, clk_i, rst_ni,
                !write_valid_q || (write_slot_q.frames != 2'd3))

endmodule
