module pcp_ecg_fit_moments
  import pcp_pkg::*;
  import pcp_ecg_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // window sums from the update stage
    input  logic                   i_valid,
    output logic                   o_release,
    input  ecg_raw_t               i_sample,
    input  logic     [COUNT_W-1:0] i_count,
    input  logic     [   SU_W-1:0] i_neg_u,
    input  logic     [  SUU_W-1:0] i_sum_uu,
    input  logic     [  SUM_W-1:0] i_sum_uy,
    input  logic     [  SUM_W-1:0] i_sum_y,
    input  logic     [  SUM_W-1:0] i_newest,

    // Dxx, Dxy and Sv, towards the slope
    output logic                                   o_valid,
    input  logic                                   i_release,
    output ecg_raw_t                               o_sample,
    output logic     [                COUNT_W-1:0] o_count,
    output logic     [                   SU_W-1:0] o_neg_u,
    output logic     [                  DXX_W-1:0] o_dxx,
    output logic     [                  SUM_W-1:0] o_dxy,
    output logic     [SUM_W-ECG_PERIOD_FRAC_W-1:0] o_sv
);

  typedef enum logic [2:0] {
    M_IDLE,
    M_COUNT_SQUARES,
    M_SUM_SQUARE,
    M_COUNT_CROSS,
    M_SUM_CROSS,
    M_COUNT_NEWEST,
    M_DONE
  } moment_state_e;

  typedef enum logic [1:0] {
    TARGET_DXX,
    TARGET_DXY,
    TARGET_SV
  } add_target_e;

  // the busy output of the multiplier repeats what the states know
  /* verilator lint_off UNUSEDSIGNAL */
  logic moment_mul_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  moment_state_e moment_state_r;
  logic [SUM_W-1:0] product_r;
  logic [DXX_W-1:0] dxx_r;
  logic [SUM_W-1:0] dxy_r;
  logic moment_add_r;
  logic [CHUNK_INDEX_W-1:0] moment_chunk_r;
  logic moment_first;
  logic moment_last;
  logic moment_carry_r;
  add_target_e add_target_r;
  logic [SUM_W-1:0] moment_term_r;
  logic moment_mul_start;
  logic [SUM_W-1:0] moment_mul_a;
  logic [MUL_B_W-1:0] moment_mul_b;
  logic [MUL_STEPS_W-1:0] moment_mul_steps;
  logic moment_mul_done;
  logic [SUM_W-1:0] moment_mul_product;

  // towards the slope
  logic slope_full_r;
  ecg_raw_t slope_sample_r;
  logic [COUNT_W-1:0] slope_count_r;
  logic [SU_W-1:0] slope_neg_u_r;
  logic [DXX_W-1:0] slope_dxx_r;
  logic [SUM_W-1:0] slope_dxy_r;
  logic [SUM_W-ECG_PERIOD_FRAC_W-1:0] slope_sv_r;

  // moments: Dxx = N Suu - Su^2, Dxy = N Suy - Su Sy, Sv = Sy - N y_n
  // The add after a product takes the product into a register at its done and is made
  // a quarter per clock, while the next product is formed.
  assign moment_first = (moment_chunk_r == '0);
  assign moment_last  = (moment_chunk_r == LAST_CHUNK);

  always_comb begin
    moment_mul_start = 1'b0;
    moment_mul_a     = SUM_W'(i_sum_uu);
    moment_mul_b     = MUL_B_W'(i_count);
    moment_mul_steps = MUL_STEPS_W'(COUNT_W);
    case (moment_state_r)
      M_IDLE: begin
        moment_mul_start = i_valid && !i_sample.missing && (i_count >= COUNT_W'(2));
      end
      M_COUNT_SQUARES: begin
        moment_mul_start = moment_mul_done;
        moment_mul_a     = SUM_W'(i_neg_u);
        moment_mul_b     = i_neg_u;
        moment_mul_steps = MUL_STEPS_W'(MUL_B_W);
      end
      M_SUM_SQUARE: begin
        moment_mul_start = moment_mul_done;
        moment_mul_a     = i_sum_uy;
      end
      M_COUNT_CROSS: begin
        moment_mul_start = moment_mul_done;
        moment_mul_a     = i_sum_y;
        moment_mul_b     = i_neg_u;
        moment_mul_steps = MUL_STEPS_W'(MUL_B_W);
      end
      M_SUM_CROSS: begin
        moment_mul_start = moment_mul_done;
        moment_mul_a     = i_newest;
      end
      default: ;
    endcase
  end

  pcp_ecg_multiplier #(
      .A_W(SUM_W),
      .B_W(MUL_B_W)
  ) u_moment_mul (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_start  (moment_mul_start),
      .i_a      (moment_mul_a),
      .i_b      (moment_mul_b),
      .i_steps  (moment_mul_steps),
      .o_busy   (moment_mul_busy),
      .o_done   (moment_mul_done),
      .o_product(moment_mul_product)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      moment_state_r <= M_IDLE;
      moment_add_r   <= 1'b0;
      add_target_r   <= TARGET_DXX;
      moment_term_r  <= '0;
      moment_chunk_r <= '0;
      moment_carry_r <= 1'b0;
      product_r      <= '0;
      dxx_r          <= '0;
      dxy_r          <= '0;
      slope_full_r   <= 1'b0;
      slope_sample_r <= '0;
      slope_count_r  <= '0;
      slope_neg_u_r  <= '0;
      slope_dxx_r    <= '0;
      slope_dxy_r    <= '0;
      slope_sv_r     <= '0;
    end else begin
      if (i_release) begin
        slope_full_r <= 1'b0;
      end

      // add after a product
      if (moment_add_r) begin
        moment_add_r   <= !moment_last;
        moment_chunk_r <= moment_chunk_r + 1'b1;
        case (add_target_r)
          TARGET_DXX: begin
            {moment_carry_r, dxx_r[moment_chunk_r*DXX_CHUNK_W+:DXX_CHUNK_W]} <= dxx_chunk(
                product_r[DXX_W-1:0],
                ~moment_term_r[DXX_W-1:0],
                moment_chunk_r,
                moment_first || moment_carry_r
            );
          end
          TARGET_DXY: begin
            {moment_carry_r, dxy_r[moment_chunk_r*SUM_CHUNK_W+:SUM_CHUNK_W]} <= sum_chunk(
                product_r, moment_term_r, moment_chunk_r, !moment_first && moment_carry_r);
          end
          default: begin
            {moment_carry_r, product_r[moment_chunk_r*SUM_CHUNK_W+:SUM_CHUNK_W]} <=
                sum_chunk(i_sum_y, ~moment_term_r, moment_chunk_r, moment_first || moment_carry_r);
          end
        endcase
      end

      case (moment_state_r)
        M_IDLE: begin
          if (i_valid) begin
            moment_state_r <= moment_mul_start ? M_COUNT_SQUARES : M_DONE;
          end
        end
        M_COUNT_SQUARES: begin
          if (moment_mul_done) begin
            product_r      <= moment_mul_product;
            moment_state_r <= M_SUM_SQUARE;
          end
        end
        M_SUM_SQUARE: begin
          if (moment_mul_done) begin
            moment_add_r   <= 1'b1;
            add_target_r   <= TARGET_DXX;
            moment_term_r  <= moment_mul_product;
            moment_state_r <= M_COUNT_CROSS;
          end
        end
        M_COUNT_CROSS: begin
          if (moment_mul_done) begin
            product_r      <= moment_mul_product;
            moment_state_r <= M_SUM_CROSS;
          end
        end
        M_SUM_CROSS: begin
          if (moment_mul_done) begin
            moment_add_r   <= 1'b1;
            add_target_r   <= TARGET_DXY;
            moment_term_r  <= moment_mul_product;
            moment_state_r <= M_COUNT_NEWEST;
          end
        end
        M_COUNT_NEWEST: begin
          if (moment_mul_done) begin
            moment_add_r  <= 1'b1;
            add_target_r  <= TARGET_SV;
            moment_term_r <= moment_mul_product;
          end
          if (moment_add_r && moment_last && add_target_r == TARGET_SV) begin
            moment_state_r <= M_DONE;
          end
        end
        M_DONE: begin
          if (!slope_full_r) begin
            slope_full_r   <= 1'b1;
            slope_sample_r <= i_sample;
            slope_count_r  <= i_count;
            slope_neg_u_r  <= i_neg_u;
            slope_dxx_r    <= dxx_r;
            slope_dxy_r    <= dxy_r;
            slope_sv_r     <= product_r[SUM_W-ECG_PERIOD_FRAC_W-1:0];
            moment_state_r <= M_IDLE;
          end
        end
        default: moment_state_r <= M_IDLE;
      endcase
    end
  end

  assign o_release = (moment_state_r == M_DONE) && !slope_full_r;
  assign o_valid   = slope_full_r;
  assign o_sample  = slope_sample_r;
  assign o_count   = slope_count_r;
  assign o_neg_u   = slope_neg_u_r;
  assign o_dxx     = slope_dxx_r;
  assign o_dxy     = slope_dxy_r;
  assign o_sv      = slope_sv_r;

  // assertions
  a_start_with_sums :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) moment_state_r != M_IDLE |-> i_valid)
  else $error("pcp_ecg_fit_moments: sums released while the moments were in use");

  a_add_done_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) moment_mul_done |-> !moment_add_r)
  else $error("pcp_ecg_fit_moments: product done before the add of the previous one");

endmodule
