module hg_rc_policer_tb;
  import hg_pkg::*;

  parameter int unsigned STREAMS = 4;

  localparam int unsigned PHASE_CYCLES = 400_000;
  localparam int unsigned CANDIDATES_MAX = 16;
  localparam longint HAZARDS_MIN = 20;

  // Time runs far faster here than at the core clock, so the bench requires
  // a stream to be idle only 2^29 ns after its next has passed. That still
  // lies well short of the 2^31 ns wrap of the signed compare.
  localparam logic [31:0] IDLE_REQUIRED_NS = 32'h2000_0000;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // device under test
  logic              init_done;
  logic       [31:0] now;
  logic              sweep_urgent;
  logic              read_valid;
  hg_stream_t        read_stream;
  logic       [31:0] read_arrival;
  logic       [31:0] read_jitter;
  logic       [31:0] read_interval;
  logic              check;
  logic              conform;
  logic              update;

  hg_rc_policer #(
      .STREAMS(STREAMS)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .init_done_o    (init_done),
      .now_i          (now),
      .sweep_urgent_o (sweep_urgent),
      .read_valid_i   (read_valid),
      .read_stream_i  (read_stream),
      .read_arrival_i (read_arrival),
      .read_jitter_i  (read_jitter),
      .read_interval_i(read_interval),
      .check_i        (check),
      .conform_o      (conform),
      .update_i       (update)
  );

  typedef struct packed {
    int unsigned stream;
    bit          rc;
    logic [31:0] arrival;
    logic [31:0] jitter;
    logic [31:0] interval;
  } frame_t;

  typedef struct packed {
    logic        idle;
    logic [31:0] next;
  } state_t;

  // stimulus
  int unsigned density;
  bit          fast;
  bit          offer;
  bit          offer_leave;
  frame_t      offered;

  function automatic frame_t random_frame(logic [31:0] time_now);
    frame_t frame;
    frame.stream   = $urandom_range(STREAMS - 1);
    frame.rc       = $urandom_range(9) != 0;
    frame.arrival  = time_now - $urandom_range(1000);
    frame.jitter   = ($urandom_range(3) == 0) ? 0 : $urandom_range(1 << 20);
    frame.interval = $urandom_range(1 << ($urandom_range(24, 10)));
    return frame;
  endfunction

  always @(negedge clk) begin
    if ($urandom_range(999) == 0) density = $urandom_range(100);
    offer       <= $urandom_range(99) < density;
    offer_leave <= $urandom_range(99) < 100 - density / 3;
    if (fast) begin
      now <= now + 32'($urandom_range(1 << 21));
    end else begin
      now <= now + (($urandom_range(7) == 0) ? 32'(1 << 18) : 32'($urandom_range(70_000)));
    end
    offered <= random_frame(now);
  end

  // frame handover as in hg_policer
  bit     land_valid;
  bit     check_valid;
  frame_t land_frame;
  frame_t check_frame;
  logic   leave;

  always_comb begin
    leave      = check_valid && !sweep_urgent && offer_leave;
    update     = leave && check_frame.rc && conform;
    check      = land_valid && (!check_valid || leave);
    read_valid = init_done && offer && (!land_valid || check) && !sweep_urgent;
  end

  assign read_stream   = hg_stream_t'(offered.stream);
  assign read_arrival  = offered.arrival;
  assign read_jitter   = offered.jitter;
  assign read_interval = offered.interval;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_valid  <= 1'b0;
      check_valid <= 1'b0;
    end else begin
      if (check) begin
        check_frame <= land_frame;
        check_valid <= 1'b1;
      end else if (leave) begin
        check_valid <= 1'b0;
      end
      if (read_valid) begin
        land_frame <= offered;
        land_valid <= 1'b1;
      end else if (check) begin
        land_valid <= 1'b0;
      end
    end
  end

  // virtual scheduling
  function automatic bit conforms(state_t state, frame_t frame);
    return state.idle || ($signed(frame.arrival + frame.jitter - state.next) >= 0);
  endfunction

  function automatic state_t updated(state_t state, frame_t frame);
    state_t result;
    result.idle = 1'b0;
    if (state.idle || ($signed(frame.arrival - state.next) >= 0)) begin
      result.next = frame.arrival + frame.interval;
    end else begin
      result.next = state.next + frame.interval;
    end
    return result;
  endfunction

  // The specification lets a stream become idle at any time after its next
  // has passed, so the model keeps every state the stream may be in and
  // drops those whose verdict differs from the device.
  state_t candidates[STREAMS][$];

  function automatic void add_candidate(ref state_t states[$], input state_t state);
    if (state.idle) state.next = '0;
    foreach (states[i]) begin
      if (states[i] == state) return;
    end
    states.push_back(state);
  endfunction

  // results
  int unsigned passed;
  int unsigned failed;
  longint      errors;
  longint      checks;
  longint      conformed;
  longint      policed;
  longint      updates;
  longint      ambiguous;
  int unsigned candidates_most;

  // hazards met
  longint      read_decided;
  longint      read_in_flight;
  longint      handover;
  longint      sweep_in_flight;
  longint      sweep_withheld;
  longint      sweep_idle_writes;
  bit          updated_valid_q;
  int unsigned updated_stream_q;

  function automatic void error(string what);
    errors++;
    if (errors <= 20) $display("[%0t] %s", $time, what);
  endfunction

  always @(posedge clk) begin
    if (rst_n && init_done) begin
      // sweep to idle
      for (int s = 0; s < STREAMS; s++) begin
        state_t kept          [$];
        bit     idle_possible;
        kept.delete();
        idle_possible = 1'b0;
        foreach (candidates[s][i]) begin
          logic [31:0] age;
          age = now - candidates[s][i].next;
          if (candidates[s][i].idle) begin
            idle_possible = 1'b1;
          end else if ($signed(age) > 0) begin
            idle_possible = 1'b1;
            if (age <= IDLE_REQUIRED_NS) add_candidate(kept, candidates[s][i]);
          end else begin
            add_candidate(kept, candidates[s][i]);
          end
        end
        if (idle_possible) add_candidate(kept, '{idle: 1'b1, next: '0});
        candidates[s] = kept;
      end

      // verdict of the checked frame
      if (check_valid) begin
        int unsigned stream;
        state_t      kept    [$];
        state_t      state;
        bit          verdict;
        bit          first;
        bit          differ;
        kept.delete();
        stream = check_frame.stream;
        first  = conforms(candidates[stream][0], check_frame);
        differ = 1'b0;
        foreach (candidates[stream][i]) begin
          state   = candidates[stream][i];
          verdict = conforms(state, check_frame);
          if (verdict != first) differ = 1'b1;
          if (verdict == conform) add_candidate(kept, update ? updated(state, check_frame) : state);
        end

        if (kept.size() == 0) begin
          state = candidates[stream][0];
          error($sformatf(
                "stream %0d arrival %0d jitter %0d: conform %0d, model %0d (idle %0d next %0d)",
                stream,
                check_frame.arrival,
                check_frame.jitter,
                conform,
                first,
                state.idle,
                state.next
                ));
          foreach (candidates[stream][i]) begin
            state = candidates[stream][i];
            add_candidate(kept, update ? updated(state, check_frame) : state);
          end
        end
        candidates[stream] = kept;

        checks++;
        if (differ) ambiguous++;
        if (conform) conformed++;
        else policed++;
        if (update) updates++;
        if (kept.size() > candidates_most) candidates_most = kept.size();
      end

      // hazards
      if (read_valid && update && (int'(read_stream) == check_frame.stream)) read_decided++;
      if (read_valid && updated_valid_q && (int'(read_stream) == updated_stream_q))
        read_in_flight++;
      if (check && update && (land_frame.stream == check_frame.stream)) handover++;
      if (dut.sweep_read && dut.write_valid_q && (dut.write_address_q == dut.sweep_stream_q)) begin
        sweep_in_flight++;
      end
      if ((dut.sweep_state_q.name() == "SWEEP_CHECK") && dut.stale && dut.sweep_dirty_q)
        sweep_withheld++;
      if (dut.sweep_write) sweep_idle_writes++;
      updated_valid_q  = update;
      updated_stream_q = check_frame.stream;
    end
  end

  task automatic end_check(string name, bit pass, string detail);
    if (pass) begin
      passed++;
      $display("PASS %s: %s", name, detail);
    end else begin
      failed++;
      $display("FAIL %s: %s", name, detail);
    end
  endtask

  task automatic run_phase(string name, bit fast_time);
    longint errors_before;
    longint checks_before;
    longint conformed_before;
    longint policed_before;
    longint updates_before;
    longint ambiguous_before;

    rst_n = 1'b0;
    fast  = fast_time;
    for (int s = 0; s < STREAMS; s++) begin
      candidates[s].delete();
      candidates[s].push_back('{idle: 1'b1, next: '0});
    end
    updated_valid_q = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;

    errors_before    = errors;
    checks_before    = checks;
    conformed_before = conformed;
    policed_before   = policed;
    updates_before   = updates;
    ambiguous_before = ambiguous;
    repeat (PHASE_CYCLES) @(posedge clk);

    end_check(name,
              (errors == errors_before) && (candidates_most <= CANDIDATES_MAX)
              && (checks - checks_before > PHASE_CYCLES / 4),
              $sformatf(
              "%0d checks, %0d conform, %0d policed, %0d updates, %0d ambiguous, %0d mismatches",
              checks - checks_before,
              conformed - conformed_before,
              policed - policed_before,
              updates - updates_before,
              ambiguous - ambiguous_before,
              errors - errors_before
              ));
  endtask

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    passed            = 0;
    failed            = 0;
    errors            = 0;
    checks            = 0;
    conformed         = 0;
    policed           = 0;
    updates           = 0;
    ambiguous         = 0;
    candidates_most   = 0;
    read_decided      = 0;
    read_in_flight    = 0;
    handover          = 0;
    sweep_in_flight   = 0;
    sweep_withheld    = 0;
    sweep_idle_writes = 0;
    density           = 60;
    now               = $urandom;

    run_phase("paced", 1'b0);
    run_phase("stale", 1'b1);

    end_check("hazards",
              (read_decided >= HAZARDS_MIN) && (read_in_flight >= HAZARDS_MIN)
              && (handover >= HAZARDS_MIN) && (sweep_in_flight >= HAZARDS_MIN)
              && (sweep_withheld >= HAZARDS_MIN),
              $sformatf(
              {
                "%0d reads of a decided write, %0d of one in flight, %0d handovers, ",
                "%0d sweep reads of one in flight, %0d sweep writes withheld, ",
                "%0d sweep writes, %0d states at most"
              },
              read_decided,
              read_in_flight,
              handover,
              sweep_in_flight,
              sweep_withheld,
              sweep_idle_writes,
              candidates_most
              ));

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "rc policer stress test failed");
    $finish;
  end

endmodule
