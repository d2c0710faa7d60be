module pcp_ecg_clockfit
  import pcp_pkg::*;
  import pcp_ecg_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_restart,

    input ecg_raw_t i_raw,
    input logic     i_raw_valid,

    output ecg_sample_t o_sample,
    output logic        o_sample_valid,

    // fit line for the missing-sample deadline
    output fit_line_t o_line,
    output logic      o_line_update,

    // latest sample for the registers
    output logic                     o_fit_valid,
    output logic  [ECG_PERIOD_W-1:0] o_fit_period,
    output time_t                    o_fit_time,
    output logic  [ ECG_INDEX_W-1:0] o_fit_index
);

  localparam int RAW_W = $bits(ecg_raw_t);
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  logic flush_n;

  // input queue
  /* verilator lint_off UNUSEDSIGNAL */
  logic [QUEUE_COUNT_W-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic queue_full;
  logic queue_empty;
  logic queue_pop;
  logic [RAW_W-1:0] queue_data;

  // window to moments
  logic sums_valid;
  logic sums_release;
  ecg_raw_t sums_sample;
  logic [COUNT_W-1:0] sums_count;
  logic [SU_W-1:0] sums_neg_u;
  logic [SUU_W-1:0] sums_uu;
  logic [SUM_W-1:0] sums_uy;
  logic [SUM_W-1:0] sums_y;
  logic [SUM_W-1:0] sums_newest;

  // moments to slope
  logic moments_valid;
  logic moments_release;
  ecg_raw_t moments_sample;
  logic [COUNT_W-1:0] moments_count;
  logic [SU_W-1:0] moments_neg_u;
  logic [DXX_W-1:0] moments_dxx;
  logic [SUM_W-1:0] moments_dxy;
  logic [SUM_W-ECG_PERIOD_FRAC_W-1:0] moments_sv;

  // slope to intercept
  logic slope_valid;
  logic slope_release;
  ecg_raw_t slope_sample;
  logic [COUNT_W-1:0] slope_count;
  logic [SU_W-1:0] slope_neg_u;
  logic [SUM_W-ECG_PERIOD_FRAC_W-1:0] slope_sv;
  logic [ECG_PERIOD_W-1:0] slope_period;

  assign flush_n = i_rst_n && !i_restart;

  // input queue
  // Bursts of up to three samples come when a read ends with missing or overrun samples
  // queued behind it, so the queue absorbs them while a fit is in progress.
  pcp_fifo #(
      .WIDTH(RAW_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(flush_n),
      .i_push (i_raw_valid),
      .i_data (i_raw),
      .o_full (queue_full),
      .i_pop  (queue_pop),
      .o_data (queue_data),
      .o_empty(queue_empty),
      .o_count(queue_count)
  );

  // stages
  pcp_ecg_fit_window u_window (
      .i_clk        (i_clk),
      .i_rst_n      (flush_n),
      .i_queue_head (ecg_raw_t'(queue_data)),
      .i_queue_empty(queue_empty),
      .o_queue_pop  (queue_pop),
      .o_valid      (sums_valid),
      .i_release    (sums_release),
      .o_sample     (sums_sample),
      .o_count      (sums_count),
      .o_neg_u      (sums_neg_u),
      .o_sum_uu     (sums_uu),
      .o_sum_uy     (sums_uy),
      .o_sum_y      (sums_y),
      .o_newest     (sums_newest)
  );

  pcp_ecg_fit_moments u_moments (
      .i_clk    (i_clk),
      .i_rst_n  (flush_n),
      .i_valid  (sums_valid),
      .o_release(sums_release),
      .i_sample (sums_sample),
      .i_count  (sums_count),
      .i_neg_u  (sums_neg_u),
      .i_sum_uu (sums_uu),
      .i_sum_uy (sums_uy),
      .i_sum_y  (sums_y),
      .i_newest (sums_newest),
      .o_valid  (moments_valid),
      .i_release(moments_release),
      .o_sample (moments_sample),
      .o_count  (moments_count),
      .o_neg_u  (moments_neg_u),
      .o_dxx    (moments_dxx),
      .o_dxy    (moments_dxy),
      .o_sv     (moments_sv)
  );

  pcp_ecg_fit_slope u_slope (
      .i_clk    (i_clk),
      .i_rst_n  (flush_n),
      .i_valid  (moments_valid),
      .o_release(moments_release),
      .i_sample (moments_sample),
      .i_count  (moments_count),
      .i_neg_u  (moments_neg_u),
      .i_dxx    (moments_dxx),
      .i_dxy    (moments_dxy),
      .i_sv     (moments_sv),
      .o_valid  (slope_valid),
      .i_release(slope_release),
      .o_sample (slope_sample),
      .o_count  (slope_count),
      .o_neg_u  (slope_neg_u),
      .o_sv     (slope_sv),
      .o_period (slope_period)
  );

  pcp_ecg_fit_intercept u_intercept (
      .i_clk         (i_clk),
      .i_rst_n       (flush_n),
      .i_valid       (slope_valid),
      .o_release     (slope_release),
      .i_sample      (slope_sample),
      .i_count       (slope_count),
      .i_neg_u       (slope_neg_u),
      .i_sv          (slope_sv),
      .i_period      (slope_period),
      .o_sample      (o_sample),
      .o_sample_valid(o_sample_valid),
      .o_line        (o_line),
      .o_line_update (o_line_update),
      .o_fit_valid   (o_fit_valid)
  );

  assign o_fit_period = o_sample.period;
  assign o_fit_time   = o_sample.stamp;
  assign o_fit_index  = o_sample.index;

  // assertions
`ifndef SYNTHESIS
  logic [ECG_INDEX_W-1:0] expected_index_r;
  logic seen_r;

  always_ff @(posedge i_clk) begin
    if (!flush_n) begin
      expected_index_r <= '0;
      seen_r           <= 1'b0;
    end else if (i_raw_valid) begin
      expected_index_r <= i_raw.index + 1'b1;
      seen_r           <= 1'b1;
    end
  end

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!flush_n) i_raw_valid |-> !queue_full)
  else $error("pcp_ecg_clockfit: sample arrived at a full queue");

  a_index_in_order :
  assert property (@(posedge i_clk) disable iff (!flush_n)
      i_raw_valid |-> (seen_r ? i_raw.index == expected_index_r : i_raw.index == '0))
  else $error("pcp_ecg_clockfit: sample index out of order");
`endif

endmodule
