module hg_reg_bridge
  import hg_pkg::*;
#(
    parameter int unsigned BLOCKS = 2,
    parameter logic [BLOCKS-1:0][7:0] REGION = '0,
    localparam int unsigned BLOCK_W = (BLOCKS > 1) ? $clog2(BLOCKS) : 1
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic        write_valid_i,
    input  logic [15:2] write_addr_i,
    input  logic [31:0] write_data_i,
    input  logic [ 3:0] write_strb_i,
    output logic        write_hit_o,
    output logic        write_done_o,
    output logic        write_error_o,
    input  logic        read_valid_i,
    input  logic [15:2] read_addr_i,
    output logic        read_hit_o,
    output logic        read_done_o,
    output logic [31:0] read_data_o,
    output logic        read_error_o,

    output logic        [BLOCKS-1:0] req_valid_o,
    input  logic        [BLOCKS-1:0] req_ready_i,
    output hg_reg_req_t              req_o,
    input  logic        [BLOCKS-1:0] rsp_valid_i,
    input  hg_reg_rsp_t [BLOCKS-1:0] rsp_i
);

  `include "hg_assert.svh"

  typedef enum logic [1:0] {
    BRIDGE_IDLE,
    BRIDGE_REQUEST,
    BRIDGE_WAIT,
    BRIDGE_DONE
  } bridge_state_e;

  // region lookup on the upper address byte
  logic               write_hit;
  logic               read_hit;
  logic [BLOCK_W-1:0] write_block;
  logic [BLOCK_W-1:0] read_block;

  always_comb begin
    write_hit   = 1'b0;
    read_hit    = 1'b0;
    write_block = '0;
    read_block  = '0;
    for (int block = 0; block < BLOCKS; block++) begin
      if (write_addr_i[15:8] == REGION[block]) begin
        write_hit   = 1'b1;
        write_block = BLOCK_W'(block);
      end
      if (read_addr_i[15:8] == REGION[block]) begin
        read_hit   = 1'b1;
        read_block = BLOCK_W'(block);
      end
    end
  end

  assign write_hit_o = write_hit;
  assign read_hit_o  = read_hit;

  // one access at a time, a read and a write that both wait take turns
  bridge_state_e               state_q;
  logic                        owner_write_q;
  logic                        last_write_q;
  logic          [BLOCK_W-1:0] block_q;
  hg_reg_req_t                 req_q;
  hg_reg_rsp_t                 rsp_q;
  logic                        write_waiting;
  logic                        read_waiting;
  logic                        take_write;

  assign write_waiting = write_valid_i && write_hit;
  assign read_waiting  = read_valid_i && read_hit;
  assign take_write    = write_waiting && (!read_waiting || !last_write_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= BRIDGE_IDLE;
      owner_write_q <= 1'b0;
      last_write_q  <= 1'b0;
      block_q       <= '0;
      req_q         <= '0;
      rsp_q         <= '0;
    end else begin
      unique case (state_q)
        BRIDGE_IDLE: begin
          if (write_waiting || read_waiting) begin
            state_q       <= BRIDGE_REQUEST;
            owner_write_q <= take_write;
            last_write_q  <= take_write;
            block_q       <= take_write ? write_block : read_block;
            req_q.write   <= take_write;
            req_q.address <= take_write ? {write_addr_i[11:2], 2'b00} : {read_addr_i[11:2], 2'b00};
            req_q.wdata   <= take_write ? write_data_i : '0;
            req_q.wstrb   <= take_write ? write_strb_i : '0;
          end
        end
        BRIDGE_REQUEST: begin
          if (req_ready_i[block_q]) begin
            state_q <= BRIDGE_WAIT;
          end
        end
        BRIDGE_WAIT: begin
          if (rsp_valid_i[block_q]) begin
            state_q <= BRIDGE_DONE;
            rsp_q   <= rsp_i[block_q];
          end
        end
        BRIDGE_DONE: state_q <= BRIDGE_IDLE;
        default: state_q <= BRIDGE_IDLE;
      endcase
    end
  end

  always_comb begin
    req_valid_o = '0;
    if (state_q == BRIDGE_REQUEST) begin
      req_valid_o[block_q] = 1'b1;
    end
  end

  assign req_o         = req_q;
  assign write_done_o  = (state_q == BRIDGE_DONE) && owner_write_q;
  assign write_error_o = rsp_q.error;
  assign read_done_o   = (state_q == BRIDGE_DONE) && !owner_write_q;
  assign read_data_o   = rsp_q.error ? '0 : rsp_q.rdata;
  assign read_error_o  = rsp_q.error;

  // checks
  logic rsp_expected;

  always_comb begin
    rsp_expected = 1'b1;
    for (int block = 0; block < BLOCKS; block++) begin
      if (rsp_valid_i[block] && !(state_q == BRIDGE_WAIT && block_q == BLOCK_W'(block))) begin
        rsp_expected = 1'b0;
      end
    end
  end

  `HG_INVARIANT(a_bridge_rsp_expected, clk_i, rst_ni, rsp_expected)
  `HG_INVARIANT(a_bridge_done_owned, clk_i, rst_ni, !write_done_o || write_valid_i && write_hit)
  `HG_INVARIANT(a_bridge_read_owned, clk_i, rst_ni, !read_done_o || read_valid_i && read_hit)
  `HG_ASSERT(a_bridge_req_held, clk_i, rst_ni, (req_valid_o & ~req_ready_i) != '0 |=> $stable
                                               (req_valid_o) && $stable(req_o))

endmodule
