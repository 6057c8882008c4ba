module hg_sync_collect
  import hg_pkg::*;
  import hg_sync_pkg::*;
(
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic                                       enable_i,
    input logic                                       checked_i,
    input hg_sync_master_cfg_t [      HG_MASTERS-1:0] master_cfg_i,
    input logic                [HG_SYNC_WINDOW_W-1:0] window_i,
    // only the low word of continuous time is used for the settle period
    /* verilator lint_off UNUSEDSIGNAL */
    input hg_ns_t                                     continuous_ns_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                       stepped_i,

    input logic          restart_i,
    input logic          close_i,
    input hg_cycle_num_t collection_i,
    input hg_cycle_num_t next_collection_i,

    input logic           record_valid_i,
    input hg_sync_frame_t record_i,

    output logic                              event_valid_o,
    output hg_sync_reason_e                   event_reason_o,
    output logic            [HG_MASTER_W-1:0] event_master_o,
    output logic            [           31:0] event_offset_o,

    output logic                    snapshot_valid_o,
    output logic   [HG_MASTERS-1:0] snapshot_mask_o,
    output hg_ns_t [HG_MASTERS-1:0] snapshot_reading_o
);

  `include "hg_assert.svh"

  localparam int unsigned WORD_W = 32;
  localparam int unsigned SETTLE_NS = 8192;

  typedef logic [WORD_W-1:0] word_t;

  // settle period after a step, on continuous time
  logic  settle_q;
  word_t settle_start_q;
  word_t settle_elapsed;

  assign settle_elapsed = continuous_ns_i[WORD_W-1:0] - settle_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= 1'b0;
    end else if (stepped_i) begin
      settle_q <= 1'b1;
    end else if (settle_elapsed >= word_t'(SETTLE_NS)) begin
      settle_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stepped_i) begin
      settle_start_q <= continuous_ns_i[WORD_W-1:0];
    end
  end

  // stage 1: source checks and the four offset terms reduced to two
  hg_sync_master_cfg_t                   source;
  hg_ns_t                                term_master;
  hg_ns_t                                term_correction;
  hg_ns_t                                term_delay;
  hg_ns_t                                term_ingress;
  hg_ns_t                                partial_sum;
  hg_ns_t                                partial_carry;
  logic                                  valid1_q;
  logic                                  settle1_q;
  logic                                  malformed1_q;
  logic                                  source1_q;
  logic                [HG_MASTER_W-1:0] master1_q;
  hg_cycle_num_t                         int_cycle1_q;
  hg_ns_t                                sum1_q;
  hg_ns_t                                carry1_q;

  assign source          = master_cfg_i[record_i.master];
  assign term_master     = record_i.master_ns;
  assign term_correction = hg_ns_t'({{16{record_i.correction[63]}}, record_i.correction[63:16]});
  assign term_delay      = hg_ns_t'(source.delay);
  assign term_ingress    = ~record_i.ingress_ns;

  // 3:2 compressors in two rows
  always_comb begin
    hg_ns_t first_sum;
    hg_ns_t first_carry;
    first_sum = term_master ^ term_correction ^ term_delay;
    first_carry   = ((term_master & term_correction) | (term_master & term_delay)
                     | (term_correction & term_delay)) << 1;
    partial_sum = first_sum ^ first_carry ^ term_ingress;
    partial_carry = ((first_sum & first_carry) | (first_sum & term_ingress)
                     | (first_carry & term_ingress)) << 1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
    end else begin
      valid1_q <= record_valid_i && enable_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (record_valid_i) begin
      settle1_q <= settle_q || stepped_i || record_i.stepped;
      malformed1_q <= record_i.malformed;
      source1_q    <= source.enable && source.port == record_i.port
                      && source.stream == record_i.stream;
      master1_q <= record_i.master;
      int_cycle1_q <= record_i.int_cycle;
      sum1_q <= partial_sum;
      carry1_q <= partial_carry;
    end
  end

  // stage 2: low word, with the +1 that completes the negation
  logic                            valid2_q;
  logic                            settle2_q;
  logic                            malformed2_q;
  logic                            source2_q;
  logic          [HG_MASTER_W-1:0] master2_q;
  hg_cycle_num_t                   int_cycle2_q;
  word_t                           low2_q;
  logic                            low_carry2_q;
  word_t                           sum_high2_q;
  word_t                           carry_high2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q <= 1'b0;
    end else begin
      valid2_q <= valid1_q && enable_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid1_q) begin
      settle2_q <= settle1_q || stepped_i;
      malformed2_q <= malformed1_q;
      source2_q <= source1_q;
      master2_q <= master1_q;
      int_cycle2_q <= int_cycle1_q;
      {low_carry2_q, low2_q} <= {1'b0, sum1_q[WORD_W-1:0]} + {1'b0, carry1_q[WORD_W-1:0]}
                                + (WORD_W + 1)'(1);
      sum_high2_q <= sum1_q[HG_NS_W-1:WORD_W];
      carry_high2_q <= carry1_q[HG_NS_W-1:WORD_W];
    end
  end

  // stage 3: high word
  logic                            valid3_q;
  logic                            settle3_q;
  logic                            malformed3_q;
  logic                            source3_q;
  logic          [HG_MASTER_W-1:0] master3_q;
  hg_cycle_num_t                   int_cycle3_q;
  hg_ns_t                          offset3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid3_q <= 1'b0;
    end else begin
      valid3_q <= valid2_q && enable_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid2_q) begin
      settle3_q    <= settle2_q || stepped_i;
      malformed3_q <= malformed2_q;
      source3_q    <= source2_q;
      master3_q    <= master2_q;
      int_cycle3_q <= int_cycle2_q;
      offset3_q    <= {sum_high2_q + carry_high2_q + word_t'(low_carry2_q), low2_q};
    end
  end

  // stage 4: window and 32-bit view of the offset
  localparam int unsigned SIGN_AT = HG_SYNC_WINDOW_W;

  logic                               valid4_q;
  logic                               settle4_q;
  logic                               malformed4_q;
  logic                               source4_q;
  logic          [   HG_MASTER_W-1:0] master4_q;
  hg_cycle_num_t                      int_cycle4_q;
  hg_ns_t                             offset4_q;
  logic                               inside4_q;
  word_t                              clipped4_q;
  logic                               high_zero;
  logic                               high_ones;
  logic          [HG_SYNC_WINDOW_W:0] lower_bound;

  assign high_zero = offset3_q[HG_NS_W-1:SIGN_AT] == '0;
  assign high_ones = offset3_q[HG_NS_W-1:SIGN_AT] == '1;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lower_bound <= '0;
    end else begin
      lower_bound <= ((HG_SYNC_WINDOW_W + 1)'(1) << HG_SYNC_WINDOW_W) - {1'b0, window_i};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid4_q <= 1'b0;
    end else begin
      valid4_q <= valid3_q && enable_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid3_q) begin
      settle4_q <= settle3_q || stepped_i;
      malformed4_q <= malformed3_q;
      source4_q <= source3_q;
      master4_q <= master3_q;
      int_cycle4_q <= int_cycle3_q;
      offset4_q <= offset3_q;
      inside4_q    <= (high_zero && offset3_q[SIGN_AT-1:0] <= window_i)
          || (high_ones && {1'b0, offset3_q[SIGN_AT-1:0]} >= lower_bound);
      if (offset3_q[HG_NS_W-1:WORD_W-1] == '0 || offset3_q[HG_NS_W-1:WORD_W-1] == '1) begin
        clipped4_q <= offset3_q[WORD_W-1:0];
      end else begin
        clipped4_q <= offset3_q[HG_NS_W-1] ? {1'b1, {(WORD_W - 1) {1'b0}}}
                                           : {1'b0, {(WORD_W - 1) {1'b1}}};
      end
    end
  end

  // Stage 5 decides against the open collection. A record decided in the
  // cycle of a close goes to the new collection.
  logic            [HG_MASTERS-1:0] mask_q;
  logic            [HG_MASTERS-1:0] write_q;
  hg_ns_t                           write_offset_q;
  hg_ns_t          [HG_MASTERS-1:0] reading_q;
  hg_cycle_num_t                    expected;
  logic                             held;
  hg_sync_reason_e                  reason;
  logic                             accept;

  assign expected = close_i ? next_collection_i : collection_i;
  assign held     = !close_i && !restart_i && (mask_q[master4_q] || write_q[master4_q]);

  always_comb begin
    if (settle4_q || stepped_i) begin
      reason = HG_SYNC_STEP;
    end else if (malformed4_q) begin
      reason = HG_SYNC_MALFORMED;
    end else if (!source4_q) begin
      reason = HG_SYNC_SOURCE;
    end else if (checked_i && int_cycle4_q != expected) begin
      reason = HG_SYNC_CYCLE;
    end else if (checked_i && !inside4_q) begin
      reason = HG_SYNC_WINDOW;
    end else if (held) begin
      reason = HG_SYNC_DUPLICATE;
    end else begin
      reason = HG_SYNC_ACCEPTED;
    end
  end

  assign accept = valid4_q && enable_i && reason == HG_SYNC_ACCEPTED;

  // Write the reading one cycle after its decision, to keep the cycle compare
  // away from the enables of 512 flops. Until then the write counts in the
  // mask and joins a snapshot taken in that cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
    end else begin
      write_q <= '0;
      if (accept) begin
        write_q[master4_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid4_q) begin
      write_offset_q <= offset4_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '0;
    end else if (!enable_i || close_i || restart_i) begin
      mask_q <= '0;
    end else begin
      mask_q <= mask_q | write_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned master = 0; master < HG_MASTERS; master++) begin
      if (write_q[master]) begin
        reading_q[master] <= write_offset_q;
      end
    end
  end

  // snapshot for the average, held until the next close
  logic                    snapshot_valid_q;
  logic   [HG_MASTERS-1:0] snapshot_mask_q;
  hg_ns_t [HG_MASTERS-1:0] snapshot_reading_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snapshot_valid_q <= 1'b0;
      snapshot_mask_q  <= '0;
    end else begin
      snapshot_valid_q <= close_i && enable_i;
      if (close_i) begin
        snapshot_mask_q <= mask_q | write_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (close_i) begin
      for (int unsigned master = 0; master < HG_MASTERS; master++) begin
        snapshot_reading_q[master] <= write_q[master] ? write_offset_q : reading_q[master];
      end
    end
  end

  assign snapshot_valid_o   = snapshot_valid_q;
  assign snapshot_mask_o    = snapshot_mask_q;
  assign snapshot_reading_o = snapshot_reading_q;

  // events for the counters
  logic                              event_valid_q;
  hg_sync_reason_e                   event_reason_q;
  logic            [HG_MASTER_W-1:0] event_master_q;
  word_t                             event_offset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_q <= 1'b0;
    end else begin
      event_valid_q <= valid4_q && enable_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid4_q) begin
      event_reason_q <= reason;
      event_master_q <= master4_q;
      event_offset_q <= clipped4_q;
    end
  end

  assign event_valid_o  = event_valid_q;
  assign event_reason_o = event_reason_q;
  assign event_master_o = event_master_q;
  assign event_offset_o = event_offset_q;

  `HG_ASSERT(a_one_reading_per_master, clk_i, rst_ni,
             accept && !close_i && !restart_i |-> !mask_q[master4_q] && !write_q[master4_q])
  `HG_INVARIANT(a_write_not_held, clk_i, rst_ni, (mask_q & write_q) == '0)
  `HG_INVARIANT(a_one_write, clk_i, rst_ni, $onehot0(write_q))
  `HG_ASSERT(a_snapshot_after_close, clk_i, rst_ni, snapshot_valid_o |-> $past(close_i))

endmodule
