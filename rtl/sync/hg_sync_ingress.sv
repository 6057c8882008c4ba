module hg_sync_ingress
  import hg_pkg::*;
#(
    parameter int unsigned FRAMES = 8,
    parameter int unsigned WORD_COUNT_W = 12
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic                       word_valid_i,
    input logic                       start_i,
    input logic    [WORD_COUNT_W-1:0] word_index_i,
    input logic    [            63:0] word_data_i,
    input hg_len_t                    word_length_i,
    input logic                       finish_i,
    input hg_len_t                    finish_length_i,

    input logic   arrival_valid_i,
    // the field holds ns x 2^16 modulo 2^64, so 48 bits of the time suffice
    /* verilator lint_off UNUSEDSIGNAL */
    input hg_ns_t arrival_cont_ns_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic                 beat_sof_i,
    input  logic                 beat_eof_i,
    input  logic                 beat_pop_i,
    input  logic [HG_BEAT_W-1:0] beat_data_i,
    output logic                 edit_ready_o,
    output logic [HG_BEAT_W-1:0] beat_data_o,

    input  logic                            retire_i,
    output logic                            fields_ready_o,
    output logic                            fields_sync_o,
    output logic                            fields_malformed_o,
    output logic          [HG_MASTER_W-1:0] fields_master_o,
    output hg_cycle_num_t                   fields_int_cycle_o,
    output hg_ns_t                          fields_master_ns_o,
    output logic          [           63:0] fields_correction_o,
    output logic                            slots_full_o
);

  `include "hg_assert.svh"

  localparam int unsigned INDEX_W = $clog2(FRAMES);
  localparam int unsigned POINTER_W = INDEX_W + 1;
  localparam int unsigned FIRST_BYTE = 12;
  localparam int unsigned LAST_BYTE = 45;
  localparam int unsigned CAPTURE_BYTES = LAST_BYTE - FIRST_BYTE + 1;
  localparam int unsigned LAST_WORD = LAST_BYTE / 8;
  localparam int unsigned PAYLOAD_BYTES = 24;
  localparam int unsigned FIELD_AT = 16;
  localparam int unsigned BEAT_BYTES = HG_BEAT_W / 8;
  localparam logic [15:0] TPID_CTAG = 16'h8100;
  localparam logic [15:0] TPID_STAG = 16'h88A8;
  localparam logic [7:0] TYPE_SYNC = 8'h01;

  typedef logic [POINTER_W-1:0] pointer_t;
  typedef logic [CAPTURE_BYTES-1:0][7:0] capture_t;

  // payload start: 14, 18 or 22 for zero, one or two tags
  typedef enum logic [1:0] {
    TAGS_NONE = 2'd0,
    TAGS_ONE  = 2'd1,
    TAGS_TWO  = 2'd2
  } tags_e;

  typedef struct packed {
    logic                   sync;
    logic                   malformed;
    tags_e                  tags;
    logic [HG_MASTER_W-1:0] master;
    hg_cycle_num_t          int_cycle;
    hg_ns_t                 master_ns;
    logic [63:0]            correction;
  } fields_t;

  // bytes 12 to 45 of the frame
  capture_t capture_q;
  capture_t capture_next;
  logic     parsed_q;
  logic     parse;
  hg_len_t  parse_length;

  always_comb begin
    capture_next = start_i ? '0 : capture_q;
    if (word_valid_i) begin
      for (int word = 1; word <= int'(LAST_WORD); word++) begin
        for (int lane = 0; lane < 8; lane++) begin
          if (word * 8 + lane >= int'(FIRST_BYTE) && word * 8 + lane <= int'(LAST_BYTE)
              && 32'(word_index_i) == word) begin
            capture_next[word*8+lane-FIRST_BYTE] = word_data_i[8*lane+:8];
          end
        end
      end
    end
  end

  assign parse = !(parsed_q && !start_i)
      && ((word_valid_i && 32'(word_index_i) == LAST_WORD) || finish_i);
  assign parse_length = word_valid_i ? word_length_i : finish_length_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parsed_q <= 1'b0;
    end else if (parse) begin
      parsed_q <= 1'b1;
    end else if (start_i) begin
      parsed_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_valid_i) begin
      capture_q <= capture_next;
    end
  end

  // tag rules as in the header parser
  function automatic logic [7:0] frame_byte(capture_t capture, int unsigned index);
    return capture[index-FIRST_BYTE];
  endfunction

  function automatic logic [7:0] payload_byte(capture_t capture, tags_e tags, int unsigned index);
    case (tags)
      TAGS_TWO: return capture[22+index-FIRST_BYTE];
      TAGS_ONE: return capture[18+index-FIRST_BYTE];
      default:  return capture[14+index-FIRST_BYTE];
    endcase
  endfunction

  logic    [15:0] outer_tpid;
  logic    [15:0] inner_tpid;
  logic    [15:0] ethertype;
  tags_e          tags;
  hg_len_t        needed_length;
  fields_t        parsed;

  assign outer_tpid = {frame_byte(capture_next, 12), frame_byte(capture_next, 13)};
  assign inner_tpid = {frame_byte(capture_next, 16), frame_byte(capture_next, 17)};

  always_comb begin
    if (outer_tpid == TPID_CTAG || outer_tpid == TPID_STAG) begin
      tags = (inner_tpid == TPID_CTAG) ? TAGS_TWO : TAGS_ONE;
    end else begin
      tags = TAGS_NONE;
    end
    case (tags)
      TAGS_TWO: ethertype = {frame_byte(capture_next, 20), frame_byte(capture_next, 21)};
      TAGS_ONE: ethertype = inner_tpid;
      default:  ethertype = outer_tpid;
    endcase
    needed_length = hg_len_t'(14 + PAYLOAD_BYTES) + hg_len_t'({tags, 2'b00});

    parsed.tags = tags;
    parsed.sync = ethertype == HG_SYNC_ETHERTYPE &&
        payload_byte(capture_next, tags, 0) == TYPE_SYNC && parse_length >= needed_length;
    parsed.malformed = payload_byte(capture_next, tags, 1) [7:HG_MASTER_W] != '0 ||
        payload_byte(capture_next, tags, 2) != '0 || payload_byte(capture_next, tags, 3) != '0;
    parsed.master = payload_byte(capture_next, tags, 1) [HG_MASTER_W-1:0];
    for (int index = 0; index < 4; index++) begin
      parsed.int_cycle[31-8*index-:8] = payload_byte(capture_next, tags, 4 + index);
    end
    for (int index = 0; index < 8; index++) begin
      parsed.master_ns[63-8*index-:8]  = payload_byte(capture_next, tags, 8 + index);
      parsed.correction[63-8*index-:8] = payload_byte(capture_next, tags, FIELD_AT + index);
    end
  end

  // Every frame in flight keeps a small entry in frame order. The payload
  // fields of a sync frame sit in a slot from its parse to its end record, and
  // the port holds the next start while every slot is taken, so a frame always
  // finds a slot at its parse. A dropped frame could otherwise retire before
  // its beats are gone, so retire waits for the beat writer.
  //
  // While arrivals are divided, a slot is freed about 87 core cycles after the
  // start word of its frame. A link brings a 64-byte frame every 36.8 core
  // cycles, so three slots would leave about 20 cycles for lookup and buffer
  // waits, and four leave about 60.
  localparam int unsigned SLOTS = 4;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned SLOT_COUNT_W = $clog2(SLOTS + 1);
  localparam int unsigned CONTS = 4;
  localparam int unsigned CONT_W = $clog2(CONTS);

  typedef struct packed {
    logic sync;
    tags_e tags;
    logic [SLOT_W-1:0] slot;
  } meta_t;

  typedef struct packed {
    logic                   malformed;
    logic [HG_MASTER_W-1:0] master;
    hg_cycle_num_t          int_cycle;
    hg_ns_t                 master_ns;
    logic [63:0]            correction;
  } slot_t;

  meta_t                       meta_q       [FRAMES];
  slot_t                       slot_q       [ SLOTS];
  logic     [            63:0] corrected_q  [ SLOTS];
  logic     [            47:0] cont_q       [ CONTS];
  logic     [        CONT_W:0] cont_write_q;
  logic     [        CONT_W:0] cont_read_q;
  logic     [      SLOT_W-1:0] slot_next_q;
  logic     [SLOT_COUNT_W-1:0] slot_count_q;
  logic     [        CONT_W:0] cont_fill;
  pointer_t                    parse_ptr_q;
  pointer_t                    join_ptr_q;
  pointer_t                    joined_ptr_q;
  pointer_t                    writer_ptr_q;
  pointer_t                    retire_ptr_q;
  meta_t                       parse_meta;
  meta_t                       writer_meta;
  // only the beat writer needs the tag count
  /* verilator lint_off UNUSEDSIGNAL */
  meta_t                       join_meta;
  meta_t                       retire_meta;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        allocate;
  logic                        release_slot;

  assign parse_meta   = '{sync: parsed.sync, tags: parsed.tags, slot: slot_next_q};
  assign join_meta    = meta_q[join_ptr_q[INDEX_W-1:0]];
  assign writer_meta  = meta_q[writer_ptr_q[INDEX_W-1:0]];
  assign retire_meta  = meta_q[retire_ptr_q[INDEX_W-1:0]];
  assign allocate     = parse && parsed.sync;
  assign release_slot = retire_i && retire_meta.sync;

  // join: the correction less the arrival in continuous ns times 2^16, in
  // two 24-bit halves, one frame per cycle
  logic               join_start;
  logic               join_valid_q;
  logic               join_sync_q;
  logic  [SLOT_W-1:0] join_slot_q;
  logic  [      23:0] join_low_q;
  logic               join_borrow_q;
  logic  [      23:0] join_high_q;
  logic  [      23:0] join_cont_high_q;
  logic  [      15:0] join_frac_q;
  logic  [      24:0] join_low;
  // only the correction of a slot takes part in the join
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t              join_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [      47:0] join_cont;

  assign join_slot  = slot_q[join_meta.slot];
  assign join_cont  = cont_q[cont_read_q[CONT_W-1:0]];
  assign join_start = join_ptr_q != parse_ptr_q && cont_read_q != cont_write_q;
  assign join_low   = {1'b0, join_slot.correction[39:16]} - {1'b0, join_cont[23:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parse_ptr_q  <= '0;
      join_ptr_q   <= '0;
      joined_ptr_q <= '0;
      writer_ptr_q <= '0;
      retire_ptr_q <= '0;
      cont_write_q <= '0;
      cont_read_q  <= '0;
      slot_next_q  <= '0;
      slot_count_q <= '0;
      join_valid_q <= 1'b0;
    end else begin
      if (parse) begin
        parse_ptr_q <= parse_ptr_q + 1'b1;
      end
      if (allocate) begin
        slot_next_q <= slot_next_q + 1'b1;
      end
      slot_count_q <= slot_count_q + SLOT_COUNT_W'(allocate) - SLOT_COUNT_W'(release_slot);
      if (arrival_valid_i) begin
        cont_write_q <= cont_write_q + 1'b1;
      end
      if (join_start) begin
        cont_read_q <= cont_read_q + 1'b1;
        join_ptr_q  <= join_ptr_q + 1'b1;
      end
      join_valid_q <= join_start;
      if (join_valid_q) begin
        joined_ptr_q <= joined_ptr_q + 1'b1;
      end
      if (beat_pop_i && beat_eof_i) begin
        writer_ptr_q <= writer_ptr_q + 1'b1;
      end
      if (retire_i) begin
        retire_ptr_q <= retire_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (parse) begin
      meta_q[parse_ptr_q[INDEX_W-1:0]] <= parse_meta;
    end
    if (allocate) begin
      slot_q[slot_next_q] <= '{
          malformed: parsed.malformed,
          master: parsed.master,
          int_cycle: parsed.int_cycle,
          master_ns: parsed.master_ns,
          correction: parsed.correction
      };
    end
    if (arrival_valid_i) begin
      cont_q[cont_write_q[CONT_W-1:0]] <= arrival_cont_ns_i[47:0];
    end
    if (join_start) begin
      join_sync_q      <= join_meta.sync;
      join_slot_q      <= join_meta.slot;
      join_borrow_q    <= join_low[24];
      join_low_q       <= join_low[23:0];
      join_high_q      <= join_slot.correction[63:40];
      join_cont_high_q <= join_cont[47:24];
      join_frac_q      <= join_slot.correction[15:0];
    end
    if (join_valid_q && join_sync_q) begin
      corrected_q[join_slot_q] <= {
        join_high_q - join_cont_high_q - 24'(join_borrow_q), join_low_q, join_frac_q
      };
    end
  end

  // beat edit: the field sits at byte 30, 34 or 38, in the first two beats
  logic        second_beat_q;
  logic [63:0] writer_corrected;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_beat_q <= 1'b0;
    end else if (beat_pop_i) begin
      second_beat_q <= beat_sof_i && !beat_eof_i;
    end
  end

  assign writer_corrected = corrected_q[writer_meta.slot];
  assign edit_ready_o     = writer_ptr_q != joined_ptr_q;

  always_comb begin
    beat_data_o = beat_data_i;
    if (writer_meta.sync && (beat_sof_i || second_beat_q)) begin
      for (int lane = 0; lane < int'(BEAT_BYTES); lane++) begin
        for (int tag_count = 0; tag_count < 3; tag_count++) begin
          for (int field = 0; field < 8; field++) begin
            if (lane + int'(BEAT_BYTES) == 30 + 4 * tag_count + field
                && 32'(writer_meta.tags) == tag_count && second_beat_q) begin
              beat_data_o[8*lane+:8] = writer_corrected[63-8*field-:8];
            end
            if (lane == 30 + 4 * tag_count + field && 32'(writer_meta.tags) == tag_count
                && beat_sof_i) begin
              beat_data_o[8*lane+:8] = writer_corrected[63-8*field-:8];
            end
          end
        end
      end
    end
  end

  // fields for the end record
  slot_t retire_slot;

  assign retire_slot         = slot_q[retire_meta.slot];
  assign fields_ready_o      = retire_ptr_q != writer_ptr_q;
  assign fields_sync_o       = retire_meta.sync;
  assign fields_malformed_o  = retire_slot.malformed;
  assign fields_master_o     = retire_slot.master;
  assign fields_int_cycle_o  = retire_slot.int_cycle;
  assign fields_master_ns_o  = retire_slot.master_ns;
  assign fields_correction_o = retire_slot.correction;
  assign slots_full_o        = 32'(slot_count_q) == SLOTS;

  if ((FRAMES & (FRAMES - 1)) != 0) begin : g_bad_frames
    $error("FRAMES must be a power of two");
  end

  assign cont_fill = cont_write_q - cont_read_q;

  `HG_INVARIANT(a_parse_bounded, clk_i, rst_ni,
                32'(pointer_t'(parse_ptr_q - retire_ptr_q)) <= FRAMES)
  `HG_INVARIANT(a_join_behind_parse, clk_i, rst_ni,
                32'(pointer_t'(parse_ptr_q - join_ptr_q)) <= FRAMES)
  `HG_INVARIANT(a_writer_behind_join, clk_i, rst_ni,
                32'(pointer_t'(joined_ptr_q - writer_ptr_q)) <= FRAMES)
  `HG_INVARIANT(a_arrivals_bounded, clk_i, rst_ni, 32'(cont_fill) <= CONTS)
  `HG_INVARIANT(a_slots_bounded, clk_i, rst_ni, 32'(slot_count_q) <= SLOTS)
  `HG_ASSERT(a_slot_at_parse, clk_i, rst_ni, allocate |-> 32'(slot_count_q) < SLOTS)
  `HG_ASSERT(a_arrival_room, clk_i, rst_ni,
             arrival_valid_i |-> 32'(cont_fill) < CONTS || join_start)
  `HG_ASSERT(a_retire_has_fields, clk_i, rst_ni, retire_i |-> fields_ready_o)
  `HG_ASSERT(a_pop_after_edit, clk_i, rst_ni, beat_pop_i |-> edit_ready_o)

endmodule
