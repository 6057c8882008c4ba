package hg_sync_pkg;

  import hg_pkg::*;

  localparam int unsigned HG_SYNC_WINDOW_W = 20;
  localparam int unsigned HG_SYNC_PRECISION_W = 16;
  localparam int unsigned HG_SYNC_LIMIT_W = 24;
  localparam int unsigned HG_SYNC_SHIFT_W = 5;
  localparam int unsigned HG_SYNC_CYCLES_W = 4;

  typedef enum logic [1:0] {
    HG_SYNC_COLDSTART    = 2'd0,
    HG_SYNC_INTEGRATING  = 2'd1,
    HG_SYNC_SYNCHRONIZED = 2'd2,
    HG_SYNC_LOST         = 2'd3
  } hg_sync_state_e;

  // record outcome, counter index minus one for the drop reasons
  typedef enum logic [2:0] {
    HG_SYNC_ACCEPTED  = 3'd0,
    HG_SYNC_STEP      = 3'd1,
    HG_SYNC_MALFORMED = 3'd2,
    HG_SYNC_SOURCE    = 3'd3,
    HG_SYNC_CYCLE     = 3'd4,
    HG_SYNC_WINDOW    = 3'd5,
    HG_SYNC_DUPLICATE = 3'd6
  } hg_sync_reason_e;

  typedef struct packed {
    logic        enable;
    hg_port_t    port;
    hg_stream_t  stream;
    logic [31:0] delay;
  } hg_sync_master_cfg_t;

  typedef struct packed {
    hg_cycle_ns_t                         cycle_len;
    hg_cycle_ns_t                         close_delay;
    logic [HG_SYNC_WINDOW_W-1:0]          window;
    logic [HG_SYNC_PRECISION_W-1:0]       precision;
    logic [HG_SYNC_CYCLES_W-1:0]          min_masters;
    logic [HG_SYNC_CYCLES_W-1:0]          sync_cycles;
    logic [HG_SYNC_CYCLES_W-1:0]          loss_cycles;
    logic [HG_SYNC_SHIFT_W-1:0]           kp_shift;
    logic [HG_SYNC_SHIFT_W-1:0]           ki_shift;
    logic [HG_SYNC_LIMIT_W-1:0]           rate_limit;
    hg_sync_master_cfg_t [HG_MASTERS-1:0] master;
  } hg_sync_cfg_t;

  typedef struct packed {
    hg_sync_state_e              state;
    logic                        synced;
    logic [3:0]                  count;
    logic [HG_SYNC_CYCLES_W-1:0] good;
    logic [HG_SYNC_CYCLES_W-1:0] bad;
    hg_cycle_num_t               collection;
    logic [31:0]                 offset;
    logic [31:0]                 rate;
  } hg_sync_status_t;

  // close outcomes for the counters
  typedef struct packed {
    logic closed;
    logic short_count;
    logic spread;
    logic step;
  } hg_sync_close_event_t;

endpackage
