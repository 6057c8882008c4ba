package hg_egress_pkg;

  import hg_pkg::*;

  localparam int unsigned HG_EGRESS_CTX_W = $clog2(HG_EGRESS_FRAMES);
  localparam int unsigned HG_EGRESS_BEAT_W = 9;

  // only the correction's upper 48 bits change, since the launch time is added in ns x 2^16
  localparam int unsigned HG_SYNC_SUM_BYTES = 6;
  localparam int unsigned HG_SYNC_SUM_W = 8 * HG_SYNC_SUM_BYTES;

  typedef logic [HG_EGRESS_CTX_W:0] hg_egress_ptr_t;
  typedef logic [HG_EGRESS_CTX_W-1:0] hg_egress_ctx_t;
  typedef logic [HG_EGRESS_BEAT_W-1:0] hg_egress_beat_idx_t;
  typedef logic [HG_SYNC_SUM_W-1:0] hg_sync_sum_t;

  // VLAN tags in front of the EtherType
  typedef enum logic [1:0] {
    HG_TAGS_NONE = 2'd0,
    HG_TAGS_ONE  = 2'd1,
    HG_TAGS_TWO  = 2'd2
  } hg_tags_e;

  typedef struct packed {
    hg_cell_t addr;
    logic     broken;
  } hg_egress_cell_t;

  typedef struct packed {
    logic       first;
    logic       second;
    logic       last;
    logic       broken;
    logic [1:0] words;
    logic [2:0] last_bytes;
  } hg_egress_tag_t;

  typedef struct packed {
    logic                 error;
    logic [HG_BEAT_W-1:0] data;
  } hg_egress_beat_t;

  typedef struct packed {
    hg_egress_ctx_t frame;
    logic           first;
    logic           second;
  } hg_egress_pending_t;

  typedef struct packed {
    hg_tags_e     tags;
    hg_sync_sum_t sum;
  } hg_egress_sum_entry_t;

  typedef enum logic [1:0] {
    HG_OUT_SEND  = 2'd0,
    HG_OUT_FLUSH = 2'd1,
    HG_OUT_DROP  = 2'd2
  } hg_egress_out_e;

endpackage
