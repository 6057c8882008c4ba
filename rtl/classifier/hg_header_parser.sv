module hg_header_parser
  import hg_pkg::*;
  import hg_cuckoo_pkg::*;
(
    input  logic           [HG_HEADER_BYTES*8-1:0] header_i,
    input  logic           [                  4:0] header_bytes_i,
    input  hg_vid_t                                default_vid_i,
    output hg_cuckoo_key_t                         key_o,
    output logic           [                  2:0] pcp_o,
    output logic                                   short_o
);

  `include "hg_assert.svh"

  localparam logic [15:0] TPID_CTAG = 16'h8100;
  localparam logic [15:0] TPID_STAG = 16'h88A8;

  localparam int unsigned MAC_BYTES = 6;
  localparam int unsigned OUTER_TAG_AT = 12;
  localparam int unsigned TAG_BYTES = 4;

  typedef logic [HG_HEADER_BYTES-1:0][7:0] header_bytes_t;

  header_bytes_t        header_byte;
  logic          [15:0] outer_tpid;
  logic                 outer_tag;
  hg_vid_t              outer_vid;

  assign header_byte = header_bytes_t'(header_i);

  assign outer_tpid = {header_byte[OUTER_TAG_AT], header_byte[OUTER_TAG_AT+1]};
  assign outer_vid = {header_byte[OUTER_TAG_AT+2][3:0], header_byte[OUTER_TAG_AT+3]};

  // a tag counts only when the header holds all four of its bytes
  assign outer_tag = (header_bytes_i >= 5'(OUTER_TAG_AT + TAG_BYTES))
      && (outer_tpid == TPID_CTAG || outer_tpid == TPID_STAG);

  // byte n of the address in bits 8n+7:8n, as in the table registers
  assign key_o.mac = header_i[MAC_BYTES*8-1:0];
  assign key_o.vid = (outer_tag && outer_vid != '0) ? outer_vid : default_vid_i;
  assign pcp_o = outer_tag ? header_byte[OUTER_TAG_AT+2][7:5] : 3'd0;
  assign short_o = header_bytes_i < 5'(MAC_BYTES);

endmodule
