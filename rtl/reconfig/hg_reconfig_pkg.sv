package hg_reconfig_pkg;

  import hg_pkg::*;

  // retire interval in 575 MHz core cycles, rounded up
  localparam int unsigned HG_RETIRE_CYCLES = (HG_RETIRE_NS * 575 + 999) / 1000;

  // since trails the current cycle by this much outside a retire interval
  localparam hg_cycle_num_t HG_SINCE_TRAIL = hg_cycle_num_t'(32'h4000_0000);

  // register stages between the epoch register and every consumer
  localparam int unsigned HG_EPOCH_STAGES = 2;

  typedef enum logic [3:0] {
    HG_SCHED_NONE          = 4'd0,
    HG_SCHED_STARTED       = 4'd1,
    HG_SCHED_ARMED         = 4'd2,
    HG_SCHED_PENDING       = 4'd3,
    HG_SCHED_ACTIVATED     = 4'd4,
    HG_SCHED_ABORTED       = 4'd5,
    HG_SCHED_WRITE_PENDING = 4'd6,
    HG_SCHED_NOT_STARTED   = 4'd8,
    HG_SCHED_BUSY          = 4'd9,
    HG_SCHED_NOT_VALIDATED = 4'd10,
    HG_SCHED_SHORT_CYCLE   = 4'd11,
    HG_SCHED_STEPPED       = 4'd12,
    HG_SCHED_UNSYNC        = 4'd13,
    HG_SCHED_LATE          = 4'd14,
    HG_SCHED_SYNC_LOST     = 4'd15
  } hg_sched_result_e;

  typedef enum logic [3:0] {
    HG_CHECK_OK             = 4'd0,
    HG_CHECK_OFFSET         = 4'd1,
    HG_CHECK_ORDER          = 4'd2,
    HG_CHECK_SPACING        = 4'd3,
    HG_CHECK_BOUNDARY       = 4'd4,
    HG_CHECK_STREAM_INVALID = 4'd5,
    HG_CHECK_NOT_TT         = 4'd6,
    HG_CHECK_NOT_ROUTED     = 4'd7,
    HG_CHECK_WINDOW         = 4'd8,
    HG_CHECK_DUPLICATE      = 4'd9,
    HG_CHECK_INTERVAL       = 4'd10,
    HG_CHECK_WRAP           = 4'd11,
    HG_CHECK_HOST_ROUTED    = 4'd12,
    HG_CHECK_MISSING        = 4'd13,
    HG_CHECK_TRANSITION     = 4'd14,
    HG_CHECK_INTERRUPTED    = 4'd15
  } hg_check_e;

  typedef struct packed {
    hg_check_e  code;
    hg_port_t   port;
    hg_stream_t index;
  } hg_check_result_t;

  // one dispatch entry with the checks that need nothing but its own record
  typedef struct packed {
    hg_entry_idx_t index;
    hg_entry_t     entry;
    logic          next_cycle;
    logic [31:0]   entry_end;
    logic [31:0]   wrapped_offset;
    logic          offset_late;
    logic          stream_invalid;
    logic          not_tt;
    logic          not_routed;
    logic          window_bad;
    logic          in_interval;
  } hg_entry_verdict_t;

  // bank of cluster cycle c under an epoch state
  function automatic logic hg_cycle_bank(hg_epoch_t epoch, hg_cycle_num_t cycle);
    hg_cycle_num_t from_pending;
    hg_cycle_num_t from_since;
    from_pending = cycle - epoch.pending_cycle;
    from_since   = cycle - epoch.since_cycle;
    if (!epoch.running) begin
      return epoch.active;
    end else if (epoch.pending && !from_pending[HG_CYCLE_NUM_W-1]) begin
      return !epoch.active;
    end else if (epoch.since_held && from_since[HG_CYCLE_NUM_W-1]) begin
      return !epoch.active;
    end
    return epoch.active;
  endfunction

endpackage
