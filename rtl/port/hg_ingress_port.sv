module hg_ingress_port
  import hg_pkg::*;
  import hg_ingress_pkg::*;
#(
    parameter hg_port_t    PORT          = '0,
    parameter bit          IS_HOST       = 1'b0,
    parameter int unsigned STAGING_BEATS = 16
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic        init_done_i,
    input hg_timebus_t timebus_i,
    input hg_obs_t     rx_obs_i,
    input hg_vid_t     default_vid_i,
    input hg_epoch_t   epoch_i,

    input  logic           in_valid_i,
    output logic           in_ready_o,
    input  hg_rx_word_t    in_word_i,
    input  hg_host_stamp_t host_stamp_i,
    input  logic           in_active_i,

    output logic           lookup_valid_o,
    input  logic           lookup_ready_i,
    output hg_lookup_req_t lookup_req_o,
    input  logic           lookup_rsp_valid_i,
    input  hg_lookup_rsp_t lookup_rsp_i,

    output logic        beat_valid_o,
    input  logic        beat_ready_i,
    output hg_beat_wr_t beat_o,
    input  logic        chain_valid_i,
    input  hg_chain_t   chain_i,

    output logic        eof_valid_o,
    input  logic        eof_ready_i,
    output hg_eof_rec_t eof_o,

    output logic           sync_valid_o,
    input  logic           sync_ready_i,
    output hg_sync_frame_t sync_frame_o
);

  `include "hg_assert.svh"

  // Frames in flight, from the start word to the end record. Every per-frame
  // queue holds this many entries, so none of them needs its own flow control.
  // A divided link frame retires about 44 cycles after its start word, or 52
  // when it is stored, and at the smallest gap such frames come at least 7.36
  // and 11 cycles apart, so eight keep up with a link. The host sends a 60-byte
  // frame every eight cycles and needs the deeper set.
  localparam int unsigned FRAMES = IS_HOST ? 16 : 8;
  localparam int unsigned FRAME_COUNT_W = $clog2(FRAMES + 1);
  // Lookup requests wait for the bank of their arrival cycle, which goes out
  // 11 cycles after the start word, or 34 when the arrival is divided, and an
  // entry is free again in the next cycle. Five entries then take a frame
  // every 7 cycles, where a link at the smallest gap delivers one every 7.36
  // (16 bytes) and the host one every 8, which leaves a little time for the
  // lookups of other ports.
  localparam int unsigned REQUESTS = 5;
  // A divided arrival holds its divider lane for 23 cycles, and a frame that
  // may be divided starts only with a lane free for it, so four lanes take such
  // frames every 5.75 cycles and never hold back the request entries.
  localparam int unsigned LANES = 4;
  localparam int unsigned WORD_COUNT_W = 12;
  localparam int unsigned STAGING_W = $clog2(STAGING_BEATS);
  localparam int unsigned OCCUPANCY_W = STAGING_W + 1;
  localparam int unsigned SYNC_RECORDS = 2;
  localparam int unsigned SYNC_COUNT_W = $clog2(SYNC_RECORDS + 1);

  typedef struct packed {
    logic      write;
    hg_class_e tclass;
  } beat_plan_t;

  // resources
  logic [  OCCUPANCY_W-1:0] occupancy;
  logic [  OCCUPANCY_W-1:0] occupancy_next;
  logic                     staging_room_q;
  logic                     staging_room;
  logic                     request_room;
  logic [FRAME_COUNT_W-1:0] frames_q;
  logic [FRAME_COUNT_W-1:0] frames_next;
  logic                     frame_room;
  logic                     lane_room;
  logic                     observed;
  logic                     sync_slots_full;

  // a frame that may be divided also needs a lane for its conversion
  assign staging_room = staging_room_q;
  assign frame_room   = 32'(frames_q) < FRAMES && lane_room;

  // input words, staged beats and lookup requests
  logic                                   start;
  logic                                   extend;
  logic                [WORD_COUNT_W-1:0] word_index;
  hg_len_t                                length_next;
  logic                                   frame_open;
  logic                                   push;
  hg_ingress_beat_t                       push_beat;
  logic                                   finish;
  hg_ingress_info_t                       finish_info;
  logic                                   request;
  hg_ingress_request_t                    request_data;

  hg_ingress_input #(
      .IS_HOST     (IS_HOST),
      .WORD_COUNT_W(WORD_COUNT_W)
  ) u_input (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .init_done_i      (init_done_i),
      .obs_valid_i      (observed),
      .default_vid_i    (default_vid_i),
      .in_valid_i       (in_valid_i),
      .in_ready_o       (in_ready_o),
      .in_word_i        (in_word_i),
      .in_active_i      (in_active_i),
      .staging_room_i   (staging_room),
      .request_room_i   (request_room),
      .frame_room_i     (frame_room),
      .sync_slots_full_i(sync_slots_full),
      .start_o          (start),
      .extend_o         (extend),
      .word_index_o     (word_index),
      .length_next_o    (length_next),
      .open_o           (frame_open),
      .push_o           (push),
      .push_beat_o      (push_beat),
      .finish_o         (finish),
      .finish_info_o    (finish_info),
      .request_o        (request),
      .request_data_o   (request_data)
  );

  // arrival times, banks and lookups
  logic        arrival_valid;
  hg_arrival_t arrival;
  logic        bank_valid;
  logic        bank;

  hg_ingress_lookup #(
      .PORT    (PORT),
      .IS_HOST (IS_HOST),
      .FRAMES  (FRAMES),
      .REQUESTS(REQUESTS),
      .LANES   (LANES)
  ) u_lookup (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .timebus_i      (timebus_i),
      .rx_obs_i       (rx_obs_i),
      .rx_active_i    (in_active_i),
      .observed_o     (observed),
      .epoch_i        (epoch_i),
      .start_i        (start),
      .stamp_i        (in_word_i.stamp),
      .host_stamp_i   (host_stamp_i),
      .lane_room_o    (lane_room),
      .request_i      (request),
      .request_data_i (request_data),
      .request_room_o (request_room),
      .arrival_valid_o(arrival_valid),
      .arrival_o      (arrival),
      .bank_valid_o   (bank_valid),
      .bank_o         (bank),
      .lookup_valid_o (lookup_valid_o),
      .lookup_ready_i (lookup_ready_i),
      .lookup_req_o   (lookup_req_o)
  );

  // sync frames: field capture, correction edit and end-record fields
  logic                               retire;
  logic                               edit_ready;
  logic             [  HG_BEAT_W-1:0] edited_data;
  logic                               sync_fields_ready;
  logic                               sync_frame;
  logic                               sync_malformed;
  logic             [HG_MASTER_W-1:0] sync_master;
  hg_cycle_num_t                      sync_int_cycle;
  hg_ns_t                             sync_master_ns;
  logic             [           63:0] sync_correction;

  // staging
  logic                               write_valid_q;
  hg_ingress_beat_t                   write_beat_q;
  logic             [    STAGING_W:0] write_ptr_q;
  logic             [    STAGING_W:0] read_ptr_q;
  logic             [    STAGING_W:0] readable;
  logic                               read_enable;
  logic                               head_valid_q;
  hg_ingress_beat_t                   head_beat;
  logic                               head_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
      write_ptr_q   <= '0;
      read_ptr_q    <= '0;
      head_valid_q  <= 1'b0;
    end else begin
      write_valid_q <= push;
      if (write_valid_q) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (read_enable) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      head_valid_q <= read_enable || (head_valid_q && !head_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      write_beat_q <= push_beat;
    end
  end

  assign readable    = write_ptr_q - read_ptr_q;
  assign occupancy   = readable + OCCUPANCY_W'(write_valid_q);
  assign read_enable = (readable != '0) && (!head_valid_q || head_pop);

  // The room for the next beat is decided a cycle ahead from the occupancy it
  // will have, because it gates every start word and through it the capture
  // enables of the sync fields.
  assign occupancy_next = occupancy + OCCUPANCY_W'(push) - OCCUPANCY_W'(read_enable);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staging_room_q <= 1'b1;
    end else begin
      staging_room_q <= 32'(occupancy_next) < STAGING_BEATS;
    end
  end

  hg_ram_1r1w #(
      .DEPTH(STAGING_BEATS),
      .WIDTH($bits(hg_ingress_beat_t))
  ) u_staging (
      .clk_i    (clk_i),
      .wr_en_i  (write_valid_q),
      .wr_addr_i(write_ptr_q[STAGING_W-1:0]),
      .wr_data_i(write_beat_q),
      .rd_en_i  (read_enable),
      .rd_addr_i(read_ptr_q[STAGING_W-1:0]),
      .rd_data_o(head_beat)
  );

  // lookup results: a plan for the beat writer and the full response for
  // the end record
  beat_plan_t     plan;
  logic           plan_empty;
  logic           plan_pop;
  // the port was checked on arrival, and the VID goes no further
  /* verilator lint_off UNUSEDSIGNAL */
  hg_lookup_rsp_t response;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           response_empty;
  logic           response_pop;
  logic           response_write;

  hg_ingress_fifo #(
      .WIDTH($bits(beat_plan_t)),
      .DEPTH(FRAMES)
  ) u_plans (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (lookup_rsp_valid_i),
      .data_i ({lookup_rsp_i.hit && lookup_rsp_i.rec.valid, lookup_rsp_i.rec.tclass}),
      .pop_i  (plan_pop),
      .data_o (plan),
      .empty_o(plan_empty)
  );

  hg_ingress_fifo #(
      .WIDTH($bits(hg_lookup_rsp_t)),
      .DEPTH(FRAMES)
  ) u_responses (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (lookup_rsp_valid_i),
      .data_i (lookup_rsp_i),
      .pop_i  (response_pop),
      .data_o (response),
      .empty_o(response_empty)
  );

  hg_sync_ingress #(
      .FRAMES      (FRAMES),
      .WORD_COUNT_W(WORD_COUNT_W)
  ) u_sync_ingress (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .word_valid_i       (start || extend),
      .start_i            (start),
      .word_index_i       (word_index),
      .word_data_i        (in_word_i.data),
      .word_length_i      (length_next),
      .finish_i           (finish),
      .finish_length_i    (finish_info.length),
      .arrival_valid_i    (arrival_valid),
      .arrival_cont_ns_i  (arrival.continuous_ns),
      .beat_sof_i         (head_beat.sof),
      .beat_eof_i         (head_beat.eof),
      .beat_pop_i         (head_pop),
      .beat_data_i        (head_beat.data),
      .edit_ready_o       (edit_ready),
      .beat_data_o        (edited_data),
      .retire_i           (retire),
      .fields_ready_o     (sync_fields_ready),
      .fields_sync_o      (sync_frame),
      .fields_malformed_o (sync_malformed),
      .fields_master_o    (sync_master),
      .fields_int_cycle_o (sync_int_cycle),
      .fields_master_ns_o (sync_master_ns),
      .fields_correction_o(sync_correction),
      .slots_full_o       (sync_slots_full)
  );

  // beat writer: a frame without a valid stream drops its beats here, before
  // any cell is taken
  assign beat_valid_o  = head_valid_q && !plan_empty && plan.write && edit_ready;
  assign beat_o.sof    = head_beat.sof;
  assign beat_o.eof    = head_beat.eof;
  assign beat_o.tclass = plan.tclass;
  assign beat_o.data   = edited_data;

  assign head_pop = head_valid_q && !plan_empty && edit_ready && (!plan.write || beat_ready_i);
  assign plan_pop = head_pop && head_beat.eof;

  // closed frames, arrivals and chains
  hg_ingress_info_t frame_info;
  logic             frame_empty;
  hg_arrival_t      frame_arrival;
  logic             arrival_empty;
  logic             frame_bank;
  logic             frame_banks_empty;
  hg_chain_t        chain;
  logic             chain_empty;
  logic             record_ready;
  hg_eof_rec_t      record_q;
  logic             record_valid_q;

  hg_ingress_fifo #(
      .WIDTH($bits(hg_ingress_info_t)),
      .DEPTH(FRAMES)
  ) u_frames (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (finish),
      .data_i (finish_info),
      .pop_i  (retire),
      .data_o (frame_info),
      .empty_o(frame_empty)
  );

  hg_ingress_fifo #(
      .WIDTH($bits(hg_arrival_t)),
      .DEPTH(FRAMES)
  ) u_arrivals (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (arrival_valid),
      .data_i (arrival),
      .pop_i  (retire),
      .data_o (frame_arrival),
      .empty_o(arrival_empty)
  );

  hg_ingress_fifo #(
      .WIDTH(1),
      .DEPTH(FRAMES)
  ) u_frame_banks (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (bank_valid),
      .data_i (bank),
      .pop_i  (retire),
      .data_o (frame_bank),
      .empty_o(frame_banks_empty)
  );

  hg_ingress_fifo #(
      .WIDTH($bits(hg_chain_t)),
      .DEPTH(FRAMES)
  ) u_chains (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (chain_valid_i),
      .data_i (chain_i),
      .pop_i  (retire && response_write),
      .data_o (chain),
      .empty_o(chain_empty)
  );

  // end records, in frame order; a sync record waits for room in its queue
  logic                              sync_push;
  logic                              sync_room;
  logic                              sync_empty;
  logic                              sync_pop;
  logic           [SYNC_COUNT_W-1:0] sync_count_q;
  hg_sync_frame_t                    sync_record;

  assign response_write = response.hit && response.rec.valid;
  assign record_ready   = !frame_empty && !arrival_empty && !frame_banks_empty && !response_empty
                          && sync_fields_ready
                          && (!response_write || !chain_empty);
  assign sync_push = sync_frame && frame_info.status == HG_RX_OK && response.hit;
  assign sync_room = 32'(sync_count_q) < SYNC_RECORDS;
  assign retire = record_ready && (!record_valid_q || eof_ready_i) && (!sync_push || sync_room);
  assign response_pop = retire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_valid_q <= 1'b0;
      frames_q       <= '0;
    end else begin
      if (retire) begin
        record_valid_q <= 1'b1;
      end else if (eof_ready_i) begin
        record_valid_q <= 1'b0;
      end
      frames_q <= frames_next;
    end
  end

  assign frames_next = frames_q + FRAME_COUNT_W'(start) - FRAME_COUNT_W'(retire);

  // A host frame can pause for longer than the settle time after a step, so
  // every frame in flight when a step takes effect is marked. Frames retire in
  // start order, so the marked ones are always the oldest.
  logic [FRAME_COUNT_W-1:0] stepped_frames_q;
  logic                     frame_stepped;

  assign frame_stepped = stepped_frames_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stepped_frames_q <= '0;
    end else if (timebus_i.stepped) begin
      stepped_frames_q <= frames_next;
    end else if (retire && frame_stepped) begin
      stepped_frames_q <= stepped_frames_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (retire) begin
      record_q.port    <= PORT;
      record_q.status  <= frame_info.status;
      record_q.hit     <= response.hit;
      record_q.stream  <= response.stream;
      record_q.rec     <= response.rec;
      record_q.pcp     <= response.pcp;
      record_q.is_sync <= sync_frame;
      record_q.epoch   <= frame_bank;
      record_q.length  <= frame_info.length;
      record_q.chain   <= response_write ? chain : '0;
      record_q.arrival <= frame_arrival;
    end
  end

  assign eof_valid_o = record_valid_q;
  assign eof_o       = record_q;

  // sync records to the synchronization unit
  always_comb begin
    sync_record.port       = PORT;
    sync_record.stream     = response.stream;
    sync_record.master     = sync_master;
    sync_record.malformed  = sync_malformed;
    sync_record.stepped    = frame_stepped;
    sync_record.int_cycle  = sync_int_cycle;
    sync_record.master_ns  = sync_master_ns;
    sync_record.correction = sync_correction;
    sync_record.ingress_ns = frame_arrival.ns;
  end

  hg_ingress_fifo #(
      .WIDTH($bits(hg_sync_frame_t)),
      .DEPTH(SYNC_RECORDS)
  ) u_sync_records (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (retire && sync_push),
      .data_i (sync_record),
      .pop_i  (sync_pop),
      .data_o (sync_frame_o),
      .empty_o(sync_empty)
  );

  assign sync_valid_o = !sync_empty;
  assign sync_pop     = sync_valid_o && sync_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_count_q <= '0;
    end else begin
      sync_count_q <= sync_count_q + SYNC_COUNT_W'(retire && sync_push) - SYNC_COUNT_W'(sync_pop);
    end
  end

  // checks
  if ((STAGING_BEATS & (STAGING_BEATS - 1)) != 0 || STAGING_BEATS < 2) begin : g_bad_staging
    $error("STAGING_BEATS must be a power of two");
  end

  `HG_ASSERT(a_staging_no_overflow, clk_i, rst_ni, push |-> 32'(occupancy) < STAGING_BEATS)
  `HG_INVARIANT(a_staging_room, clk_i, rst_ni, staging_room_q == (32'(occupancy) < STAGING_BEATS))
  `HG_ASSERT(a_beat_stable, clk_i, rst_ni,
             beat_valid_o && !beat_ready_i |=> beat_valid_o && $stable(beat_o))
  `HG_ASSERT(a_sync_stable, clk_i, rst_ni,
             sync_valid_o && !sync_ready_i |=> sync_valid_o && $stable(sync_frame_o))
  `HG_ASSERT(a_record_stable, clk_i, rst_ni, eof_valid_o && !eof_ready_i |=> eof_valid_o && $stable
                                             (eof_o))
  `HG_ASSERT(a_response_expected, clk_i, rst_ni,
             lookup_rsp_valid_i |-> !frame_empty || frame_open || !response_empty || frames_q != '0)
  `HG_ASSERT(a_response_port, clk_i, rst_ni, lookup_rsp_valid_i |-> lookup_rsp_i.port == PORT)
  `HG_ASSERT(a_chain_expected, clk_i, rst_ni, chain_valid_i |-> frames_q != '0)
  `HG_ASSERT(a_lookup_in_flight, clk_i, rst_ni, lookup_valid_o |-> frames_q != '0)
  `HG_INVARIANT(a_frames_bounded, clk_i, rst_ni, 32'(frames_q) <= FRAMES)
  `HG_INVARIANT(a_stepped_bounded, clk_i, rst_ni, stepped_frames_q <= frames_q)

endmodule
