package hg_pkg;

  // production sizes
  localparam int unsigned HG_MAC_PORTS = 8;
  localparam int unsigned HG_PORTS = 9;
  localparam int unsigned HG_HOST_PORT = 8;
  localparam int unsigned HG_PORT_W = 4;

  localparam int unsigned HG_CELLS = 8192;
  localparam int unsigned HG_CELL_W = 13;
  // read by testbenches, which count cells from frame lengths
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned HG_CELL_BYTES = 64;
  /* verilator lint_on UNUSEDPARAM */
  localparam int unsigned HG_BEAT_W = 256;
  localparam int unsigned HG_BEAT_ADDR_W = HG_CELL_W + 1;
  localparam int unsigned HG_ECC_BEAT_W = 288;
  localparam int unsigned HG_MAX_FRAME_CELLS = 144;
  localparam int unsigned HG_CELL_COUNT_W = 8;

  localparam int unsigned HG_STREAMS = 4096;
  localparam int unsigned HG_STREAM_W = 12;
  localparam int unsigned HG_WAYS = 2;
  localparam int unsigned HG_BUCKETS = 512;
  localparam int unsigned HG_BUCKET_ENTRIES = 4;
  localparam int unsigned HG_DISPATCH_ENTRIES = 1024;
  localparam int unsigned HG_TABLE_INDEX_W = 10;

  // frame limits in bytes, FCS included where the wire counts it
  localparam int unsigned HG_MIN_FRAME = 64;
  localparam int unsigned HG_MAX_FRAME = 9216;
  localparam int unsigned HG_FCS_BYTES = 4;
  localparam int unsigned HG_HOST_MIN_FRAME = 60;
  localparam int unsigned HG_LEN_W = 14;
  localparam int unsigned HG_HEADER_BYTES = 22;
  localparam int unsigned HG_PREAMBLE_BYTES = 8;
  localparam int unsigned HG_MAX_GAP_BYTES = 15;

  // time constants
  localparam int unsigned HG_NS_W = 64;
  localparam int unsigned HG_FRAC_W = 32;
  localparam int unsigned HG_CYCLE_NS_W = 30;
  localparam int unsigned HG_CYCLE_NUM_W = 32;
  localparam int unsigned HG_COUNT_W = 16;
  localparam int unsigned HG_FETCH_LATENCY_NS = 160;

  // schedule timing
  localparam int unsigned HG_DISPATCH_LEAD_NS = 256;
  localparam int unsigned HG_ADMISSION_LATENCY_NS = 512;
  localparam int unsigned HG_LAUNCH_ERROR_NS = 8;
  localparam int unsigned HG_ACTIVATION_MARGIN_NS = 12288;
  localparam int unsigned HG_RETIRE_NS = 16384;

  // synchronization
  localparam int unsigned HG_MASTERS = 8;
  localparam int unsigned HG_MASTER_W = 3;
  localparam logic [15:0] HG_SYNC_ETHERTYPE = 16'h88B5;

  // 1e9 / 575e6 ns in 32 fractional bits
  localparam logic [63:0] HG_NOMINAL_INCREMENT = 64'h0000_0001_BD37_A6F5;

  localparam int unsigned HG_CLASSES = 9;
  localparam int unsigned HG_QUEUES = 8;
  localparam int unsigned HG_QUEUE_W = 3;

  // frames an egress port holds between fetch and the TX FIFO; the
  // dispatcher's wire projection relies on this bound
  localparam int unsigned HG_EGRESS_FRAMES = 4;

  typedef logic [HG_PORT_W-1:0] hg_port_t;
  typedef logic [HG_PORTS-1:0] hg_port_mask_t;
  typedef logic [HG_CELL_W-1:0] hg_cell_t;
  typedef logic [HG_BEAT_ADDR_W-1:0] hg_beat_addr_t;
  typedef logic [HG_CELL_COUNT_W-1:0] hg_cell_count_t;
  typedef logic [HG_STREAM_W-1:0] hg_stream_t;
  typedef logic [HG_LEN_W-1:0] hg_len_t;
  typedef logic [HG_NS_W-1:0] hg_ns_t;
  typedef logic [HG_CYCLE_NS_W-1:0] hg_cycle_ns_t;
  typedef logic [HG_CYCLE_NUM_W-1:0] hg_cycle_num_t;
  typedef logic [HG_COUNT_W-1:0] hg_count_t;
  typedef logic [HG_QUEUE_W-1:0] hg_queue_t;
  typedef logic [47:0] hg_mac_addr_t;
  typedef logic [11:0] hg_vid_t;
  typedef logic [HG_TABLE_INDEX_W-1:0] hg_entry_idx_t;
  typedef logic [HG_TABLE_INDEX_W:0] hg_entry_count_t;

  // traffic classes, queue index equals class for RC and BE
  typedef enum logic [3:0] {
    HG_TC_BE0 = 4'd0,
    HG_TC_BE1 = 4'd1,
    HG_TC_BE2 = 4'd2,
    HG_TC_BE3 = 4'd3,
    HG_TC_BE4 = 4'd4,
    HG_TC_BE5 = 4'd5,
    HG_TC_RC0 = 4'd6,
    HG_TC_RC1 = 4'd7,
    HG_TC_TT  = 4'd8
  } hg_class_e;

  // receive status at end of frame, worst first when several apply
  typedef enum logic [2:0] {
    HG_RX_OK        = 3'd0,
    HG_RX_FCS       = 3'd1,
    HG_RX_RUNT      = 3'd2,
    HG_RX_OVERSIZE  = 3'd3,
    HG_RX_CODE      = 3'd4,
    HG_RX_TRUNCATED = 3'd5
  } hg_rx_status_e;

  // per ingress port counters, one row each
  typedef enum logic [3:0] {
    HG_IN_FORWARDED      = 4'd0,
    HG_IN_FCS            = 4'd1,
    HG_IN_RUNT           = 4'd2,
    HG_IN_OVERSIZE       = 4'd3,
    HG_IN_CODE           = 4'd4,
    HG_IN_TRUNCATED      = 4'd5,
    HG_IN_MISS           = 4'd6,
    HG_IN_STREAM_INVALID = 4'd7,
    HG_IN_TT_WINDOW      = 4'd8,
    HG_IN_TT_LENGTH      = 4'd9,
    HG_IN_TT_UNSYNC      = 4'd10,
    HG_IN_TT_SLOT_FULL   = 4'd11,
    HG_IN_RC_POLICED     = 4'd12,
    HG_IN_BE_RATE        = 4'd13,
    HG_IN_BUFFER         = 4'd14,
    HG_IN_RX_DROPPED     = 4'd15
  } hg_in_reason_e;

  // per egress port counters
  typedef enum logic [3:0] {
    HG_EG_SENT          = 4'd0,
    HG_EG_ECC_ABORT     = 4'd1,
    HG_EG_TT_LATE       = 4'd2,
    HG_EG_RESET_DROP    = 4'd3,
    HG_EG_LATE_LAUNCH   = 4'd4,
    HG_EG_QUEUE_DISCARD = 4'd5,
    HG_EG_SCRUBBED      = 4'd6,
    HG_EG_GAP_DROP      = 4'd7,
    HG_EG_TT_EMPTY      = 4'd8,
    HG_EG_UNDERRUN      = 4'd9,
    HG_EG_SYNC_LATE     = 4'd10
  } hg_eg_kind_e;

  // RAMs with ECC logs
  typedef enum logic [1:0] {
    HG_RAM_DATA   = 2'd0,
    HG_RAM_LINK_A = 2'd1,
    HG_RAM_LINK_B = 2'd2,
    HG_RAM_QLINK  = 2'd3
  } hg_ram_id_e;

  // MAC word formats, byte n of a word in bits 8n+7:8n

  typedef struct packed {
    hg_count_t count;
    logic      lane;
  } hg_stamp_t;

  typedef struct packed {
    logic          sof;
    logic          eof;
    logic [2:0]    last_bytes;
    // the frame ended within its FCS and holds no byte, last_bytes is ignored
    logic          empty;
    hg_rx_status_e status;
    hg_stamp_t     stamp;
    logic [63:0]   data;
  } hg_rx_word_t;

  typedef struct packed {
    logic        sof;
    logic        eof;
    logic [2:0]  last_bytes;
    logic        error;
    logic        launch_valid;
    logic        sync;
    hg_stamp_t   launch;
    logic [63:0] data;
  } hg_tx_word_t;

  // time

  typedef struct packed {
    hg_ns_t                ns;
    logic [HG_FRAC_W-1:0] frac;
  } hg_time_t;

  typedef struct packed {
    hg_time_t      now;
    hg_ns_t        continuous_ns;
    hg_cycle_num_t cycle_num;
    hg_cycle_ns_t  cycle_ns;
    hg_cycle_ns_t  cycle_len_ns;
    logic          cycle_valid;
    logic          synced;
    logic          stepped;
  } hg_timebus_t;

  typedef struct packed {
    logic      valid;
    hg_count_t count;
    hg_ns_t    ns;
  } hg_obs_t;

  typedef struct packed {
    hg_ns_t        ns;
    hg_ns_t        continuous_ns;
    logic          cycle_valid;
    hg_cycle_num_t cycle_num;
    hg_cycle_ns_t  cycle_ns;
  } hg_arrival_t;

  // stream table record, one per stream and bank

  typedef struct packed {
    logic          valid;
    hg_class_e     tclass;
    hg_port_mask_t port_mask;
    logic          pcp_rewrite;
    logic [2:0]    pcp;
    hg_len_t       max_len;
    hg_cycle_ns_t  window_open;
    hg_cycle_ns_t  window_close;
    logic [31:0]   rc_interval;
    logic [31:0]   rc_jitter;
  } hg_stream_rec_t;

  // classifier

  typedef struct packed {
    hg_port_t                    port;
    logic [HG_HEADER_BYTES*8-1:0] header;
    logic [4:0]                  header_bytes;
    hg_vid_t                     default_vid;
    logic                        epoch;
  } hg_lookup_req_t;

  typedef struct packed {
    hg_port_t       port;
    logic           hit;
    hg_stream_t     stream;
    hg_stream_rec_t rec;
    hg_vid_t        vid;
    logic [2:0]     pcp;
  } hg_lookup_rsp_t;

  typedef enum logic [2:0] {
    HG_TBL_INSERT       = 3'd0,
    HG_TBL_DELETE       = 3'd1,
    HG_TBL_LOOKUP       = 3'd2,
    HG_TBL_STREAM_WRITE = 3'd3,
    HG_TBL_STREAM_READ  = 3'd4
  } hg_table_op_e;

  typedef enum logic [2:0] {
    HG_TBL_OK        = 3'd0,
    HG_TBL_FULL      = 3'd1,
    HG_TBL_EXISTS    = 3'd2,
    HG_TBL_NOT_FOUND = 3'd3,
    HG_TBL_LOCKED    = 3'd4
  } hg_table_status_e;

  typedef struct packed {
    hg_table_op_e   op;
    hg_mac_addr_t   mac;
    hg_vid_t        vid;
    hg_stream_t     stream;
    logic           bank;
    hg_stream_rec_t rec;
  } hg_table_req_t;

  typedef struct packed {
    hg_table_status_e status;
    hg_stream_t       stream;
    hg_stream_rec_t   rec;
  } hg_table_rsp_t;

  // buffer write path

  typedef struct packed {
    logic                 sof;
    logic                 eof;
    hg_class_e            tclass;
    logic [HG_BEAT_W-1:0] data;
  } hg_beat_wr_t;

  typedef struct packed {
    hg_cell_t       head;
    hg_cell_t       tail;
    hg_cell_count_t cells;
    logic           denied;
  } hg_chain_t;

  // admission

  typedef struct packed {
    hg_port_t       port;
    hg_rx_status_e  status;
    logic           hit;
    hg_stream_t     stream;
    hg_stream_rec_t rec;
    logic [2:0]     pcp;
    logic           is_sync;
    logic           epoch;
    hg_len_t        length;
    hg_chain_t      chain;
    hg_arrival_t    arrival;
  } hg_eof_rec_t;

  typedef struct packed {
    hg_len_t        length;
    hg_cell_t       tail;
    hg_cell_count_t cells;
    hg_port_t       in_port;
    hg_class_e      tclass;
    logic           epoch;
    hg_stream_t     stream;
    logic           pcp_rewrite;
    logic [2:0]     pcp;
    logic           is_sync;
    logic [3:0]     destinations;
  } hg_desc_t;

  typedef struct packed {
    hg_cell_t       head;
    hg_cell_t       tail;
    hg_cell_count_t cells;
    hg_port_t       in_port;
    hg_class_e      tclass;
  } hg_free_t;

  typedef struct packed {
    hg_cell_t       handle;
    hg_cell_t       tail;
    hg_cell_count_t cells;
    logic [3:0]     destinations;
    hg_port_t       in_port;
    hg_class_e      tclass;
  } hg_release_t;

  // queues

  typedef struct packed {
    hg_port_mask_t port_mask;
    hg_queue_t     queue_index;
    hg_cell_t      handle;
    hg_len_t       length;
    logic          is_sync;
    hg_port_t      in_port;
  } hg_enq_t;

  // charge of discarded frames that a queue owned, returned per ingress port
  typedef struct packed {
    hg_port_t           in_port;
    hg_class_e          tclass;
    logic [HG_CELL_W:0] cells;
  } hg_lost_charge_t;

  typedef struct packed {
    logic [HG_MAC_PORTS-1:0] port_mask;
    hg_stream_t              stream;
    hg_cell_t                handle;
    hg_len_t                 length;
    logic                    is_sync;
    hg_cycle_num_t           target_cycle;
  } hg_tt_enq_t;

  typedef struct packed {
    logic     valid;
    hg_cell_t handle;
    hg_len_t  length;
    logic     is_sync;
  } hg_qhead_t;

  typedef enum logic [1:0] {
    HG_SLOT_PEEK    = 2'd0,
    HG_SLOT_TAKE    = 2'd1,
    HG_SLOT_SCRUB   = 2'd2
  } hg_slot_op_e;

  typedef struct packed {
    hg_slot_op_e   op;
    hg_stream_t    stream;
    hg_cycle_num_t cycle;
  } hg_slot_req_t;

  typedef struct packed {
    logic          present;
    logic          late;
    hg_cell_t      handle;
    hg_len_t       length;
    logic          is_sync;
    hg_cycle_num_t target_cycle;
  } hg_slot_rsp_t;

  // dispatcher to egress port

  typedef struct packed {
    hg_cell_t  handle;
    hg_len_t   length;
    hg_class_e   tclass;
    logic        discard;
    hg_eg_kind_e discard_kind;
    logic        launch_valid;
    hg_ns_t    launch_ns;
    hg_ns_t    launch_cont_ns;
  } hg_fetch_t;

  // schedule banks and epochs

  typedef struct packed {
    hg_cycle_ns_t offset;
    hg_stream_t   stream;
    logic         next_cycle;
  } hg_entry_t;

  typedef struct packed {
    logic          write;
    logic          bank;
    hg_entry_idx_t index;
    hg_entry_t     entry;
  } hg_entry_req_t;

  typedef struct packed {
    hg_entry_count_t length;
    hg_cycle_ns_t    largest_gap;
  } hg_table_info_t;

  typedef struct packed {
    logic          running;
    logic          active;
    hg_cycle_num_t since_cycle;
    logic          since_held;
    logic          pending;
    hg_cycle_num_t pending_cycle;
  } hg_epoch_t;

  typedef struct packed {
    logic       bank;
    hg_stream_t stream;
  } hg_stream_rd_t;

  // sync frame fields passed from ingress to the sync unit

  typedef struct packed {
    hg_port_t               port;
    hg_stream_t             stream;
    logic [HG_MASTER_W-1:0] master;
    logic                   malformed;
    logic                   stepped;
    hg_cycle_num_t          int_cycle;
    hg_ns_t                 master_ns;
    logic [63:0]            correction;
    hg_ns_t                 ingress_ns;
  } hg_sync_frame_t;

  // statistics events

  typedef struct packed {
    hg_port_t      port;
    hg_in_reason_e reason;
    hg_len_t       length;
    hg_ns_t        arrival_ns;
  } hg_in_event_t;

  typedef struct packed {
    hg_stream_t stream;
    logic       accepted;
    hg_len_t    length;
  } hg_stream_event_t;

  typedef struct packed {
    hg_port_t    port;
    hg_eg_kind_e kind;
    hg_len_t     length;
  } hg_eg_event_t;

  typedef struct packed {
    hg_ram_id_e  ram;
    logic        uncorrectable;
    logic [17:0] address;
    logic [7:0]  syndrome;
  } hg_ecc_event_t;

  // register sub-blocks behind the AXI4-Lite slave

  typedef struct packed {
    logic        write;
    logic [11:0] address;
    logic [31:0] wdata;
    logic [3:0]  wstrb;
  } hg_reg_req_t;

  typedef struct packed {
    logic        error;
    logic [31:0] rdata;
  } hg_reg_rsp_t;

  // static configuration from the register file

  typedef struct packed {
    logic        enable;
    logic [23:0] rate;
    logic [23:0] burst;
  } hg_rate_cfg_t;

  typedef struct packed {
    hg_len_t reserved;
    hg_len_t threshold;
  } hg_share_cfg_t;

  typedef struct packed {
    hg_vid_t       [HG_PORTS-1:0]                  default_vid;
    hg_rate_cfg_t  [1:0][HG_PORTS-1:0]             be_rate;
    logic [HG_PORTS-1:0][1:0][15:0]                drr_quantum;
    hg_share_cfg_t [HG_PORTS-1:0][HG_CLASSES-1:0]  share;
    hg_cycle_ns_t                                  cycle_len_ns;
    logic [63:0]                                   increment;
    logic                                          sync_enable;
    logic                                          active_bank;
    logic                                          schedule_started;
  } hg_cfg_t;

  // wire time in ns, rounded up, of a frame stored without FCS; the divide by
  // five is a multiply by its 18-bit reciprocal, exact below 2^16
  function automatic logic [15:0] hg_wire_ns(hg_len_t length);
    logic [15:0] quarter_ns;
    quarter_ns = 16'((16'(length) + 16'(HG_PREAMBLE_BYTES + HG_FCS_BYTES)) * 16'd4 + 16'd4);
    return 16'((34'(quarter_ns) * 34'd52429) >> 18);
  endfunction

endpackage
