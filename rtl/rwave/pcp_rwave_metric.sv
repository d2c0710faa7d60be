module pcp_rwave_metric
  import pcp_pkg::*;
  import pcp_rwave_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_start,
    input  logic signed [          CROSS_W-1:0] i_cross,
    input  logic        [  WINDOW_ENERGY_W-1:0] i_energy,
    input  logic        [TEMPLATE_ENERGY_W-1:0] i_template_energy,
    input  logic        [                 15:0] i_threshold,
    input  mag_t                                i_cand_square,
    input  mag_t                                i_cand_energy,
    output logic                                o_done,
    output logic                                o_above,
    output logic                                o_strong,
    output logic                                o_better,
    output mag_t                                o_square,
    output mag_t                                o_energy,
    output mag_t                                o_product
);

  localparam int PROD_W = 2 * MANT_W;
  localparam int DIGIT_W = MANT_W / 3;
  localparam int PART_W = MANT_W + DIGIT_W;
  localparam int PAIR_W = PART_W + DIGIT_W;
  localparam int HALF_W = MANT_W / 2;
  localparam int QUARTER_W = MANT_W - HALF_W + DIGIT_W;
  localparam int THRESHOLD_FRAC = 16;
  localparam int CROSS_LOW_W = CROSS_W / 2;
  localparam int ENERGY_MSB_W = $clog2(WINDOW_ENERGY_W);

  typedef enum logic [2:0] {
    STEP_OPERAND,
    STEP_QUARTER,
    STEP_PART,
    STEP_PAIR,
    STEP_PRODUCT,
    STEP_STORE
  } step_t;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_MAGNITUDE,
    ST_NORMALIZE,
    ST_SQUARE,
    ST_PRODUCT,
    ST_LEVEL,
    ST_STRONG,
    ST_CROSS_A,
    ST_CROSS_B,
    ST_DONE
  } state_t;

  state_t state_r;
  step_t  step_r;
  logic [MANT_W-1:0] op_a_r, op_b_r;
  logic [QUARTER_W-1:0] quarter_r[3][2];
  logic [PART_W-1:0] part_low_r, part_mid_r, part_high_r;
  logic [PAIR_W-1:0] pair_r;
  logic [CROSS_W-1:0] magnitude_r;
  logic [CROSS_W-CROSS_LOW_W-1:0] cross_high_r;
  logic magnitude_carry_r;
  logic [WINDOW_ENERGY_W-1:0] energy_r;
  logic [ENERGY_MSB_W-1:0] energy_msb_r;
  logic energy_zero_r;
  logic [WINDOW_ENERGY_W-1:0] template_energy_r;
  logic [WINDOW_ENERGY_W-1:0] threshold_r;
  logic positive_r;
  mag_t cross_mag_r, square_r, energy_mag_r, product_r, level_r, strong_level_r, weigh_a_r;
  logic above_r, strong_r, better_r, done_r;
  mag_t mul_a, mul_b, mul_out;
  logic [PROD_W-1:0] prod_r;
  logic signed [EXP_W-1:0] prod_expo_r;
  logic prod_zero_r;
  mag_t template_mag, threshold_mag, strong_mag;

  function automatic mag_t normalize_cross(logic [CROSS_W-1:0] value);
    mag_t result;
    int   msb;
    msb = -1;
    for (int b = 0; b < CROSS_W; b++) if (value[b]) msb = b;
    result.mant = '0;
    result.expo = '0;
    if (msb >= 0) begin
      result.expo = EXP_W'(msb - (MANT_W - 1));
      if (msb >= MANT_W - 1) result.mant = MANT_W'(value >> (msb - (MANT_W - 1)));
      else result.mant = MANT_W'(value << ((MANT_W - 1) - msb));
    end
    return result;
  endfunction

  function automatic logic [ENERGY_MSB_W-1:0] leading_one(logic [WINDOW_ENERGY_W-1:0] value);
    logic [ENERGY_MSB_W-1:0] msb;
    msb = '0;
    for (int b = 0; b < WINDOW_ENERGY_W; b++) if (value[b]) msb = ENERGY_MSB_W'(b);
    return msb;
  endfunction

  // the shift of normalize_energy with offset 0, from a leading one found a clock earlier
  function automatic mag_t shift_energy(logic [WINDOW_ENERGY_W-1:0] value,
                                        logic [ENERGY_MSB_W-1:0] msb, logic zero);
    mag_t result;
    result.mant = '0;
    result.expo = '0;
    if (!zero) begin
      result.expo = EXP_W'(int'(msb) - (MANT_W - 1));
      if (int'(msb) >= MANT_W - 1) result.mant = MANT_W'(value >> (int'(msb) - (MANT_W - 1)));
      else result.mant = MANT_W'(value << ((MANT_W - 1) - int'(msb)));
    end
    return result;
  endfunction

  function automatic mag_t normalize_energy(logic [WINDOW_ENERGY_W-1:0] value, int offset);
    mag_t result;
    int   msb;
    msb = -1;
    for (int b = 0; b < WINDOW_ENERGY_W; b++) if (value[b]) msb = b;
    result.mant = '0;
    result.expo = '0;
    if (msb >= 0) begin
      result.expo = EXP_W'(msb - (MANT_W - 1) - offset);
      if (msb >= MANT_W - 1) result.mant = MANT_W'(value >> (msb - (MANT_W - 1)));
      else result.mant = MANT_W'(value << ((MANT_W - 1) - msb));
    end
    return result;
  endfunction

  // a zero mantissa is zero whatever its exponent
  function automatic logic at_least(mag_t x, mag_t y);
    if (y.mant == '0) return 1'b1;
    if (x.mant == '0) return 1'b0;
    if (x.expo != y.expo) return x.expo > y.expo;
    return x.mant >= y.mant;
  endfunction


  // One 24x24 product per six clocks: operands, six 12x8 quarter products, three
  // 24x8 partial products, two sums, then the normalized result. A 24x8 product in
  // one clock missed the clock inside pcp_top.
  always_comb begin
    mul_a = cross_mag_r;
    mul_b = cross_mag_r;
    case (state_r)
      ST_SQUARE: begin
        mul_a = cross_mag_r;
        mul_b = cross_mag_r;
      end
      ST_PRODUCT: begin
        mul_a = energy_mag_r;
        mul_b = template_mag;
      end
      ST_LEVEL: begin
        mul_a = product_r;
        mul_b = threshold_mag;
      end
      ST_STRONG: begin
        mul_a = product_r;
        mul_b = strong_mag;
      end
      ST_CROSS_A: begin
        mul_a = square_r;
        mul_b = i_cand_energy;
      end
      ST_CROSS_B: begin
        mul_a = i_cand_square;
        mul_b = energy_mag_r;
      end
      default: ;
    endcase
  end

  always_comb begin
    mul_out.mant = prod_r[PROD_W-1] ? prod_r[PROD_W-1-:MANT_W] : prod_r[PROD_W-2-:MANT_W];
    mul_out.expo = prod_expo_r + (prod_r[PROD_W-1] ? EXP_W'(MANT_W) : EXP_W'(MANT_W - 1));
    if (prod_zero_r) mul_out = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r           <= ST_IDLE;
      step_r            <= STEP_OPERAND;
      op_a_r            <= '0;
      op_b_r            <= '0;
      part_low_r        <= '0;
      part_mid_r        <= '0;
      part_high_r       <= '0;
      pair_r            <= '0;
      magnitude_r       <= '0;
      cross_high_r      <= '0;
      magnitude_carry_r <= 1'b0;
      energy_r          <= '0;
      energy_msb_r      <= '0;
      energy_zero_r     <= 1'b1;
      template_energy_r <= '0;
      threshold_r       <= '0;
      template_mag      <= '0;
      threshold_mag     <= '0;
      strong_mag        <= '0;
      positive_r        <= 1'b0;
      cross_mag_r       <= '0;
      square_r          <= '0;
      energy_mag_r      <= '0;
      product_r         <= '0;
      level_r           <= '0;
      strong_level_r    <= '0;
      weigh_a_r         <= '0;
      above_r           <= 1'b0;
      strong_r          <= 1'b0;
      better_r          <= 1'b0;
      done_r            <= 1'b0;
      prod_r            <= '0;
      prod_expo_r       <= '0;
      for (int d = 0; d < 3; d++) for (int h = 0; h < 2; h++) quarter_r[d][h] <= '0;
      prod_zero_r <= 1'b1;
    end else begin
      done_r <= 1'b0;
      if (state_r == ST_IDLE) begin
        if (i_start) begin
          // the magnitude in halves, the high half a clock after the low one
          positive_r <= !i_cross[CROSS_W-1] && (i_cross != '0);
          {magnitude_carry_r, magnitude_r[CROSS_LOW_W-1:0]} <= i_cross[CROSS_W-1] ?
              {1'b0, ~i_cross[CROSS_LOW_W-1:0]} + (CROSS_LOW_W + 1)'(1) :
              {1'b0, i_cross[CROSS_LOW_W-1:0]};
          cross_high_r <= i_cross[CROSS_W-1:CROSS_LOW_W];
          energy_r <= i_energy;
          template_energy_r <= WINDOW_ENERGY_W'(i_template_energy);
          threshold_r <= WINDOW_ENERGY_W'(i_threshold);
          state_r <= ST_MAGNITUDE;
        end
      end else if (state_r == ST_MAGNITUDE) begin
        magnitude_r[CROSS_W-1:CROSS_LOW_W] <= cross_high_r[CROSS_W-CROSS_LOW_W-1] ?
            ~cross_high_r + (CROSS_W - CROSS_LOW_W)'(magnitude_carry_r) : cross_high_r;
        energy_msb_r <= leading_one(energy_r);
        energy_zero_r <= energy_r == '0;
        state_r <= ST_NORMALIZE;
      end else if (state_r == ST_NORMALIZE) begin
        cross_mag_r   <= normalize_cross(magnitude_r);
        energy_mag_r  <= shift_energy(energy_r, energy_msb_r, energy_zero_r);
        template_mag  <= normalize_energy(template_energy_r, 0);
        threshold_mag <= normalize_energy(threshold_r, THRESHOLD_FRAC);
        strong_mag    <= normalize_energy(WINDOW_ENERGY_W'(STRONG_METRIC), THRESHOLD_FRAC);
        state_r       <= ST_SQUARE;
        step_r        <= STEP_OPERAND;
      end else if (state_r == ST_DONE) begin
        above_r  <= positive_r && at_least(square_r, level_r);
        strong_r <= positive_r && at_least(square_r, strong_level_r);
        done_r   <= 1'b1;
        state_r  <= ST_IDLE;
      end else if (step_r == STEP_OPERAND) begin
        op_a_r      <= mul_a.mant;
        op_b_r      <= mul_b.mant;
        prod_expo_r <= mul_a.expo + mul_b.expo;
        prod_zero_r <= (mul_a.mant == '0) || (mul_b.mant == '0);
        step_r      <= STEP_QUARTER;
      end else if (step_r == STEP_QUARTER) begin
        for (int d = 0; d < 3; d++) begin
          quarter_r[d][0] <= op_a_r[HALF_W-1:0] * op_b_r[d*DIGIT_W+:DIGIT_W];
          quarter_r[d][1] <= op_a_r[MANT_W-1:HALF_W] * op_b_r[d*DIGIT_W+:DIGIT_W];
        end
        step_r <= STEP_PART;
      end else if (step_r == STEP_PART) begin
        part_low_r  <= PART_W'(quarter_r[0][0]) + (PART_W'(quarter_r[0][1]) << HALF_W);
        part_mid_r  <= PART_W'(quarter_r[1][0]) + (PART_W'(quarter_r[1][1]) << HALF_W);
        part_high_r <= PART_W'(quarter_r[2][0]) + (PART_W'(quarter_r[2][1]) << HALF_W);
        step_r      <= STEP_PAIR;
      end else if (step_r == STEP_PAIR) begin
        pair_r <= PAIR_W'(part_low_r) + (PAIR_W'(part_mid_r) << DIGIT_W);
        step_r <= STEP_PRODUCT;
      end else if (step_r == STEP_PRODUCT) begin
        prod_r <= PROD_W'(pair_r) + (PROD_W'(part_high_r) << (2 * DIGIT_W));
        step_r <= STEP_STORE;
      end else begin
        step_r <= STEP_OPERAND;
        case (state_r)
          ST_SQUARE: begin
            square_r <= mul_out;
            state_r  <= ST_PRODUCT;
          end
          ST_PRODUCT: begin
            product_r <= mul_out;
            state_r   <= ST_LEVEL;
          end
          ST_LEVEL: begin
            level_r <= mul_out;
            state_r <= ST_STRONG;
          end
          ST_STRONG: begin
            strong_level_r <= mul_out;
            state_r        <= ST_CROSS_A;
          end
          ST_CROSS_A: begin
            weigh_a_r <= mul_out;
            state_r   <= ST_CROSS_B;
          end
          default: begin
            better_r <= !at_least(mul_out, weigh_a_r);
            state_r  <= ST_DONE;
          end
        endcase
      end
    end
  end

  assign o_done    = done_r;
  assign o_above   = above_r;
  assign o_strong  = strong_r;
  assign o_better  = better_r;
  assign o_square  = square_r;
  assign o_energy  = energy_mag_r;
  assign o_product = product_r;

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE)
  else $error("pcp_rwave_metric: start while busy");

endmodule
