module pcp_rwave_filter
  import pcp_pkg::*;
  import pcp_rwave_pkg::*;
  import pcp_rwave_coef_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_restart,
    input  ecg_sample_t                      i_sample,
    input  logic                             i_sample_valid,
    input  logic          [ECG_SAMPLE_W-1:0] i_leadoff_level,
    output ecg_filtered_t                    o_filtered,
    output logic                             o_filtered_valid
);

  localparam int AA_FOLDS = (AA_TAPS + 1) / 2;
  localparam int BP_FOLDS = (BP_TAPS + 1) / 2;
  localparam int TAP_W = $clog2(BP_FOLDS);
  localparam int PHASE_W = $clog2(DECIMATE);
  localparam int PAIR_W = VALUE_W + 1;
  localparam int COEF_LOW_W = COEF_W / 2;
  localparam int COEF_HIGH_W = COEF_W - COEF_LOW_W;
  localparam int PART_W = PAIR_W + COEF_HIGH_W;
  localparam int DATA_LOW_W = PAIR_W / 2;
  localparam int DATA_HIGH_W = PAIR_W - DATA_LOW_W;
  localparam int QUARTER_W = DATA_HIGH_W + COEF_HIGH_W;
  localparam int HALF_W = MAC_W / 2;
  localparam int PAIR_LOW_W = HUM_PAIR_W / 2;
  localparam int PAIR_HIGH_W = HUM_PAIR_W - PAIR_LOW_W;
  localparam logic signed [VALUE_W:0] RAIL_HIGH = (VALUE_W + 1)'(2 ** (VALUE_W - 1) - 1);
  localparam logic signed [VALUE_W:0] RAIL_LOW = -(VALUE_W + 1)'(2 ** (VALUE_W - 1));
  localparam logic [HALF_W-1:0] ROUND_HALF = HALF_W'(1) << (COEF_FRAC - 1);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_RANK,
    ST_MEDIAN,
    ST_AA,
    ST_AA_DONE,
    ST_HUM,
    ST_HUM_DELTA,
    ST_PAIR,
    ST_BP,
    ST_BP_DONE
  } state_t;

  state_t state_r, state_nxt;
  ecg_sample_t sample_r;
  logic [PHASE_W-1:0] phase_r;
  value_t raw_line_r[MEDIAN_TAPS];
  value_t aa_line_r[AA_TAPS];
  value_t bp_line_r[BP_TAPS];
  value_t hum50_line_r[HUM_50_TAPS];
  logic signed [HUM_SUM_W-1:0] hum60_line_r[HUM_60_TAPS];
  logic signed [HUM_SUM_W-1:0] hum_sum_r;
  logic signed [HUM_PAIR_W-1:0] hum_pair_r;
  logic [PAIR_LOW_W-1:0] pair_low_r;
  logic pair_carry_r;
  logic [PAIR_HIGH_W-1:0] delta_high_r;
  full_t full_r;
  value_t aa_out_r;
  value_t band_r;
  logic band_valid_r;
  logic out_valid_r;
  value_t median;
  value_t held_r;
  logic signed [VALUE_W:0] sample_value, level;
  logic rail;
  logic [MEDIAN_TAPS-1:0] is_median, is_median_r;

  // mac pipeline: folded operand, four quarter products, two partial products,
  // product in halves, split sum
  logic [TAP_W-1:0] tap_r;
  logic issue_r;
  logic last_issue;
  logic tap_valid_r, tap_last_r;
  value_t tap_near_r, tap_far_r;
  logic signed [COEF_W-1:0] tap_coef_r;
  logic op_valid_r, op_last_r;
  logic signed [PAIR_W-1:0] op_data_r;
  logic signed [COEF_LOW_W-1:0] op_low_r;
  logic signed [COEF_HIGH_W-1:0] op_high_r;
  logic quarter_valid_r, quarter_last_r;
  logic signed [QUARTER_W-1:0] quarter_r[2][2];
  logic signed [DATA_HIGH_W-1:0] data_low, data_high;
  logic part_valid_r, part_last_r;
  logic signed [PART_W-1:0] part_low_r, part_high_r;
  logic join_valid_r, join_last_r;
  logic [HALF_W-1:0] join_low_r;
  logic join_carry_r;
  logic signed [PRODUCT_W-HALF_W-1:0] join_part_low_r, join_part_high_r;
  logic [HALF_W:0] join_low;
  logic prod_valid_r, prod_last_r;
  logic signed [PRODUCT_W-1:0] prod_r;
  logic low_valid_r, low_last_r;
  logic [HALF_W-1:0] acc_low_r;
  logic signed [HALF_W-1:0] acc_high_r;
  logic signed [HALF_W-1:0] high_part_r;
  logic carry_r;
  logic acc_done_r;
  logic [HALF_W:0] low_sum;
  logic signed [MAC_W-1:0] acc;
  value_t mac_result;
  value_t tap_near, tap_far;
  logic signed [COEF_W-1:0] tap_coef;

  logic signed [HUM_SUM_W-1:0] hum_sum_nxt;
  logic signed [HUM_SUM_W:0] hum_delta;
  logic signed [HUM_PAIR_W-1:0] hum_delta_wide;
  logic [PAIR_LOW_W:0] pair_low;
  logic signed [HUM_PAIR_W-1:0] hum_pair_nxt;

  // the rounding half is loaded into the sum at the start of a pass
  function automatic value_t saturate_mac(logic signed [MAC_W-1:0] sum);
    logic signed [MAC_W-1:0] scaled;
    scaled = sum >>> COEF_FRAC;
    if (scaled > MAC_W'(2 ** (VALUE_W - 1) - 1)) return value_t'(2 ** (VALUE_W - 1) - 1);
    if (scaled < -MAC_W'(2 ** (VALUE_W - 1))) return value_t'(-(2 ** (VALUE_W - 1)));
    return value_t'(scaled);
  endfunction

  // A sample at a rail enters the filters as the last sample off the rails. The rail is
  // hundreds of times the R-wave, and would otherwise swamp the beat before a lead-off.
  assign sample_value = (VALUE_W + 1)'(i_sample.value);
  assign level = signed'((VALUE_W + 1)'(i_leadoff_level));
  assign rail = (sample_value >= RAIL_HIGH - level) || (sample_value <= RAIL_LOW + level);

  // median of nine: the entry with four smaller, ranked in one clock and taken in the next
  always_comb begin
    for (int i = 0; i < MEDIAN_TAPS; i++) begin
      int below;
      below = 0;
      for (int k = 0; k < MEDIAN_TAPS; k++) begin
        if (k != i) begin
          if ((raw_line_r[k] < raw_line_r[i]) || ((raw_line_r[k] == raw_line_r[i]) && (k < i))) begin
            below++;
          end
        end
      end
      is_median[i] = (below == (MEDIAN_TAPS - 1) / 2);
    end
  end

  always_comb begin
    median = raw_line_r[0];
    for (int i = 0; i < MEDIAN_TAPS; i++) begin
      if (is_median_r[i]) median = raw_line_r[i];
    end
  end

  // taps k and TAPS-1-k share a coefficient, so each step takes their sum; the loops
  // keep every read inside the arrays
  always_comb begin
    tap_near = '0;
    tap_far  = '0;
    tap_coef = '0;
    if (state_r == ST_BP) begin
      for (int i = 0; i < BP_FOLDS; i++) begin
        if (tap_r == TAP_W'(i)) begin
          tap_near = bp_line_r[i];
          tap_far  = (i == BP_TAPS - 1 - i) ? '0 : bp_line_r[BP_TAPS-1-i];
          tap_coef = BP_COEF[i];
        end
      end
    end else begin
      for (int i = 0; i < AA_FOLDS; i++) begin
        if (tap_r == TAP_W'(i)) begin
          tap_near = aa_line_r[i];
          tap_far  = (i == AA_TAPS - 1 - i) ? '0 : aa_line_r[AA_TAPS-1-i];
          tap_coef = AA_COEF[i];
        end
      end
    end
  end

  // sequence
  assign last_issue = (state_r == ST_AA) ? (tap_r == TAP_W'(AA_FOLDS - 1)) :
      (tap_r == TAP_W'(BP_FOLDS - 1));

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE:      if (i_sample_valid) state_nxt = ST_RANK;
      ST_RANK:      state_nxt = ST_MEDIAN;
      ST_MEDIAN:    state_nxt = ST_AA;
      ST_AA:        if (acc_done_r) state_nxt = ST_AA_DONE;
      ST_AA_DONE:   state_nxt = ST_HUM;
      ST_HUM:       state_nxt = ST_HUM_DELTA;
      ST_HUM_DELTA: state_nxt = ST_PAIR;
      ST_PAIR:      state_nxt = (phase_r == PHASE_W'(DECIMATE - 1)) ? ST_BP : ST_IDLE;
      ST_BP:        if (acc_done_r) state_nxt = ST_BP_DONE;
      ST_BP_DONE:   state_nxt = ST_IDLE;
      default:      state_nxt = ST_IDLE;
    endcase
  end

  assign data_low = DATA_HIGH_W'(signed'({1'b0, op_data_r[DATA_LOW_W-1:0]}));
  assign data_high = signed'(op_data_r[PAIR_W-1:DATA_LOW_W]);
  assign join_low = {1'b0, part_low_r[HALF_W-1:0]} +
      {1'b0, part_high_r[HALF_W-COEF_LOW_W-1:0], COEF_LOW_W'(0)};
  assign low_sum = acc_low_r + prod_r[HALF_W-1:0];
  assign acc = {acc_high_r, acc_low_r};
  assign mac_result = saturate_mac(acc);
  assign hum_sum_nxt = hum_sum_r + HUM_SUM_W'(aa_out_r) - HUM_SUM_W'(hum50_line_r[HUM_50_TAPS-1]);

  // The pair sum is made in halves, the low half with the delta and its carry
  // taken by the high half a clock later. The whole 35-bit sum had the least
  // margin of the filter inside pcp_top.
  assign hum_delta = (HUM_SUM_W + 1)'(hum_sum_r) - (HUM_SUM_W + 1)'(hum60_line_r[HUM_60_TAPS-1]);
  assign hum_delta_wide = HUM_PAIR_W'(hum_delta);
  assign pair_low = {1'b0, hum_pair_r[PAIR_LOW_W-1:0]} + {1'b0, hum_delta_wide[PAIR_LOW_W-1:0]};
  assign hum_pair_nxt = {
    hum_pair_r[HUM_PAIR_W-1:PAIR_LOW_W] + delta_high_r + PAIR_HIGH_W'(pair_carry_r), pair_low_r
  };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      state_r         <= ST_IDLE;
      is_median_r     <= '0;
      sample_r        <= '0;
      phase_r         <= '0;
      hum_sum_r       <= '0;
      hum_pair_r      <= '0;
      pair_low_r      <= '0;
      pair_carry_r    <= 1'b0;
      delta_high_r    <= '0;
      full_r          <= '0;
      aa_out_r        <= '0;
      band_r          <= '0;
      band_valid_r    <= 1'b0;
      out_valid_r     <= 1'b0;
      tap_r           <= '0;
      issue_r         <= 1'b0;
      tap_valid_r     <= 1'b0;
      tap_last_r      <= 1'b0;
      tap_near_r      <= '0;
      tap_far_r       <= '0;
      tap_coef_r      <= '0;
      op_valid_r      <= 1'b0;
      op_last_r       <= 1'b0;
      op_data_r       <= '0;
      op_low_r        <= '0;
      op_high_r       <= '0;
      quarter_valid_r <= 1'b0;
      quarter_last_r  <= 1'b0;
      for (int i = 0; i < 2; i++) for (int k = 0; k < 2; k++) quarter_r[i][k] <= '0;
      part_valid_r     <= 1'b0;
      part_last_r      <= 1'b0;
      part_low_r       <= '0;
      part_high_r      <= '0;
      join_valid_r     <= 1'b0;
      join_last_r      <= 1'b0;
      join_low_r       <= '0;
      join_carry_r     <= 1'b0;
      join_part_low_r  <= '0;
      join_part_high_r <= '0;
      prod_valid_r     <= 1'b0;
      prod_last_r      <= 1'b0;
      prod_r           <= '0;
      low_valid_r      <= 1'b0;
      low_last_r       <= 1'b0;
      acc_low_r        <= '0;
      acc_high_r       <= '0;
      high_part_r      <= '0;
      carry_r          <= 1'b0;
      acc_done_r       <= 1'b0;
      held_r           <= '0;
      for (int i = 0; i < MEDIAN_TAPS; i++) raw_line_r[i] <= '0;
      for (int i = 0; i < AA_TAPS; i++) aa_line_r[i] <= '0;
      for (int i = 0; i < BP_TAPS; i++) bp_line_r[i] <= '0;
      for (int i = 0; i < HUM_50_TAPS; i++) hum50_line_r[i] <= '0;
      for (int i = 0; i < HUM_60_TAPS; i++) hum60_line_r[i] <= '0;
    end else begin
      state_r     <= state_nxt;
      out_valid_r <= 1'b0;
      acc_done_r  <= 1'b0;

      // new sample
      if (state_r == ST_IDLE && i_sample_valid) begin
        sample_r      <= i_sample;
        raw_line_r[0] <= rail ? held_r : i_sample.value;
        for (int i = 1; i < MEDIAN_TAPS; i++) raw_line_r[i] <= raw_line_r[i-1];
        if (!rail) held_r <= i_sample.value;
      end

      if (state_r == ST_RANK) is_median_r <= is_median;

      if (state_r == ST_MEDIAN) begin
        aa_line_r[0] <= median;
        for (int i = 1; i < AA_TAPS; i++) aa_line_r[i] <= aa_line_r[i-1];
        issue_r    <= 1'b1;
        tap_r      <= '0;
        acc_low_r  <= ROUND_HALF;
        acc_high_r <= '0;
      end

      // taps, then their sum and the coefficient digits
      if (issue_r) begin
        tap_valid_r <= 1'b1;
        tap_last_r  <= last_issue;
        tap_near_r  <= tap_near;
        tap_far_r   <= tap_far;
        tap_coef_r  <= tap_coef;
        tap_r       <= tap_r + 1'b1;
        if (last_issue) issue_r <= 1'b0;
      end else begin
        tap_valid_r <= 1'b0;
        tap_last_r  <= 1'b0;
      end

      op_valid_r <= tap_valid_r;
      op_last_r <= tap_last_r;
      op_data_r <= PAIR_W'(tap_near_r) + PAIR_W'(tap_far_r);
      op_low_r <= tap_coef_r[COEF_LOW_W-1:0];
      op_high_r <= tap_coef_r[COEF_W-1:COEF_LOW_W] + COEF_HIGH_W'(tap_coef_r[COEF_LOW_W-1]);

      // Each coefficient digit multiplies the two halves of the operand in a clock of
      // its own, and the next clock joins them. The whole 25 by 9 bit product missed
      // the clock inside pcp_top.
      quarter_valid_r <= op_valid_r;
      quarter_last_r <= op_last_r;
      quarter_r[0][0] <= data_low * op_low_r;
      quarter_r[0][1] <= data_high * op_low_r;
      quarter_r[1][0] <= data_low * op_high_r;
      quarter_r[1][1] <= data_high * op_high_r;

      // partial products on two signed digits of the coefficient
      part_valid_r <= quarter_valid_r;
      part_last_r <= quarter_last_r;
      part_low_r <= PART_W'(quarter_r[0][0]) + (PART_W'(quarter_r[0][1]) <<< DATA_LOW_W);
      part_high_r <= PART_W'(quarter_r[1][0]) + (PART_W'(quarter_r[1][1]) <<< DATA_LOW_W);

      // The product is joined in halves, the high half a clock after the low one
      // and with its carry. The whole 43-bit sum missed the clock inside pcp_top.
      join_valid_r <= part_valid_r;
      join_last_r <= part_last_r;
      join_low_r <= join_low[HALF_W-1:0];
      join_carry_r <= join_low[HALF_W];
      join_part_low_r <= (PRODUCT_W - HALF_W)'(part_low_r >>> HALF_W);
      join_part_high_r <= (PRODUCT_W - HALF_W)'(part_high_r >>> (HALF_W - COEF_LOW_W));

      prod_valid_r <= join_valid_r;
      prod_last_r <= join_last_r;
      prod_r <= {
        join_part_low_r + join_part_high_r + (PRODUCT_W - HALF_W)'(join_carry_r), join_low_r
      };

      // sum in two halves, the low carry added to the high half a clock later
      low_valid_r <= prod_valid_r;
      low_last_r <= prod_last_r;
      if (prod_valid_r) begin
        acc_low_r   <= low_sum[HALF_W-1:0];
        carry_r     <= low_sum[HALF_W];
        high_part_r <= HALF_W'(MAC_W'(prod_r) >>> HALF_W);
      end
      if (low_valid_r) begin
        acc_high_r <= acc_high_r + high_part_r + HALF_W'(carry_r);
        if (low_last_r) acc_done_r <= 1'b1;
      end

      // anti-alias output, hum sums, decimation
      if (state_r == ST_AA_DONE) aa_out_r <= mac_result;

      if (state_r == ST_HUM) begin
        hum50_line_r[0] <= aa_out_r;
        for (int i = 1; i < HUM_50_TAPS; i++) hum50_line_r[i] <= hum50_line_r[i-1];
        hum_sum_r <= hum_sum_nxt;
      end

      if (state_r == ST_HUM_DELTA) begin
        pair_low_r   <= pair_low[PAIR_LOW_W-1:0];
        pair_carry_r <= pair_low[PAIR_LOW_W];
        delta_high_r <= hum_delta_wide[HUM_PAIR_W-1:PAIR_LOW_W];
      end

      if (state_r == ST_PAIR) begin
        hum60_line_r[0] <= hum_sum_r;
        for (int i = 1; i < HUM_60_TAPS; i++) hum60_line_r[i] <= hum60_line_r[i-1];
        hum_pair_r <= hum_pair_nxt;
        full_r     <= hum_pair_nxt;
        phase_r    <= phase_r + 1'b1;
        if (phase_r == PHASE_W'(DECIMATE - 1)) begin
          bp_line_r[0] <= aa_out_r;
          for (int i = 1; i < BP_TAPS; i++) bp_line_r[i] <= bp_line_r[i-1];
          issue_r    <= 1'b1;
          tap_r      <= '0;
          acc_low_r  <= ROUND_HALF;
          acc_high_r <= '0;
        end else begin
          band_valid_r <= 1'b0;
          out_valid_r  <= 1'b1;
        end
      end

      if (state_r == ST_BP_DONE) begin
        band_r       <= mac_result;
        band_valid_r <= 1'b1;
        out_valid_r  <= 1'b1;
      end
    end
  end

  always_comb begin
    o_filtered            = '0;
    o_filtered.full       = full_r;
    o_filtered.band       = band_r;
    o_filtered.band_valid = band_valid_r;
    o_filtered.sample     = sample_r;
  end
  assign o_filtered_valid = out_valid_r;

  // the high digit takes a carry from the low one, so it must not overflow
  for (genvar i = 0; i < AA_TAPS; i++) begin : g_aa_digits
    if (AA_COEF[i] >= COEF_W'(2 ** (COEF_W - 1) - 2 ** (COEF_LOW_W - 1))) begin : g_error
      $error("pcp_rwave_filter: anti-alias tap out of the digit range");
    end
  end
  for (genvar i = 0; i < BP_TAPS; i++) begin : g_bp_digits
    if (BP_COEF[i] >= COEF_W'(2 ** (COEF_W - 1) - 2 ** (COEF_LOW_W - 1))) begin : g_error
      $error("pcp_rwave_filter: band-pass tap out of the digit range");
    end
  end

  // folding needs symmetric taps
  for (genvar i = 0; i < AA_TAPS; i++) begin : g_aa_symmetric
    if (AA_COEF[i] != AA_COEF[AA_TAPS-1-i]) begin : g_error
      $error("pcp_rwave_filter: anti-alias taps are not symmetric");
    end
  end
  for (genvar i = 0; i < BP_TAPS; i++) begin : g_bp_symmetric
    if (BP_COEF[i] != BP_COEF[BP_TAPS-1-i]) begin : g_error
      $error("pcp_rwave_filter: band-pass taps are not symmetric");
    end
  end

  // a sample arrives only while the previous one is done
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_restart)
      i_sample_valid |-> state_r == ST_IDLE)
  else $error("pcp_rwave_filter: sample while busy");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_restart)
      acc_done_r |-> (state_r == ST_AA || state_r == ST_BP))
  else $error("pcp_rwave_filter: sum done outside a filter pass");

endmodule
