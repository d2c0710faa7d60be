module pcp_ecg_fit_intercept
  import pcp_pkg::*;
  import pcp_ecg_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // slope from the slope stage
    input  logic                                   i_valid,
    output logic                                   o_release,
    input  ecg_raw_t                               i_sample,
    input  logic     [                COUNT_W-1:0] i_count,
    input  logic     [                   SU_W-1:0] i_neg_u,
    input  logic     [SUM_W-ECG_PERIOD_FRAC_W-1:0] i_sv,
    input  logic     [           ECG_PERIOD_W-1:0] i_period,

    output ecg_sample_t o_sample,
    output logic        o_sample_valid,
    output fit_line_t   o_line,
    output logic        o_line_update,
    output logic        o_fit_valid
);

  localparam int SPACING_W = $clog2(OUTPUT_SPACING);
  localparam int STAMP_CHUNK_W = TIME_W / FIT_CHUNKS;
  localparam int OFFSET_CHUNK_W = OFFSET_NUM_W / FIT_CHUNKS;

  typedef enum logic [3:0] {
    I_IDLE,
    I_MULTIPLY,
    I_SIGN,
    I_NUMBER,
    I_START,
    I_DIVIDE,
    I_LINE,
    I_STEP,
    I_FINISH,
    I_ROUND,
    I_EMIT
  } intercept_state_e;

  // status outputs of the multiplier and divider that the states make redundant
  /* verilator lint_off UNUSEDSIGNAL */
  logic offset_mul_busy;
  logic offset_busy;
  logic [OFFSET_DEN_W-1:0] offset_remainder;
  logic offset_zero;
  /* verilator lint_on UNUSEDSIGNAL */

  intercept_state_e offset_state_r;
  logic [SUM_W-1:0] offset_r;
  logic offset_negative_r;
  logic [OFFSET_LIMIT_W-1:0] offset_magnitude_r;
  logic offset_low_bit_r;
  logic [COUNT_W-1:0] offset_addend_r;
  logic [OFFSET_NUM_W-1:0] offset_num_r;
  logic offset_adding_r;
  logic offset_adding;
  logic [CHUNK_INDEX_W-1:0] offset_chunk_r;
  logic offset_first;
  logic offset_last;
  logic offset_carry_r;
  logic [SUM_W-1:0] offset_base;
  logic [OFFSET_NUM_W-1:0] offset_num_base;
  logic [FIX_W-1:0] line_addend;
  logic [FIX_W-1:0] line_sum;
  logic line_new_r;
  logic offset_saturated;
  logic [FIX_W-1:0] arrival_fixed;
  time_t stamp_r;
  logic offset_mul_start;
  logic offset_mul_done;
  logic [SUM_W-1:0] offset_mul_product;
  logic offset_start;
  logic [OFFSET_DEN_W-1:0] offset_den;
  logic offset_done;
  // the intercept is kept modulo 2^64 like the times it is added to
  /* verilator lint_off UNUSEDSIGNAL */
  logic [OFFSET_NUM_W-1:0] offset_quotient;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FIX_W-1:0] relative_r;
  fit_line_t line_r;
  logic [FIX_W-1:0] line_step_r;
  logic line_update_r;
  logic [FIX_W-1:0] emit_fixed_r;
  logic [ECG_PERIOD_W-1:0] emit_period_r;
  logic emit_from_line_r;
  logic fit_valid_r;
  logic emit_now;
  logic [SPACING_W-1:0] spacing_r;
  ecg_sample_t sample_r;
  logic sample_valid_r;

  // intercept at the newest index: round((2^16 Sv - P Su) / N)
  assign offset_mul_start = (offset_state_r == I_IDLE) && i_valid &&
      !i_sample.missing && (i_count >= COUNT_W'(2));

  pcp_ecg_multiplier #(
      .A_W(SUM_W),
      .B_W(MUL_B_W)
  ) u_offset_mul (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_start  (offset_mul_start),
      .i_a      (SUM_W'(i_period)),
      .i_b      (i_neg_u),
      .i_steps  (MUL_STEPS_W'(MUL_B_W)),
      .o_busy   (offset_mul_busy),
      .o_done   (offset_mul_done),
      .o_product(offset_mul_product)
  );

  assign offset_start = (offset_state_r == I_START);
  assign offset_den   = {i_count, 1'b0};

  pcp_divider #(
      .NUM_W(OFFSET_NUM_W),
      .DEN_W(OFFSET_DEN_W)
  ) u_offset_div (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (offset_start),
      .i_num      (offset_num_r),
      .i_den      (offset_den),
      .o_busy     (offset_busy),
      .o_done     (offset_done),
      .o_quotient (offset_quotient),
      .o_remainder(offset_remainder),
      .o_div_zero (offset_zero)
  );

  // |A| saturates at 2^70, and a negative A has |A| = ~A + 1
  assign offset_saturated = offset_r[SUM_W-1] ?
      (offset_r[SUM_W-1:OFFSET_LIMIT_W] != '1) || (offset_r[OFFSET_LIMIT_W-1:0] == '0) :
      (offset_r[SUM_W-1:OFFSET_LIMIT_W] != '0);
  assign arrival_fixed = {i_sample.arrival, ECG_PERIOD_FRAC_W'(0)};

  // samples leave at least OUTPUT_SPACING clocks apart, as the detector expects
  assign emit_now = (offset_state_r == I_EMIT) && (spacing_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spacing_r <= '0;
    end else if (emit_now) begin
      spacing_r <= SPACING_W'(OUTPUT_SPACING - 1);
    end else if (spacing_r != '0) begin
      spacing_r <= spacing_r - 1'b1;
    end
  end

  // every add wider than 32 bits is made a quarter per clock, low quarter first
  assign offset_adding = offset_mul_done || offset_adding_r;
  assign offset_first = (offset_chunk_r == '0);
  assign offset_last = (offset_chunk_r == LAST_CHUNK);
  assign offset_base = {i_sv, ECG_PERIOD_FRAC_W'(0)};
  assign offset_num_base = {1'b0, offset_magnitude_r, offset_low_bit_r};
  assign line_addend = (offset_state_r == I_LINE) ? relative_r : FIX_W'(line_r.period);
  assign line_sum = (offset_state_r == I_LINE) ? arrival_fixed : line_step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offset_state_r     <= I_IDLE;
      offset_adding_r    <= 1'b0;
      offset_chunk_r     <= '0;
      offset_carry_r     <= 1'b0;
      line_new_r         <= 1'b0;
      offset_r           <= '0;
      offset_negative_r  <= 1'b0;
      offset_magnitude_r <= '0;
      offset_low_bit_r   <= 1'b0;
      offset_addend_r    <= '0;
      offset_num_r       <= '0;
      relative_r         <= '0;
      line_r             <= '0;
      line_step_r        <= '0;
      line_update_r      <= 1'b0;
      emit_fixed_r       <= '0;
      emit_period_r      <= '0;
      emit_from_line_r   <= 1'b0;
      stamp_r            <= '0;
      fit_valid_r        <= 1'b0;
      sample_r           <= '0;
      sample_valid_r     <= 1'b0;
    end else begin
      line_update_r  <= 1'b0;
      sample_valid_r <= 1'b0;

      case (offset_state_r)
        I_IDLE: begin
          if (i_valid) begin
            offset_state_r <= offset_mul_start ? I_MULTIPLY : I_STEP;
          end
        end

        I_MULTIPLY: begin
          if (offset_adding) begin
            offset_adding_r <= !offset_last;
            offset_chunk_r <= offset_chunk_r + 1'b1;
            {offset_carry_r, offset_r[offset_chunk_r*SUM_CHUNK_W+:SUM_CHUNK_W]} <= sum_chunk(
                offset_base, offset_mul_product, offset_chunk_r, !offset_first && offset_carry_r
            );
            if (offset_last) begin
              offset_state_r <= I_SIGN;
            end
          end
        end

        // 2|A| + N - neg, made from ~A and a low bit when A is negative
        I_SIGN: begin
          offset_negative_r <= offset_r[SUM_W-1];
          if (offset_saturated) begin
            offset_magnitude_r <= '1;
          end else if (offset_r[SUM_W-1]) begin
            offset_magnitude_r <= ~offset_r[OFFSET_LIMIT_W-1:0];
          end else begin
            offset_magnitude_r <= offset_r[OFFSET_LIMIT_W-1:0];
          end
          offset_low_bit_r <= offset_r[SUM_W-1] && !offset_saturated;
          offset_addend_r  <= (offset_r[SUM_W-1] && offset_saturated) ? i_count - 1'b1 : i_count;
          offset_state_r   <= I_NUMBER;
        end

        I_NUMBER: begin
          offset_chunk_r <= offset_chunk_r + 1'b1;
          {offset_carry_r, offset_num_r[offset_chunk_r*OFFSET_CHUNK_W+:OFFSET_CHUNK_W]} <=
              {1'b0, offset_num_base[offset_chunk_r*OFFSET_CHUNK_W+:OFFSET_CHUNK_W]} +
              (offset_first ? (OFFSET_CHUNK_W + 1)'(offset_addend_r) :
                              (OFFSET_CHUNK_W + 1)'(offset_carry_r));
          if (offset_last) begin
            offset_state_r <= I_START;
          end
        end

        I_START: offset_state_r <= I_DIVIDE;

        // a negative intercept is ~q here, and its + 1 is the carry into the line
        I_DIVIDE: begin
          if (offset_done) begin
            relative_r <= offset_negative_r ? ~FIX_W'(offset_quotient) : FIX_W'(offset_quotient);
            offset_state_r <= I_LINE;
          end
        end

        I_LINE: begin
          offset_chunk_r <= offset_chunk_r + 1'b1;
          {offset_carry_r, line_step_r[offset_chunk_r*FIX_CHUNK_W+:FIX_CHUNK_W]} <= fix_chunk(
              line_sum,
              line_addend,
              offset_chunk_r,
              offset_first ? offset_negative_r : offset_carry_r
          );
          if (offset_last) begin
            line_r.valid <= 1'b1;
            line_r.index <= i_sample.index;
            line_r.period <= i_period;
            emit_period_r <= i_period;
            emit_from_line_r <= 1'b1;
            line_new_r <= 1'b1;
            offset_state_r <= I_FINISH;
          end
        end

        // every sample without a fit of its own steps along the latest line, and one
        // without an arrival leaves on it
        I_STEP: begin
          offset_chunk_r <= offset_chunk_r + 1'b1;
          if (offset_first) begin
            emit_from_line_r <= line_r.valid && i_sample.missing;
            emit_period_r    <= (line_r.valid && i_sample.missing) ? line_r.period : '0;
          end
          if (line_r.valid) begin
            {offset_carry_r, line_step_r[offset_chunk_r*FIX_CHUNK_W+:FIX_CHUNK_W]} <=
                fix_chunk(line_sum, line_addend, offset_chunk_r, !offset_first && offset_carry_r);
          end
          if (offset_last) begin
            offset_state_r <= I_FINISH;
          end
        end

        I_FINISH: begin
          line_new_r <= 1'b0;
          if (line_new_r) begin
            line_r.time_fixed <= line_step_r;
            line_update_r     <= 1'b1;
          end
          if (line_r.valid) begin
            emit_fixed_r <= line_step_r;
          end
          offset_state_r <= I_ROUND;
        end

        // stamp rounded half up from 48.16
        I_ROUND: begin
          offset_chunk_r <= offset_chunk_r + 1'b1;
          {offset_carry_r, stamp_r[offset_chunk_r*STAMP_CHUNK_W+:STAMP_CHUNK_W]} <=
              {1'b0, emit_fixed_r[ECG_PERIOD_FRAC_W+offset_chunk_r*STAMP_CHUNK_W+:STAMP_CHUNK_W]} +
              (STAMP_CHUNK_W + 1)'(offset_first ? emit_fixed_r[ECG_PERIOD_FRAC_W-1] :
                                                  offset_carry_r);
          if (offset_last) begin
            offset_state_r <= I_EMIT;
          end
        end

        I_EMIT: begin
          if (emit_now) begin
            sample_valid_r <= 1'b1;
            sample_r.value <= i_sample.value;
            sample_r.index <= i_sample.index;
            sample_r.stamp <= emit_from_line_r ? stamp_r : i_sample.arrival;
            sample_r.period <= emit_period_r;
            sample_r.missing <= i_sample.missing;
            sample_r.leadoff <= i_sample.leadoff;
            fit_valid_r <= (i_count >= COUNT_W'(2));
            offset_state_r <= I_IDLE;
          end
        end

        default: offset_state_r <= I_IDLE;
      endcase
    end
  end

  assign o_release      = emit_now;
  assign o_sample       = sample_r;
  assign o_sample_valid = sample_valid_r;
  assign o_line         = line_r;
  assign o_line_update  = line_update_r;
  assign o_fit_valid    = fit_valid_r;

  // assertions
  a_output_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sample_valid_r |=> !sample_valid_r [* OUTPUT_SPACING - 1])
  else $error("pcp_ecg_fit_intercept: samples closer than OUTPUT_SPACING clocks");

  a_start_with_slope :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) offset_state_r != I_IDLE |-> i_valid)
  else $error("pcp_ecg_fit_intercept: slope released while the intercept was in use");


endmodule
