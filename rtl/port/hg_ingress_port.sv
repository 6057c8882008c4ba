module hg_ingress_port
  import hg_pkg::*;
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

    input  logic        in_valid_i,
    output logic        in_ready_o,
    input  hg_rx_word_t in_word_i,
    input  logic        in_active_i,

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
  // The host sends a 60-byte frame every eight cycles and needs the deeper set.
  localparam int unsigned FRAMES = IS_HOST ? 16 : 8;
  localparam int unsigned FRAME_COUNT_W = $clog2(FRAMES + 1);
  // Lookup requests wait here for the bank of their arrival cycle, which is
  // known about ten cycles after the start word. The host needs a third entry
  // to keep one frame every eight cycles while the arbiter serves other ports.
  localparam int unsigned REQUESTS = IS_HOST ? 3 : 2;
  localparam int unsigned REQUEST_COUNT_W = $clog2(REQUESTS + 1);
  localparam int unsigned WORDS_PER_BEAT = HG_BEAT_W / 64;
  localparam int unsigned SLOT_W = $clog2(WORDS_PER_BEAT + 1);
  localparam int unsigned HEADER_WORDS = (HG_HEADER_BYTES + 7) / 8;
  localparam int unsigned WORD_COUNT_W = 12;
  localparam int unsigned STAGING_W = $clog2(STAGING_BEATS);
  localparam int unsigned OCCUPANCY_W = STAGING_W + 1;
  localparam hg_len_t MAX_STORED = hg_len_t'(HG_MAX_FRAME - HG_FCS_BYTES);
  localparam int unsigned SYNC_RECORDS = 2;
  localparam int unsigned SYNC_COUNT_W = $clog2(SYNC_RECORDS + 1);

  typedef struct packed {
    logic                 sof;
    logic                 eof;
    logic [HG_BEAT_W-1:0] data;
  } staged_beat_t;

  typedef struct packed {
    hg_rx_status_e status;
    hg_len_t       length;
  } frame_info_t;

  typedef struct packed {
    logic [HG_HEADER_BYTES*8-1:0] header;
    logic [4:0]                   header_bytes;
    hg_vid_t                      default_vid;
  } request_t;

  typedef struct packed {
    logic running;
    logic active;
    logic pending;
    logic after_pending;
    logic before_since;
  } bank_terms_t;

  typedef struct packed {
    logic      write;
    hg_class_e tclass;
  } beat_plan_t;

  // resources
  logic          [      OCCUPANCY_W-1:0]       occupancy;
  logic                                        staging_room;
  logic                                        request_room;
  logic          [  REQUEST_COUNT_W-1:0]       requests_q;
  logic          [    FRAME_COUNT_W-1:0]       frames_q;
  logic                                        frame_room;
  logic                                        sync_slots_full;

  // input state
  logic                                        in_frame_q;
  logic                                        flush_q;
  logic          [     WORD_COUNT_W-1:0]       words_q;
  logic          [   WORDS_PER_BEAT-1:0][63:0] assembly_q;
  logic          [           SLOT_W-1:0]       assembly_count_q;
  logic                                        assembly_sof_q;
  logic          [HG_HEADER_BYTES*8-1:0]       header_q;
  logic                                        header_sent_q;
  hg_len_t                                     length_q;
  hg_rx_status_e                               flush_status_q;

  // input events
  logic                                        close_needed;
  logic                                        close;
  logic                                        flush;
  logic                                        accept;
  logic                                        start;
  logic                                        extend;
  logic                                        word_last;
  logic          [                  3:0]       word_bytes;
  hg_len_t                                     length_next;
  logic          [HG_HEADER_BYTES*8-1:0]       header_next;
  logic                                        push;
  staged_beat_t                                push_beat;
  logic                                        finish;
  frame_info_t                                 finish_info;
  logic                                        request;
  hg_len_t                                     request_length;
  request_t                                    request_data;

  assign staging_room = 32'(occupancy) < STAGING_BEATS;
  assign request_room = 32'(requests_q) < REQUESTS;
  assign frame_room   = 32'(frames_q) < FRAMES;

  // A start word is held back while the frame before it is still open (it is
  // closed as truncated first), while the frame queues or the two sync slots
  // are full, and while the domain observation is invalid, which lasts a few
  // cycles after a time jump.
  always_comb begin
    in_ready_o = init_done_i && in_active_i && !flush_q && staging_room
                 && ((in_frame_q && header_sent_q) || request_room);
    if (in_valid_i && in_word_i.sof) begin
      if (in_frame_q || !frame_room || sync_slots_full || (!IS_HOST && !rx_obs_i.valid)) begin
        in_ready_o = 1'b0;
      end
    end
  end

  assign accept = in_valid_i && in_ready_o;
  assign start = accept && in_word_i.sof;
  assign extend = accept && !in_word_i.sof && in_frame_q;

  assign close_needed = in_frame_q && !flush_q && (!in_active_i || (in_valid_i && in_word_i.sof));
  assign close = close_needed && staging_room && (header_sent_q || request_room);
  assign flush = flush_q && staging_room;

  assign word_last = in_word_i.eof;
  assign word_bytes = word_last ? 4'(in_word_i.last_bytes) + 4'd1 : 4'd8;
  assign length_next = (start ? '0 : length_q) + hg_len_t'(word_bytes);

  // header bytes 0 to 21 from the first three words
  always_comb begin
    header_next = start ? '0 : header_q;
    if (start) begin
      header_next[63:0] = in_word_i.data;
    end else if (32'(words_q) == 1) begin
      header_next[127:64] = in_word_i.data;
    end else if (32'(words_q) == 2) begin
      header_next[HG_HEADER_BYTES*8-1:128] = in_word_i.data[HG_HEADER_BYTES*8-129:0];
    end
  end

  // beat to stage, at most one per cycle
  always_comb begin
    push        = 1'b0;
    push_beat   = '0;
    finish      = 1'b0;
    finish_info = '{status: in_word_i.status, length: length_next};
    if (close || flush) begin
      push          = 1'b1;
      push_beat.sof = assembly_sof_q;
      push_beat.eof = 1'b1;
      for (int slot = 0; slot < int'(WORDS_PER_BEAT); slot++) begin
        if (slot < int'(assembly_count_q)) begin
          push_beat.data[64*slot+:64] = assembly_q[slot];
        end
      end
      finish = 1'b1;
      finish_info = '{status: close ? HG_RX_TRUNCATED : flush_status_q, length: length_q};
    end else if (extend && 32'(assembly_count_q) == WORDS_PER_BEAT) begin
      // the full beat leaves now that the frame is known to go on
      push           = 1'b1;
      push_beat.sof  = assembly_sof_q;
      push_beat.data = HG_BEAT_W'(assembly_q);
    end else if ((start || extend) && word_last) begin
      push          = 1'b1;
      push_beat.sof = start || assembly_sof_q;
      push_beat.eof = 1'b1;
      for (int slot = 0; slot < int'(WORDS_PER_BEAT); slot++) begin
        if (!start && slot < int'(assembly_count_q)) begin
          push_beat.data[64*slot+:64] = assembly_q[slot];
        end else if ((start && slot == 0) || (!start && slot == int'(assembly_count_q))) begin
          push_beat.data[64*slot+:64] = in_word_i.data;
        end
      end
      finish = 1'b1;
    end
  end

  // lookup request, once per frame at 22 bytes or at the end
  always_comb begin
    request        = 1'b0;
    request_length = length_next;
    if (close && !header_sent_q) begin
      request        = 1'b1;
      request_length = length_q;
    end else if ((start || extend) && (start || !header_sent_q)
                 && (word_last || (!start && 32'(words_q) == HEADER_WORDS - 1))) begin
      request = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frame_q       <= 1'b0;
      flush_q          <= 1'b0;
      words_q          <= '0;
      assembly_count_q <= '0;
      assembly_sof_q   <= 1'b0;
      header_sent_q    <= 1'b0;
      length_q         <= '0;
      flush_status_q   <= HG_RX_OK;
    end else begin
      if (start || extend) begin
        in_frame_q <= 1'b1;
        words_q    <= start ? WORD_COUNT_W'(1) : words_q + 1'b1;
        length_q   <= length_next;
        if (request) begin
          header_sent_q <= 1'b1;
        end else if (start) begin
          header_sent_q <= 1'b0;
        end
        if (start || 32'(assembly_count_q) == WORDS_PER_BEAT) begin
          assembly_count_q <= SLOT_W'(1);
          assembly_sof_q   <= start;
        end else begin
          assembly_count_q <= assembly_count_q + 1'b1;
        end
        if (word_last) begin
          if (!start && 32'(assembly_count_q) == WORDS_PER_BEAT) begin
            // the last word opens a beat of its own, staged next cycle
            flush_q        <= 1'b1;
            flush_status_q <= in_word_i.status;
          end else begin
            in_frame_q <= 1'b0;
          end
        end
      end
      if (close || flush) begin
        in_frame_q <= 1'b0;
        flush_q    <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start || extend) begin
      header_q <= header_next;
      if (start || 32'(assembly_count_q) == WORDS_PER_BEAT) begin
        assembly_q[0] <= in_word_i.data;
      end else begin
        assembly_q[assembly_count_q[$clog2(WORDS_PER_BEAT)-1:0]] <= in_word_i.data;
      end
    end
  end

  // request fields, captured with the header
  always_comb begin
    request_data.header = close ? header_q : header_next;
    request_data.header_bytes = (request_length > hg_len_t'(HG_HEADER_BYTES))
                                ? 5'(HG_HEADER_BYTES) : 5'(request_length);
    request_data.default_vid = default_vid_i;
  end

  // arrival time of each frame, in start order
  logic        arrival_valid;
  hg_arrival_t arrival;

  hg_stamp_to_time #(
      .USE_NOW(IS_HOST)
  ) u_stamp (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (start),
      .stamp_i  (in_word_i.stamp),
      .obs_i    (rx_obs_i),
      .timebus_i(timebus_i),
      .valid_o  (arrival_valid),
      .arrival_o(arrival)
  );

  // bank of the arrival cycle
  hg_cycle_num_t from_pending;
  hg_cycle_num_t from_since;
  logic          bank_valid_q;
  bank_terms_t   bank_terms_q;
  logic          bank;

  assign from_pending = arrival.cycle_num - epoch_i.pending_cycle;
  assign from_since   = arrival.cycle_num - epoch_i.since_cycle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_valid_q <= 1'b0;
    end else begin
      bank_valid_q <= arrival_valid;
    end
  end

  // the two differences fill a cycle, so the choice is made behind them
  always_ff @(posedge clk_i) begin
    if (arrival_valid) begin
      bank_terms_q.running       <= epoch_i.running;
      bank_terms_q.active        <= epoch_i.active;
      bank_terms_q.pending       <= epoch_i.pending;
      bank_terms_q.after_pending <= !from_pending[HG_CYCLE_NUM_W-1];
      bank_terms_q.before_since  <= from_since[HG_CYCLE_NUM_W-1];
    end
  end

  always_comb begin
    bank = bank_terms_q.active;
    if (bank_terms_q.running && bank_terms_q.pending && bank_terms_q.after_pending) begin
      bank = !bank_terms_q.active;
    end else if (bank_terms_q.running && bank_terms_q.before_since) begin
      bank = !bank_terms_q.active;
    end
  end

  // lookup requests, each sent once the bank of its frame is known
  request_t request_head;
  logic     requests_empty;
  logic     lookup_bank;
  logic     lookup_banks_empty;
  logic     lookup_taken;

  hg_ingress_fifo #(
      .WIDTH($bits(request_t)),
      .DEPTH(REQUESTS)
  ) u_requests (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (request),
      .data_i (request_data),
      .pop_i  (lookup_taken),
      .data_o (request_head),
      .empty_o(requests_empty)
  );

  hg_ingress_fifo #(
      .WIDTH(1),
      .DEPTH(FRAMES)
  ) u_lookup_banks (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (bank_valid_q),
      .data_i (bank),
      .pop_i  (lookup_taken),
      .data_o (lookup_bank),
      .empty_o(lookup_banks_empty)
  );

  assign lookup_valid_o = !requests_empty && !lookup_banks_empty;
  assign lookup_taken   = lookup_valid_o && lookup_ready_i;

  always_comb begin
    lookup_req_o.port         = PORT;
    lookup_req_o.header       = request_head.header;
    lookup_req_o.header_bytes = request_head.header_bytes;
    lookup_req_o.default_vid  = request_head.default_vid;
    lookup_req_o.epoch        = lookup_bank;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      requests_q <= '0;
    end else begin
      requests_q <= requests_q + REQUEST_COUNT_W'(request) - REQUEST_COUNT_W'(lookup_taken);
    end
  end

  // sync frames: field capture, correction edit and end-record fields
  logic                            retire;
  logic                            edit_ready;
  logic          [  HG_BEAT_W-1:0] edited_data;
  logic                            sync_fields_ready;
  logic                            sync_frame;
  logic                            sync_malformed;
  logic          [HG_MASTER_W-1:0] sync_master;
  hg_cycle_num_t                   sync_int_cycle;
  hg_ns_t                          sync_master_ns;
  logic          [           63:0] sync_correction;

  // staging
  logic                            write_valid_q;
  staged_beat_t                    write_beat_q;
  logic          [    STAGING_W:0] write_ptr_q;
  logic          [    STAGING_W:0] read_ptr_q;
  logic          [    STAGING_W:0] readable;
  logic                            read_enable;
  logic                            head_valid_q;
  staged_beat_t                    head_beat;
  logic                            head_pop;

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

  hg_ram_1r1w #(
      .DEPTH(STAGING_BEATS),
      .WIDTH($bits(staged_beat_t))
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
      .word_index_i       (start ? '0 : words_q),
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
  frame_info_t frame_info;
  logic        frame_empty;
  hg_arrival_t frame_arrival;
  logic        arrival_empty;
  logic        frame_bank;
  logic        frame_banks_empty;
  hg_chain_t   chain;
  logic        chain_empty;
  logic        record_ready;
  hg_eof_rec_t record_q;
  logic        record_valid_q;

  hg_ingress_fifo #(
      .WIDTH($bits(frame_info_t)),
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
      .push_i (bank_valid_q),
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
      frames_q <= frames_q + FRAME_COUNT_W'(start) - FRAME_COUNT_W'(retire);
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
  `HG_ASSERT(a_request_room, clk_i, rst_ni, request |-> request_room)
  `HG_ASSERT(a_request_stable, clk_i, rst_ni,
             lookup_valid_o && !lookup_ready_i |=> lookup_valid_o && $stable(lookup_req_o))
  `HG_ASSERT(a_beat_stable, clk_i, rst_ni,
             beat_valid_o && !beat_ready_i |=> beat_valid_o && $stable(beat_o))
  `HG_ASSERT(a_sync_stable, clk_i, rst_ni,
             sync_valid_o && !sync_ready_i |=> sync_valid_o && $stable(sync_frame_o))
  `HG_ASSERT(a_record_stable, clk_i, rst_ni, eof_valid_o && !eof_ready_i |=> eof_valid_o && $stable
                                             (eof_o))
  `HG_ASSERT(
      a_response_expected, clk_i, rst_ni,
      lookup_rsp_valid_i |-> !frame_empty || in_frame_q || flush_q || !response_empty || frames_q != '0)
  `HG_ASSERT(a_response_port, clk_i, rst_ni, lookup_rsp_valid_i |-> lookup_rsp_i.port == PORT)
  `HG_ASSERT(a_chain_expected, clk_i, rst_ni, chain_valid_i |-> frames_q != '0)
  `HG_ASSERT(a_lookup_in_flight, clk_i, rst_ni, lookup_valid_o |-> frames_q != '0)
  `HG_ASSERT(a_frame_length, clk_i, rst_ni, (start || extend) |-> length_next <= MAX_STORED)
  `HG_INVARIANT(a_frames_bounded, clk_i, rst_ni, 32'(frames_q) <= FRAMES)
  `HG_INVARIANT(a_requests_bounded, clk_i, rst_ni, 32'(requests_q) <= REQUESTS)
  `HG_INVARIANT(a_no_ready_before_init, clk_i, rst_ni, init_done_i || !in_ready_o)

endmodule
