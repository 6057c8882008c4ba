module hg_rc_policer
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

    input  logic [31:0] now_i,
    output logic        sweep_urgent_o,

    input logic              read_valid_i,
    input hg_stream_t        read_stream_i,
    input logic       [31:0] read_arrival_i,
    input logic       [31:0] read_jitter_i,
    input logic       [31:0] read_interval_i,

    input  logic check_i,
    output logic conform_o,
    input  logic update_i
);

  `include "hg_assert.svh"

  typedef struct packed {
    logic        idle;
    logic [31:0] next;
  } state_t;

  localparam int unsigned STATE_W = $bits(state_t);
  localparam int unsigned ADDR_W = (STREAMS > 1) ? $clog2(STREAMS) : 1;

  // a stream is swept idle once its next lies this far in the past, which
  // is longer than any admission delay and far short of the 2^31 ns wrap
  localparam int unsigned IDLE_AGE_BIT = 23;
  localparam int unsigned URGENT_WAIT = 8;

  typedef logic [ADDR_W-1:0] address_t;

  typedef enum logic [2:0] {
    SWEEP_INIT,
    SWEEP_READ,
    SWEEP_LAND,
    SWEEP_CHECK,
    SWEEP_WRITE
  } sweep_state_e;

  // RAM ports
  logic     write_valid_d;
  logic     write_valid_q;
  address_t write_address_d;
  address_t write_address_q;
  state_t   write_data_d;
  state_t   write_data_q;
  logic     ram_read;
  address_t ram_read_address;
  state_t   ram_read_data;
  state_t   ram_word_q;

  // writes reach the RAM from registers a cycle after they are decided, to
  // keep the policing arithmetic off the write port, and a read misses both
  // the write in flight and the one decided in its own cycle
  hg_ram_1r1w #(
      .DEPTH(STREAMS),
      .WIDTH(STATE_W)
  ) u_state_ram (
      .clk_i    (clk_i),
      .wr_en_i  (write_valid_q),
      .wr_addr_i(write_address_q),
      .wr_data_i(write_data_q),
      .rd_en_i  (ram_read),
      .rd_addr_i(ram_read_address),
      .rd_data_o(ram_read_data)
  );

  // The macro read and its row select take most of a cycle, so the read
  // word goes straight into a register and every select and compare on it
  // waits for the next cycle. The register holds the word read two cycles
  // before and serves for that one cycle.
  always_ff @(posedge clk_i) begin
    ram_word_q <= ram_read_data;
  end

  // policing of one state word
  typedef struct packed {
    logic   conform;
    state_t update;
  } verdict_t;

  function automatic verdict_t police(state_t state, logic [31:0] arrival,
                                      logic [31:0] arrival_jitter,
                                      logic [31:0] arrival_interval, logic [31:0] interval);
    logic     early;
    logic     behind;
    verdict_t verdict;

    early  = $signed(arrival_jitter - state.next) < 0;
    behind = $signed(arrival - state.next) < 0;

    verdict.conform     = state.idle || !early;
    verdict.update.idle = 1'b0;
    if (state.idle || !behind) begin
      verdict.update.next = arrival_interval;
    end else begin
      verdict.update.next = state.next + interval;
    end
    return verdict;
  endfunction

  // landing frame
  address_t        land_stream_q;
  logic            land_fresh_q;
  logic            land_override_q;
  logic            land_from_write_q;
  logic            land_from_ram_q;
  state_t          land_state_q;
  logic     [31:0] land_arrival_q;
  logic     [31:0] land_arrival_jitter_q;
  logic     [31:0] land_arrival_interval_q;
  logic     [31:0] land_interval_q;
  state_t          land_state;
  logic            land_hit;
  logic            land_from_ram;

  // checked frame
  address_t        check_stream_q;
  logic            check_from_write_q;
  logic            check_from_ram_q;
  state_t          check_state_q;
  logic     [31:0] check_arrival_q;
  logic     [31:0] check_arrival_jitter_q;
  logic     [31:0] check_arrival_interval_q;
  logic     [31:0] check_interval_q;
  state_t          check_state;
  logic            check_hit;
  verdict_t        verdict;

  // Each frame keeps its own copy of the state word and follows every write
  // to its stream until it leaves, because the RAM output is lost to the
  // next read. A write decided in a cycle joins the copy a cycle later from
  // the write register, to keep the late update_i off the load selects.
  assign land_state = land_from_write_q ? write_data_q
                    : land_from_ram_q ? ram_word_q : land_state_q;
  assign check_state = check_from_write_q ? write_data_q
                     : check_from_ram_q ? ram_word_q : check_state_q;

  assign land_hit      = write_valid_d && (write_address_d == land_stream_q);
  assign check_hit     = write_valid_d && (write_address_d == check_stream_q);
  assign land_from_ram = land_fresh_q && !land_override_q;

  assign verdict   = police(check_state, check_arrival_q, check_arrival_jitter_q,
                            check_arrival_interval_q, check_interval_q);
  assign conform_o = verdict.conform;

  // sweep
  sweep_state_e                     sweep_state_q;
  sweep_state_e                     sweep_state_d;
  address_t                         sweep_stream_q;
  logic                             sweep_dirty_q;
  logic                             sweep_bypass_q;
  state_t                           sweep_written_q;
  state_t                           sweep_found;
  state_t                           sweep_data_q;
  logic         [             31:0] now_q;
  logic         [              3:0] sweep_wait_q;
  logic                             init_done_q;
  logic                             sweep_write;
  state_t                           sweep_word;
  logic                             sweep_read;
  logic                             sweep_advance;
  logic                             stale;

  function automatic logic is_stale(state_t state, logic [31:0] now);
    logic [31-IDLE_AGE_BIT:0] age;
    age = (32 - IDLE_AGE_BIT)'((now - state.next) >> IDLE_AGE_BIT);
    return !state.idle && !age[31-IDLE_AGE_BIT] && (age != '0);
  endfunction

  // the write in flight in the read cycle stands in for the word read
  assign sweep_found = sweep_bypass_q ? sweep_written_q : ram_word_q;
  assign stale       = is_stale(sweep_found, now_q);

  always_comb begin
    sweep_state_d = sweep_state_q;
    sweep_read    = 1'b0;
    sweep_write   = 1'b0;
    sweep_advance = 1'b0;
    case (sweep_state_q)
      SWEEP_INIT: begin
        sweep_write   = 1'b1;
        sweep_advance = 1'b1;
        if (sweep_stream_q == address_t'(STREAMS - 1)) begin
          sweep_state_d = SWEEP_READ;
        end
      end
      SWEEP_READ: begin
        if (!read_valid_i) begin
          sweep_read    = 1'b1;
          sweep_state_d = SWEEP_LAND;
        end
      end
      SWEEP_LAND: sweep_state_d = SWEEP_CHECK;
      SWEEP_CHECK: begin
        if (stale && !sweep_dirty_q) begin
          sweep_state_d = SWEEP_WRITE;
        end else begin
          sweep_advance = 1'b1;
          sweep_state_d = SWEEP_READ;
        end
      end
      SWEEP_WRITE: begin
        if (sweep_dirty_q) begin
          sweep_advance = 1'b1;
          sweep_state_d = SWEEP_READ;
        end else if (!update_i) begin
          sweep_write   = 1'b1;
          sweep_advance = 1'b1;
          sweep_state_d = SWEEP_READ;
        end
      end
      default: sweep_state_d = SWEEP_INIT;
    endcase
  end

  assign sweep_word = (sweep_state_q == SWEEP_INIT) ? '{idle: 1'b1, next: '0} : sweep_data_q;

  // frame accesses win both ports and the sweep takes the cycles they leave
  always_comb begin
    ram_read         = read_valid_i || sweep_read;
    ram_read_address = read_valid_i ? address_t'(read_stream_i) : sweep_stream_q;
    write_valid_d    = update_i || sweep_write;
    write_address_d  = update_i ? check_stream_q : sweep_stream_q;
    write_data_d     = update_i ? verdict.update : sweep_word;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= write_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    write_address_q <= write_address_d;
    write_data_q    <= write_data_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_state_q  <= SWEEP_INIT;
      sweep_stream_q <= '0;
      sweep_dirty_q  <= 1'b0;
      sweep_bypass_q <= 1'b0;
      sweep_wait_q   <= '0;
      init_done_q    <= 1'b0;
      now_q          <= '0;
    end else begin
      sweep_state_q <= sweep_state_d;
      now_q         <= now_i;
      if (sweep_advance) begin
        sweep_stream_q <= (sweep_stream_q == address_t'(STREAMS - 1)) ? '0 : sweep_stream_q + 1'b1;
      end
      if (sweep_state_q == SWEEP_INIT && sweep_state_d == SWEEP_READ) begin
        init_done_q <= 1'b1;
      end

      // a frame update from the sweep read on, including one in the cycle of
      // the read itself, makes the swept word stale
      sweep_dirty_q <= (update_i && check_stream_q == sweep_stream_q) || (sweep_dirty_q && !sweep_read);
      if (sweep_read) begin
        sweep_bypass_q <= write_valid_q && (write_address_q == sweep_stream_q);
      end

      if (sweep_read || sweep_write || sweep_advance || sweep_state_q == SWEEP_LAND
          || sweep_state_q == SWEEP_CHECK) begin
        sweep_wait_q <= '0;
      end else if (sweep_wait_q != 4'(URGENT_WAIT)) begin
        sweep_wait_q <= sweep_wait_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sweep_read) begin
      sweep_written_q <= write_data_q;
    end
    if (sweep_state_q == SWEEP_CHECK) begin
      sweep_data_q <= '{idle: 1'b1, next: sweep_found.next};
    end
  end

  assign init_done_o    = init_done_q;
  assign sweep_urgent_o = (sweep_wait_q == 4'(URGENT_WAIT));

  // A frame read while a write to its stream is in flight or decided takes
  // that word in place of the RAM word, which misses both. The RAM word
  // reaches the copy through ram_word_q in the cycle after it lands.
  logic read_hits_decided;
  logic read_hits_in_flight;

  assign read_hits_decided   = write_valid_d && (write_address_d == address_t'(read_stream_i));
  assign read_hits_in_flight = write_valid_q && (write_address_q == address_t'(read_stream_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_fresh_q       <= 1'b0;
      land_override_q    <= 1'b0;
      land_from_write_q  <= 1'b0;
      land_from_ram_q    <= 1'b0;
      check_from_write_q <= 1'b0;
      check_from_ram_q   <= 1'b0;
    end else begin
      land_fresh_q <= read_valid_i;
      if (read_valid_i) begin
        land_override_q   <= read_hits_decided || read_hits_in_flight;
        land_from_write_q <= read_hits_decided;
        land_from_ram_q   <= 1'b0;
      end else begin
        land_from_write_q <= land_hit;
        land_from_ram_q   <= land_from_ram;
      end

      if (check_i) begin
        check_from_write_q <= land_hit;
        check_from_ram_q   <= land_from_ram;
      end else begin
        check_from_write_q <= check_hit;
        check_from_ram_q   <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_i) begin
      land_stream_q           <= address_t'(read_stream_i);
      land_state_q            <= write_data_q;
      land_arrival_q          <= read_arrival_i;
      land_arrival_jitter_q   <= read_arrival_i + read_jitter_i;
      land_arrival_interval_q <= read_arrival_i + read_interval_i;
      land_interval_q         <= read_interval_i;
    end else begin
      land_state_q <= land_state;
    end

    if (check_i) begin
      check_stream_q           <= land_stream_q;
      check_state_q            <= land_state;
      check_arrival_q          <= land_arrival_q;
      check_arrival_jitter_q   <= land_arrival_jitter_q;
      check_arrival_interval_q <= land_arrival_interval_q;
      check_interval_q         <= land_interval_q;
    end else begin
      check_state_q <= check_state;
    end
  end

`ifndef SYNTHESIS
  // a round of the sweep stays within about 142 us at full size, far inside
  // the window in which a stale stream must be marked idle
  localparam int unsigned ROUND_CYCLES_MAX = (2 * URGENT_WAIT + 4) * STREAMS;

  int unsigned round_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_cycles_q <= '0;
    end else if (sweep_advance && (sweep_stream_q == address_t'(STREAMS - 1))) begin
      round_cycles_q <= '0;
    end else begin
      round_cycles_q <= round_cycles_q + 1'b1;
    end
  end

  `HG_INVARIANT(sweep_round_bounded, clk_i, rst_ni, round_cycles_q <= ROUND_CYCLES_MAX)

  // frame handover
  logic land_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_valid_q <= 1'b0;
    end else begin
      land_valid_q <= read_valid_i || (land_valid_q && !check_i);
    end
  end

  `HG_ASSERT(check_has_frame, clk_i, rst_ni, check_i |-> land_valid_q)
  `HG_ASSERT(land_not_overwritten, clk_i, rst_ni, read_valid_i && land_valid_q |-> check_i)
`endif

  `HG_ASSERT(no_frames_during_init, clk_i, rst_ni,
             !init_done_q |-> !(read_valid_i || check_i || update_i))
  `HG_ASSERT(update_after_check, clk_i, rst_ni, update_i |-> conform_o)
  `HG_ASSERT(urgent_is_served, clk_i, rst_ni,
             sweep_urgent_o && !read_valid_i && !update_i |=> !sweep_urgent_o)

endmodule
