module hg_sync_average
  import hg_pkg::*;
  import hg_sync_pkg::*;
(
    input logic clk_i,
    // disable iff in the assertions samples the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic                          start_i,
    input logic   [      HG_MASTERS-1:0] mask_i,
    input hg_ns_t [      HG_MASTERS-1:0] reading_i,
    input logic   [HG_SYNC_CYCLES_W-1:0] min_masters_i,

    output logic          done_o,
    output logic   [ 3:0] count_o,
    output logic          usable_o,
    output logic          short_o,
    output logic          spread_o,
    output hg_ns_t        step_ns_o,
    output logic   [31:0] offset8_o
);

  `include "hg_assert.svh"

  localparam int unsigned WORD_W = 32;
  localparam int unsigned INDEX_W = $clog2(HG_MASTERS);
  localparam int unsigned SPREAD_W = 22;
  localparam int unsigned SUM_W = 25;
  localparam int unsigned RECIPROCAL_W = 17;
  localparam int unsigned LOW_W = 12;
  localparam int unsigned MEAN_W = 34;
  localparam int unsigned FRAC_W = 8;
  localparam int unsigned WALK_STEPS = HG_MASTERS + 3;

  typedef logic [WORD_W-1:0] word_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [MEAN_W-1:0] mean_t;
  typedef logic [RECIPROCAL_W-1:0] reciprocal_t;

  typedef enum logic [3:0] {
    AVERAGE_IDLE,
    AVERAGE_EXTREMES,
    AVERAGE_KEEP,
    AVERAGE_REFERENCE,
    AVERAGE_DIFFERENCES,
    AVERAGE_MULTIPLY,
    AVERAGE_MEAN,
    AVERAGE_ROUND,
    AVERAGE_OFFSET_LOW,
    AVERAGE_OFFSET_HIGH,
    AVERAGE_DONE
  } average_state_e;

  // round(2^16 / k)
  function automatic reciprocal_t reciprocal(logic [3:0] kept);
    case (kept)
      4'd1: return reciprocal_t'(65536);
      4'd2: return reciprocal_t'(32768);
      4'd3: return reciprocal_t'(21845);
      4'd4: return reciprocal_t'(16384);
      4'd5: return reciprocal_t'(13107);
      4'd6: return reciprocal_t'(10923);
      default: return '0;
    endcase
  endfunction

  function automatic logic [3:0] population(logic [HG_MASTERS-1:0] bits);
    logic [3:0] total;
    total = '0;
    for (int master = 0; master < HG_MASTERS; master++) begin
      total = total + 4'(bits[master]);
    end
    return total;
  endfunction

  // signed 64-bit a < b from two 32-bit compares
  function automatic logic less(hg_ns_t a, hg_ns_t b);
    logic high_less;
    logic high_equal;
    high_less  = $signed(a[HG_NS_W-1:WORD_W]) < $signed(b[HG_NS_W-1:WORD_W]);
    high_equal = a[HG_NS_W-1:WORD_W] == b[HG_NS_W-1:WORD_W];
    return high_less || (high_equal && a[WORD_W-1:0] < b[WORD_W-1:0]);
  endfunction

  average_state_e                  state_q;
  logic           [           3:0] walk_q;
  logic           [           3:0] count_q;
  logic           [HG_MASTERS-1:0] mask_q;
  logic           [HG_MASTERS-1:0] kept_q;
  logic           [           3:0] kept_count_q;

  // walk: one reading per cycle is selected and registered
  logic                            select_valid_q;
  logic           [   INDEX_W-1:0] select_index_q;
  hg_ns_t                          select_q;
  logic                            select_kept_q;

  always_ff @(posedge clk_i) begin
    if (32'(walk_q) < HG_MASTERS) begin
      select_index_q <= INDEX_W'(walk_q);
      select_q       <= reading_i[walk_q[INDEX_W-1:0]];
      select_kept_q  <= kept_q[walk_q[INDEX_W-1:0]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_valid_q <= 1'b0;
    end else begin
      select_valid_q <= (state_q == AVERAGE_EXTREMES || state_q == AVERAGE_DIFFERENCES)
                        && 32'(walk_q) < HG_MASTERS;
    end
  end

  // lowest (first of equals) and highest (last of equals)
  logic                 found_q;
  logic   [INDEX_W-1:0] lowest_q;
  logic   [INDEX_W-1:0] highest_q;
  hg_ns_t               lowest_value_q;
  hg_ns_t               highest_value_q;

  always_ff @(posedge clk_i) begin
    if (state_q == AVERAGE_IDLE) begin
      found_q <= 1'b0;
    end else if (state_q == AVERAGE_EXTREMES && select_valid_q && mask_q[select_index_q]) begin
      found_q <= 1'b1;
      if (!found_q || less(select_q, lowest_value_q)) begin
        lowest_q       <= select_index_q;
        lowest_value_q <= select_q;
      end
      if (!found_q || !less(select_q, highest_value_q)) begin
        highest_q       <= select_index_q;
        highest_value_q <= select_q;
      end
    end
  end

  // reference: the kept reading with the lowest identifier
  hg_ns_t               reference_q;
  logic   [INDEX_W-1:0] reference_index;

  always_comb begin
    reference_index = '0;
    for (int master = HG_MASTERS - 1; master >= 0; master--) begin
      if (kept_q[master]) begin
        reference_index = INDEX_W'(master);
      end
    end
  end

  // differences: low word, then high word and range, then the sum
  logic                 low_valid_q;
  logic                 low_kept_q;
  word_t                low_q;
  logic                 low_borrow_q;
  word_t                low_high_q;
  logic                 range_valid_q;
  logic                 range_kept_q;
  logic                 range_inside_q;
  logic  [SPREAD_W-1:0] range_value_q;
  word_t                reference_above_q;
  word_t                reference_below_q;
  logic                 high_zero;
  logic                 high_ones;
  sum_t                 sum_q;
  logic                 spread_q;
  logic  [    WORD_W:0] low_difference;

  assign low_difference = {1'b0, select_q[WORD_W-1:0]} - {1'b0, reference_q[WORD_W-1:0]};

  // The high word of a difference is only checked for 0 or -1, which are
  // equalities against the reference high word plus or minus one.
  always_ff @(posedge clk_i) begin
    reference_above_q <= reference_q[HG_NS_W-1:WORD_W] + 1'b1;
    reference_below_q <= reference_q[HG_NS_W-1:WORD_W] - 1'b1;
  end

  assign high_zero = low_borrow_q ? low_high_q == reference_above_q
                                  : low_high_q == reference_q[HG_NS_W-1:WORD_W];
  assign high_ones = low_borrow_q ? low_high_q == reference_q[HG_NS_W-1:WORD_W]
                                  : low_high_q == reference_below_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_valid_q   <= 1'b0;
      range_valid_q <= 1'b0;
    end else begin
      low_valid_q   <= state_q == AVERAGE_DIFFERENCES && select_valid_q;
      range_valid_q <= low_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    low_kept_q <= select_kept_q;
    low_q <= low_difference[WORD_W-1:0];
    low_borrow_q <= low_difference[WORD_W];
    low_high_q <= select_q[HG_NS_W-1:WORD_W];
    range_kept_q <= low_kept_q;
    range_value_q <= low_q[SPREAD_W-1:0];
    range_inside_q <= (high_zero && low_q[WORD_W-1:SPREAD_W-1] == '0)
        || (high_ones && low_q[WORD_W-1:SPREAD_W-1] == '1);
    if (state_q == AVERAGE_REFERENCE) begin
      sum_q    <= '0;
      spread_q <= 1'b0;
    end else if (range_valid_q && range_kept_q) begin
      sum_q    <= sum_q + sum_t'($signed(range_value_q));
      spread_q <= spread_q || !range_inside_q;
    end
  end

  // mean: S x R[k] / 2^8 from two partial products
  reciprocal_t                              factor_q;
  // the bits below 1/256 ns of the low product fall away
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [    LOW_W+RECIPROCAL_W-1:0] product_low_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [SUM_W-LOW_W+RECIPROCAL_W:0] product_high_q;
  mean_t                                    mean_q;
  mean_t                                    rounded_q;

  always_ff @(posedge clk_i) begin
    if (state_q == AVERAGE_DIFFERENCES) begin
      factor_q <= reciprocal(kept_count_q);
    end
    if (state_q == AVERAGE_MULTIPLY) begin
      product_low_q  <= sum_q[LOW_W-1:0] * factor_q;
      product_high_q <= $signed(sum_q[SUM_W-1:LOW_W]) * $signed({1'b0, factor_q});
    end
    if (state_q == AVERAGE_MEAN) begin
      mean_q <= (mean_t'(product_high_q) <<< (LOW_W - FRAC_W))
                + mean_t'(product_low_q[LOW_W+RECIPROCAL_W-1:FRAC_W]);
    end
    if (state_q == AVERAGE_ROUND) begin
      rounded_q <= mean_q + mean_t'(1 << (FRAC_W - 1));
    end
  end

  // offset and step, each as two 32-bit halves
  hg_ns_t            mean_whole;
  hg_ns_t            rounded_whole;
  word_t             offset_low_q;
  logic              offset_carry_q;
  word_t             step_low_q;
  logic              step_carry_q;
  hg_ns_t            offset_q;
  hg_ns_t            step_q;
  logic   [WORD_W:0] offset_low_sum;
  logic   [WORD_W:0] step_low_sum;

  assign mean_whole = {{(HG_NS_W - MEAN_W + FRAC_W) {mean_q[MEAN_W-1]}}, mean_q[MEAN_W-1:FRAC_W]};
  assign rounded_whole = {
    {(HG_NS_W - MEAN_W + FRAC_W) {rounded_q[MEAN_W-1]}}, rounded_q[MEAN_W-1:FRAC_W]
  };
  assign offset_low_sum = {1'b0, reference_q[WORD_W-1:0]} + {1'b0, mean_whole[WORD_W-1:0]};
  assign step_low_sum = {1'b0, reference_q[WORD_W-1:0]} + {1'b0, rounded_whole[WORD_W-1:0]};

  always_ff @(posedge clk_i) begin
    if (state_q == AVERAGE_OFFSET_LOW) begin
      {offset_carry_q, offset_low_q} <= offset_low_sum;
      {step_carry_q, step_low_q}     <= step_low_sum;
    end
    if (state_q == AVERAGE_OFFSET_HIGH) begin
      offset_q <= {
        reference_q[HG_NS_W-1:WORD_W] + mean_whole[HG_NS_W-1:WORD_W] + word_t'(offset_carry_q),
        offset_low_q
      };
      step_q <= {
        reference_q[HG_NS_W-1:WORD_W] + rounded_whole[HG_NS_W-1:WORD_W] + word_t'(step_carry_q),
        step_low_q
      };
    end
  end

  // sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= AVERAGE_IDLE;
      walk_q       <= '0;
      count_q      <= '0;
      mask_q       <= '0;
      kept_q       <= '0;
      kept_count_q <= '0;
    end else begin
      case (state_q)
        AVERAGE_IDLE: begin
          if (start_i) begin
            state_q <= AVERAGE_EXTREMES;
            walk_q  <= '0;
            mask_q  <= mask_i;
            count_q <= population(mask_i);
          end
        end
        AVERAGE_EXTREMES: begin
          walk_q <= walk_q + 1'b1;
          if (32'(walk_q) == HG_MASTERS) begin
            state_q <= AVERAGE_KEEP;
          end
        end
        AVERAGE_KEEP: begin
          kept_q <= mask_q;
          if (count_q >= 4'd4) begin
            kept_q <= mask_q & ~(HG_MASTERS'(1) << lowest_q) & ~(HG_MASTERS'(1) << highest_q);
          end
          state_q <= AVERAGE_REFERENCE;
        end
        AVERAGE_REFERENCE: begin
          kept_count_q <= population(kept_q);
          walk_q       <= '0;
          state_q      <= AVERAGE_DIFFERENCES;
        end
        AVERAGE_DIFFERENCES: begin
          walk_q <= walk_q + 1'b1;
          if (32'(walk_q) == WALK_STEPS) begin
            state_q <= AVERAGE_MULTIPLY;
          end
        end
        AVERAGE_MULTIPLY:    state_q <= AVERAGE_MEAN;
        AVERAGE_MEAN:        state_q <= AVERAGE_ROUND;
        AVERAGE_ROUND:       state_q <= AVERAGE_OFFSET_LOW;
        AVERAGE_OFFSET_LOW:  state_q <= AVERAGE_OFFSET_HIGH;
        AVERAGE_OFFSET_HIGH: state_q <= AVERAGE_DONE;
        default:             state_q <= AVERAGE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == AVERAGE_REFERENCE) begin
      reference_q <= reading_i[reference_index];
    end
  end

  // results
  logic [3:0] minimum;
  logic       fits;

  assign minimum = (min_masters_i == '0) ? 4'd1 : 4'(min_masters_i);
  assign fits     = offset_q[HG_NS_W-1:WORD_W-FRAC_W-1] == '0
                    || offset_q[HG_NS_W-1:WORD_W-FRAC_W-1] == '1;

  assign done_o = state_q == AVERAGE_DONE;
  assign count_o = count_q;
  assign short_o = count_q < minimum;
  assign spread_o = !short_o && spread_q;
  assign usable_o = !short_o && !spread_q;
  assign step_ns_o = step_q;

  always_comb begin
    if (fits) begin
      offset8_o = {offset_q[WORD_W-FRAC_W-1:0], mean_q[FRAC_W-1:0]};
    end else if (offset_q[HG_NS_W-1]) begin
      offset8_o = {1'b1, {(WORD_W - 1) {1'b0}}};
    end else begin
      offset8_o = {1'b0, {(WORD_W - 1) {1'b1}}};
    end
  end

  `HG_ASSERT(a_start_when_idle, clk_i, rst_ni, start_i |-> state_q == AVERAGE_IDLE)
  `HG_ASSERT(a_snapshot_stable, clk_i, rst_ni, state_q != AVERAGE_IDLE && !start_i |-> $stable
                                               (reading_i))
  `HG_ASSERT(a_factor_of_kept, clk_i, rst_ni,
            state_q == AVERAGE_MULTIPLY |-> factor_q == reciprocal(population(kept_q)))
  `HG_INVARIANT(a_two_dropped, clk_i, rst_ni,
                state_q != AVERAGE_DIFFERENCES || count_q < 4'd4 || lowest_q != highest_q)

endmodule
