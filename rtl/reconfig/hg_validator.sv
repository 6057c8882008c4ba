module hg_validator
  import hg_pkg::*;
  import hg_reconfig_pkg::*;
#(
    parameter int unsigned MAC_PORTS = HG_MAC_PORTS,
    parameter int unsigned STREAMS   = HG_STREAMS
) (
    input  logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input  logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    output logic init_done_o,

    input logic                                    start_i,
    input logic                                    bank_i,
    input logic                                    running_i,
    input hg_cycle_ns_t                            cycle_len_i,
    input logic            [1:0]                   written_i,
    input logic                                    changed_i,
    input hg_entry_count_t [1:0][HG_MAC_PORTS-1:0] length_i,

    output logic             busy_o,
    output logic             done_o,
    output hg_check_result_t result_o,

    output logic          entry_req_valid_o,
    input  logic          entry_req_ready_i,
    output hg_port_t      entry_req_port_o,
    output hg_entry_req_t entry_req_o,
    input  logic          entry_rsp_valid_i,
    input  hg_entry_t     entry_rsp_i,

    output logic           stream_rd_valid_o,
    input  logic           stream_rd_grant_i,
    output hg_stream_rd_t  stream_rd_o,
    input  logic           stream_rd_rsp_valid_i,
    input  hg_stream_rec_t stream_rd_rsp_i,

    output logic         gap_valid_o,
    output logic         gap_bank_o,
    output hg_port_t     gap_port_o,
    output hg_cycle_ns_t gap_o
);

  `include "hg_assert.svh"

  localparam int unsigned CREDITS = 8;
  localparam int unsigned CREDIT_W = $clog2(CREDITS + 1);
  localparam int unsigned STREAM_ADDR_W = (STREAMS > 1) ? $clog2(STREAMS) : 1;
  localparam int unsigned ITEM_W = HG_TABLE_INDEX_W + $bits(hg_entry_t);

  typedef struct packed {
    hg_entry_idx_t index;
    hg_entry_t     entry;
  } item_t;

  typedef enum logic [3:0] {
    VAL_INIT,
    VAL_IDLE,
    VAL_SEGMENT,
    VAL_DRAIN,
    VAL_CLOSE,
    VAL_RECORD,
    VAL_STREAMS,
    VAL_FINISH
  } val_state_e;

  // sweep control
  val_state_e                           state_q;
  logic                                 bank_q;
  logic                                 running_q;
  hg_cycle_ns_t                         cycle_len_q;
  logic                                 interrupted_q;
  logic                                 failed_q;
  hg_check_result_t                     result_q;
  hg_check_result_t                     final_q;
  logic                                 done_q;
  hg_port_t                             port_q;
  logic                                 old_segment_q;
  hg_entry_count_t                      length_q;
  hg_entry_count_t                      issued_q;
  hg_entry_idx_t                        answered_q;
  logic             [     CREDIT_W-1:0] credits_q;
  logic             [  STREAM_ADDR_W:0] stream_next_q;
  logic             [STREAM_ADDR_W-1:0] init_index_q;
  logic                                 segment_bank;

  assign segment_bank = old_segment_q ? !bank_q : bank_q;

  // entry requests, write-backs first unless a read already waits
  logic  wb_valid;
  logic  wb_pop;
  item_t wb_item;
  logic  read_ready;
  logic  read_held_q;
  logic  write_turn;
  logic  read_issue;
  logic  retire_old;

  assign read_ready = state_q == VAL_SEGMENT && issued_q < length_q && credits_q != '0;
  assign write_turn = wb_valid && !read_held_q;
  assign read_issue = !write_turn && read_ready && entry_req_ready_i;
  assign wb_pop = write_turn && entry_req_ready_i;

  assign entry_req_valid_o = write_turn || read_ready;
  assign entry_req_port_o = port_q;

  always_comb begin
    entry_req_o = '{
        write: 1'b0,
        bank: segment_bank,
        index: hg_entry_idx_t'(issued_q),
        entry: '0
    };
    if (write_turn) begin
      entry_req_o = '{write: 1'b1, bank: bank_q, index: wb_item.index, entry: wb_item.entry};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_held_q <= 1'b0;
    end else begin
      read_held_q <= !write_turn && read_ready && !entry_req_ready_i;
    end
  end

  // entry responses wait for a stream read
  logic  entry_valid;
  item_t entry_item;
  logic  entry_pop;
  logic  entry_room;

  hg_event_fifo #(
      .WIDTH(ITEM_W),
      .DEPTH(CREDITS)
  ) u_entries (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(entry_rsp_valid_i),
      .push_ready_o(entry_room),
      .push_data_i (ITEM_W'({answered_q, entry_rsp_i})),
      .pop_valid_o (entry_valid),
      .pop_ready_i (entry_pop),
      .pop_data_o  (entry_item)
  );

  // stream reads, fixed latency of two cycles after the grant
  logic stream_phase;
  logic stream_issue;

  assign stream_phase = state_q == VAL_STREAMS && 32'(stream_next_q) < STREAMS;
  assign stream_rd_valid_o = entry_valid || stream_phase;
  assign stream_rd_o = '{
          bank: entry_valid ? segment_bank : bank_q,
          stream: entry_valid ? entry_item.entry.stream : hg_stream_t'(stream_next_q)
      };
  assign entry_pop = entry_valid && stream_rd_grant_i;
  assign stream_issue = !entry_valid && stream_phase && stream_rd_grant_i;

  logic  read1_valid_q;
  logic  read1_stream_q;
  item_t read1_q;
  logic  read2_valid_q;
  logic  read2_stream_q;
  item_t read2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read1_valid_q  <= 1'b0;
      read1_stream_q <= 1'b0;
      read2_valid_q  <= 1'b0;
      read2_stream_q <= 1'b0;
    end else begin
      read1_valid_q  <= entry_pop;
      read1_stream_q <= stream_issue;
      read2_valid_q  <= read1_valid_q;
      read2_stream_q <= read1_stream_q;
    end
  end

  always_ff @(posedge clk_i) begin
    read1_q <= entry_pop ? entry_item : item_t'({
        HG_TABLE_INDEX_W'(0), hg_cycle_ns_t'(0), hg_stream_t'(stream_next_q), 1'b0
    });
    read2_q <= read1_q;
  end

  // entry checks that need only the entry and its record
  logic              check_valid_q;
  hg_entry_verdict_t check_q;
  logic              lookup_valid;
  hg_stream_t        lookup_stream;
  hg_stream_t        forward_stream;

  hg_entry_check u_check (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cycle_len_i     (cycle_len_q),
      .port_i          (port_q),
      .valid_i         (read2_valid_q),
      .index_i         (read2_q.index),
      .entry_i         (read2_q.entry),
      .record_i        (stream_rd_rsp_i),
      .lookup_valid_o  (lookup_valid),
      .lookup_stream_o (lookup_stream),
      .forward_stream_o(forward_stream),
      .valid_o         (check_valid_q),
      .verdict_o       (check_q)
  );

  // previous entries of the segment
  logic      [31:0] prev_offset_q;
  logic      [31:0] prev_end_q;
  logic      [31:0] first_wrapped_q;
  logic      [31:0] old_last_end_q;
  logic             old_present_q;

  // checks in the order of the result codes
  hg_check_e        check_code;
  logic             first_entry;
  logic             duplicate;
  logic             entry_next;

  assign first_entry = check_q.index == '0;
  assign entry_next  = check_q.next_cycle;

  always_comb begin
    check_code = HG_CHECK_OK;
    if (check_q.offset_late) begin
      check_code = HG_CHECK_OFFSET;
    end else if (!first_entry && 32'(check_q.entry.offset) <= prev_offset_q) begin
      check_code = HG_CHECK_ORDER;
    end else if (!first_entry && 32'(check_q.entry.offset) < prev_end_q) begin
      check_code = HG_CHECK_SPACING;
    end else if (first_entry && running_q && old_present_q
                 && check_q.wrapped_offset < old_last_end_q) begin
      check_code = HG_CHECK_BOUNDARY;
    end else if (check_q.stream_invalid) begin
      check_code = HG_CHECK_STREAM_INVALID;
    end else if (check_q.not_tt) begin
      check_code = HG_CHECK_NOT_TT;
    end else if (check_q.not_routed) begin
      check_code = HG_CHECK_NOT_ROUTED;
    end else if (check_q.window_bad) begin
      check_code = HG_CHECK_WINDOW;
    end else if (duplicate) begin
      check_code = HG_CHECK_DUPLICATE;
    end else if (check_q.in_interval) begin
      check_code = HG_CHECK_INTERVAL;
    end
  end

  // seen bits and stream sweep
  logic             sweep_valid;
  hg_check_result_t sweep_result;

  hg_stream_sweep #(
      .MAC_PORTS(MAC_PORTS),
      .STREAMS  (STREAMS)
  ) u_sweep (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .running_i          (running_q),
      .cycle_len_i        (cycle_len_q),
      .port_i             (port_q),
      .old_segment_i      (old_segment_q),
      .clear_i            (state_q == VAL_INIT),
      .clear_stream_i     (hg_stream_t'(init_index_q)),
      .lookup_valid_i     (lookup_valid),
      .lookup_stream_i    (lookup_stream),
      .forward_stream_i   (forward_stream),
      .check_valid_i      (check_valid_q),
      .check_stream_i     (check_q.entry.stream),
      .check_next_i       (entry_next),
      .check_old_next_i   (check_q.entry.next_cycle),
      .duplicate_o        (duplicate),
      .sweep_read_i       (read1_stream_q),
      .sweep_read_stream_i(read1_q.entry.stream),
      .sweep_rsp_i        (read2_stream_q),
      .sweep_rsp_stream_i (read2_q.entry.stream),
      .record_i           (stream_rd_rsp_i),
      .sweep_valid_o      (sweep_valid),
      .sweep_result_o     (sweep_result)
  );

  // write-backs of the computed next_cycle
  logic wb_push;
  logic wb_room;

  assign wb_push = check_valid_q && !old_segment_q;

  hg_event_fifo #(
      .WIDTH(ITEM_W),
      .DEPTH(CREDITS)
  ) u_write_back (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(wb_push),
      .push_ready_o(wb_room),
      .push_data_i(ITEM_W'({
        check_q.index, check_q.entry.offset, check_q.entry.stream, entry_next
      })),
      .pop_valid_o(wb_valid),
      .pop_ready_i(wb_pop),
      .pop_data_o(wb_item)
  );

  assign retire_old = check_valid_q && old_segment_q;

  // largest usable gap
  logic                gap_step_valid_q;
  logic signed  [32:0] gap_step_q;
  logic signed  [32:0] largest_q;
  logic signed  [32:0] wrap_gap_q;
  logic                gap_valid_q;
  hg_cycle_ns_t        gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_step_valid_q <= 1'b0;
      gap_step_q       <= '0;
      largest_q        <= '0;
    end else begin
      gap_step_valid_q <= check_valid_q && !old_segment_q && !first_entry;
      gap_step_q       <= 33'(check_q.entry.offset) - 33'(prev_end_q);
      if (state_q == VAL_IDLE || state_q == VAL_RECORD) begin
        largest_q <= '0;
      end else if (gap_step_valid_q && gap_step_q > largest_q) begin
        largest_q <= gap_step_q;
      end
    end
  end

  // previous entry of the segment
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_offset_q   <= '0;
      prev_end_q      <= '0;
      first_wrapped_q <= '0;
      old_last_end_q  <= '0;
    end else if (check_valid_q) begin
      prev_offset_q <= 32'(check_q.entry.offset);
      prev_end_q    <= check_q.entry_end;
      if (first_entry) begin
        first_wrapped_q <= check_q.wrapped_offset;
      end
      if (old_segment_q) begin
        old_last_end_q <= check_q.entry_end;
      end
    end
  end

  // sweep sequencing
  logic             record_fail;
  hg_check_result_t record_value;
  logic             last_segment;

  assign last_segment = !old_segment_q && 32'(port_q) == MAC_PORTS - 1;

  always_comb begin
    record_fail  = 1'b0;
    record_value = '{code: check_code, port: port_q, index: hg_stream_t'(check_q.index)};
    if (check_valid_q && !old_segment_q && check_code != HG_CHECK_OK) begin
      record_fail = 1'b1;
    end else if (state_q == VAL_CLOSE && !old_segment_q && length_q != '0
                 && first_wrapped_q < prev_end_q) begin
      record_fail  = 1'b1;
      record_value = '{code: HG_CHECK_WRAP, port: port_q, index: hg_stream_t'(length_q - 1'b1)};
    end else if (sweep_valid && sweep_result.code != HG_CHECK_OK) begin
      record_fail  = 1'b1;
      record_value = sweep_result;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= VAL_INIT;
      init_index_q  <= '0;
      bank_q        <= 1'b0;
      running_q     <= 1'b0;
      cycle_len_q   <= '0;
      interrupted_q <= 1'b0;
      failed_q      <= 1'b0;
      result_q      <= '0;
      final_q       <= '0;
      done_q        <= 1'b0;
      port_q        <= '0;
      old_segment_q <= 1'b0;
      length_q      <= '0;
      issued_q      <= '0;
      answered_q    <= '0;
      credits_q     <= CREDIT_W'(CREDITS);
      stream_next_q <= '0;
      old_present_q <= 1'b0;
      wrap_gap_q    <= '0;
      gap_valid_q   <= 1'b0;
      gap_q         <= '0;
    end else begin
      done_q      <= 1'b0;
      gap_valid_q <= 1'b0;

      if (read_issue) begin
        issued_q <= issued_q + 1'b1;
      end
      if (entry_rsp_valid_i) begin
        answered_q <= answered_q + 1'b1;
      end
      credits_q <= credits_q - CREDIT_W'(read_issue) + CREDIT_W'(wb_pop) + CREDIT_W'(retire_old);
      if (stream_issue) begin
        stream_next_q <= stream_next_q + 1'b1;
      end
      if ((written_i[bank_q] || changed_i) && state_q != VAL_IDLE) begin
        interrupted_q <= 1'b1;
      end
      if (record_fail && !failed_q) begin
        failed_q <= 1'b1;
        result_q <= record_value;
      end

      unique case (state_q)
        VAL_INIT: begin
          init_index_q <= init_index_q + 1'b1;
          if (32'(init_index_q) == STREAMS - 1) begin
            state_q <= VAL_IDLE;
          end
        end

        VAL_IDLE: begin
          if (start_i) begin
            state_q       <= VAL_SEGMENT;
            bank_q        <= bank_i;
            running_q     <= running_i;
            cycle_len_q   <= cycle_len_i;
            interrupted_q <= 1'b0;
            failed_q      <= 1'b0;
            result_q      <= '0;
            port_q        <= '0;
            old_segment_q <= running_i;
            length_q      <= length_i[running_i?!bank_i : bank_i][0];
            issued_q      <= '0;
            answered_q    <= '0;
            stream_next_q <= '0;
          end
        end

        VAL_SEGMENT: begin
          if (issued_q == length_q) begin
            state_q <= VAL_DRAIN;
          end
        end

        VAL_DRAIN: begin
          if (credits_q == CREDIT_W'(CREDITS) && !gap_step_valid_q) begin
            state_q    <= VAL_CLOSE;
            wrap_gap_q <= 33'(first_wrapped_q) - 33'(prev_end_q);
          end
        end

        VAL_CLOSE: begin
          state_q <= VAL_RECORD;
          if (old_segment_q) begin
            old_present_q <= length_q != '0;
          end else begin
            gap_valid_q <= 1'b1;
            // largest_q starts at zero, so the result is never negative
            if (length_q == '0) begin
              gap_q <= '1;
            end else if (wrap_gap_q > largest_q) begin
              gap_q <= hg_cycle_ns_t'(wrap_gap_q);
            end else begin
              gap_q <= hg_cycle_ns_t'(largest_q);
            end
          end
        end

        // next segment: the old table of a port, then its new one
        VAL_RECORD: begin
          issued_q   <= '0;
          answered_q <= '0;
          if (last_segment) begin
            state_q <= VAL_STREAMS;
          end else if (old_segment_q) begin
            state_q       <= VAL_SEGMENT;
            old_segment_q <= 1'b0;
            length_q      <= length_i[bank_q][port_q];
          end else begin
            state_q       <= VAL_SEGMENT;
            port_q        <= port_q + 1'b1;
            old_segment_q <= running_q;
            length_q      <= length_i[running_q?!bank_q : bank_q][port_q+1'b1];
          end
        end

        VAL_STREAMS: begin
          if (32'(stream_next_q) == STREAMS && !read1_stream_q && !read2_stream_q
              && !sweep_valid) begin
            state_q <= VAL_FINISH;
          end
        end

        // a write in the last cycle would otherwise fall between the sweep
        // and the validated state
        VAL_FINISH: begin
          state_q <= VAL_IDLE;
          done_q  <= 1'b1;
          if (interrupted_q || written_i[bank_q] || changed_i) begin
            final_q <= '{code: HG_CHECK_INTERRUPTED, port: '0, index: '0};
          end else begin
            final_q <= result_q;
          end
        end

        default: state_q <= VAL_IDLE;
      endcase
    end
  end

  assign init_done_o = state_q != VAL_INIT;
  assign busy_o      = state_q != VAL_IDLE && state_q != VAL_INIT;
  assign done_o      = done_q;
  assign result_o    = final_q;
  assign gap_valid_o = gap_valid_q;
  assign gap_bank_o  = bank_q;
  assign gap_port_o  = port_q;
  assign gap_o       = gap_q;

  `HG_INVARIANT(a_val_entry_room, clk_i, rst_ni, !entry_rsp_valid_i || entry_room)
  `HG_INVARIANT(a_val_write_back_room, clk_i, rst_ni, !wb_push || wb_room)
  `HG_INVARIANT(a_val_credit_bound, clk_i, rst_ni, credits_q <= CREDIT_W'(CREDITS))
  `HG_INVARIANT(a_val_stream_rsp_aligned, clk_i, rst_ni,
                stream_rd_rsp_valid_i == (read2_valid_q || read2_stream_q))
  `HG_INVARIANT(a_val_rsp_expected, clk_i, rst_ni,
                !entry_rsp_valid_i || state_q == VAL_SEGMENT || state_q == VAL_DRAIN)
  `HG_ASSERT(a_val_req_held, clk_i, rst_ni,
             entry_req_valid_o && !entry_req_ready_i |=> entry_req_valid_o && $stable(entry_req_o))
  `HG_ASSERT(a_val_done_idle, clk_i, rst_ni, done_o |-> state_q == VAL_IDLE)

endmodule
