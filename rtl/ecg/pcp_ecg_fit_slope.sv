module pcp_ecg_fit_slope
  import pcp_pkg::*;
  import pcp_ecg_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Dxx, Dxy and Sv from the moments
    input  logic                                   i_valid,
    output logic                                   o_release,
    input  ecg_raw_t                               i_sample,
    input  logic     [                COUNT_W-1:0] i_count,
    input  logic     [                   SU_W-1:0] i_neg_u,
    input  logic     [                  DXX_W-1:0] i_dxx,
    input  logic     [                  SUM_W-1:0] i_dxy,
    input  logic     [SUM_W-ECG_PERIOD_FRAC_W-1:0] i_sv,

    // slope, towards the intercept
    output logic                                   o_valid,
    input  logic                                   i_release,
    output ecg_raw_t                               o_sample,
    output logic     [                COUNT_W-1:0] o_count,
    output logic     [                   SU_W-1:0] o_neg_u,
    output logic     [SUM_W-ECG_PERIOD_FRAC_W-1:0] o_sv,
    output logic     [           ECG_PERIOD_W-1:0] o_period
);

  localparam int SLOPE_CHUNK_W = 24;
  localparam int SLOPE_TOP_W = SLOPE_NUM_W - 3 * SLOPE_CHUNK_W;

  typedef enum logic [2:0] {
    S_IDLE,
    S_NUMBER,
    S_START,
    S_DIVIDE,
    S_DONE
  } slope_state_e;

  // the busy output of the divider repeats what the states know
  /* verilator lint_off UNUSEDSIGNAL */
  logic slope_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  slope_state_e slope_state_r;
  logic [ECG_PERIOD_W-1:0] slope_period_r;
  logic [DXY_LIMIT_W-1:0] dxy_limited;
  logic slope_start;
  logic [SLOPE_NUM_W-1:0] slope_base;
  logic [SLOPE_NUM_W-1:0] slope_addend;
  logic [SLOPE_NUM_W-1:0] slope_num_r;
  logic [1:0] slope_chunk_r;
  logic slope_carry_r;
  logic [SLOPE_DEN_W-1:0] slope_den;
  logic slope_done;
  logic [ECG_PERIOD_W-1:0] slope_quotient;

  // towards the intercept
  logic offset_full_r;
  ecg_raw_t offset_sample_r;
  logic [COUNT_W-1:0] offset_count_r;
  logic [SU_W-1:0] offset_neg_u_r;
  logic [SUM_W-ECG_PERIOD_FRAC_W-1:0] offset_sv_r;
  logic [ECG_PERIOD_W-1:0] offset_period_r;

  // slope, rounded half up; a negative Dxy gives 0 and an oversized one saturates
  always_comb begin
    if (i_dxy[SUM_W-1]) begin
      dxy_limited = '0;
    end else if (i_dxy[SUM_W-2:DXY_LIMIT_W] != '0) begin
      dxy_limited = '1;
    end else begin
      dxy_limited = i_dxy[DXY_LIMIT_W-1:0];
    end
  end

  assign slope_base = {dxy_limited, (ECG_PERIOD_FRAC_W + 1)'(0)};
  assign slope_addend = SLOPE_NUM_W'(i_dxx);
  assign slope_den = {i_dxx[SLOPE_DEN_W-2:0], 1'b0};
  assign slope_start = (slope_state_r == S_START);

  pcp_ecg_slope_divider #(
      .NUM_W(SLOPE_NUM_W),
      .DEN_W(SLOPE_DEN_W),
      .QUO_W(ECG_PERIOD_W)
  ) u_slope_div (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (slope_start),
      .i_num     (slope_num_r),
      .i_den     (slope_den),
      .o_busy    (slope_busy),
      .o_done    (slope_done),
      .o_quotient(slope_quotient)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slope_state_r   <= S_IDLE;
      slope_num_r     <= '0;
      slope_chunk_r   <= '0;
      slope_carry_r   <= 1'b0;
      slope_period_r  <= '0;
      offset_full_r   <= 1'b0;
      offset_sample_r <= '0;
      offset_count_r  <= '0;
      offset_neg_u_r  <= '0;
      offset_sv_r     <= '0;
      offset_period_r <= '0;
    end else begin
      if (i_release) begin
        offset_full_r <= 1'b0;
      end

      case (slope_state_r)
        S_IDLE: begin
          if (i_valid) begin
            slope_period_r <= '0;
            slope_chunk_r  <= '0;
            slope_state_r  <= (!i_sample.missing && i_count >= COUNT_W'(2)) ? S_NUMBER : S_DONE;
          end
        end

        // numerator a quarter per clock, low quarter first
        S_NUMBER: begin
          slope_chunk_r <= slope_chunk_r + 1'b1;
          case (slope_chunk_r)
            2'd0: begin
              {slope_carry_r, slope_num_r[SLOPE_CHUNK_W-1:0]} <=
                  {1'b0, slope_base[SLOPE_CHUNK_W-1:0]} + {1'b0, slope_addend[SLOPE_CHUNK_W-1:0]};
            end
            2'd1: begin
              {slope_carry_r, slope_num_r[SLOPE_CHUNK_W+:SLOPE_CHUNK_W]} <=
                  {1'b0, slope_base[SLOPE_CHUNK_W+:SLOPE_CHUNK_W]} +
                  {1'b0, slope_addend[SLOPE_CHUNK_W+:SLOPE_CHUNK_W]} +
                  (SLOPE_CHUNK_W + 1)'(slope_carry_r);
            end
            2'd2: begin
              {slope_carry_r, slope_num_r[2*SLOPE_CHUNK_W+:SLOPE_CHUNK_W]} <=
                  {1'b0, slope_base[2*SLOPE_CHUNK_W+:SLOPE_CHUNK_W]} +
                  {1'b0, slope_addend[2*SLOPE_CHUNK_W+:SLOPE_CHUNK_W]} +
                  (SLOPE_CHUNK_W + 1)'(slope_carry_r);
            end
            default: begin
              slope_num_r[SLOPE_NUM_W-1:3*SLOPE_CHUNK_W] <=
                  slope_base[SLOPE_NUM_W-1:3*SLOPE_CHUNK_W] +
                  slope_addend[SLOPE_NUM_W-1:3*SLOPE_CHUNK_W] + SLOPE_TOP_W'(slope_carry_r);
              slope_state_r <= S_START;
            end
          endcase
        end

        S_START: slope_state_r <= S_DIVIDE;

        S_DIVIDE: begin
          if (slope_done) begin
            slope_period_r <= slope_quotient;
            slope_state_r  <= S_DONE;
          end
        end
        S_DONE: begin
          if (!offset_full_r) begin
            offset_full_r   <= 1'b1;
            offset_sample_r <= i_sample;
            offset_count_r  <= i_count;
            offset_neg_u_r  <= i_neg_u;
            offset_sv_r     <= i_sv;
            offset_period_r <= slope_period_r;
            slope_state_r   <= S_IDLE;
          end
        end
        default: slope_state_r <= S_IDLE;
      endcase
    end
  end

  assign o_release = (slope_state_r == S_DONE) && !offset_full_r;
  assign o_valid   = offset_full_r;
  assign o_sample  = offset_sample_r;
  assign o_count   = offset_count_r;
  assign o_neg_u   = offset_neg_u_r;
  assign o_sv      = offset_sv_r;
  assign o_period  = offset_period_r;

  // assertions
  a_dxx_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slope_start |-> i_dxx != '0 && i_dxx[DXX_W-1:SLOPE_DEN_W-1] == '0)
  else $error("pcp_ecg_fit_slope: Dxx zero or wider than the divider");

  a_start_with_moments :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slope_state_r != S_IDLE |-> i_valid)
  else $error("pcp_ecg_fit_slope: moments released while the slope was in use");

endmodule
