package hg_ingress_pkg;

  import hg_pkg::*;

  typedef struct packed {
    logic                 sof;
    logic                 eof;
    logic [HG_BEAT_W-1:0] data;
  } hg_ingress_beat_t;

  typedef struct packed {
    hg_rx_status_e status;
    hg_len_t       length;
  } hg_ingress_info_t;

  typedef struct packed {
    logic [HG_HEADER_BYTES*8-1:0] header;
    logic [4:0]                   header_bytes;
    hg_vid_t                      default_vid;
  } hg_ingress_request_t;

  // Time of a host frame's first beat, low words only. In the first cycle the
  // start word is offered the time bus still shows that time (current), and
  // stepped marks a step of synchronized time since it was taken.
  typedef struct packed {
    logic [31:0] ns;
    logic [31:0] continuous_ns;
    logic        current;
    logic        stepped;
  } hg_host_stamp_t;

endpackage
