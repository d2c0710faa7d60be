module pcp_beat_band
  import pcp_pkg::*;
  import pcp_beat_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  coarse_t                    i_median,
    input  logic                       i_median_valid,
    input  logic    [   PERCENT_W-2:0] i_below,
    input  logic    [   PERCENT_W-2:0] i_above,
    input  logic    [GATE_COUNT_W-1:0] i_gate_count,
    input  coarse_t                    i_expected,
    input  logic                       i_expected_valid,
    output coarse_t                    o_band_low,
    output coarse_t                    o_band_high,
    output logic                       o_band_ready,
    output logic    [GATE_RECIP_W-1:0] o_recip,
    output logic                       o_recip_ready
);

  localparam int PERCENT_DEN_W = PERCENT_W - 1;
  localparam logic [PERCENT_DEN_W-1:0] PERCENT_DEN = PERCENT_DEN_W'(BAND_PERCENT_MAX);
  localparam int FACTOR_W = PERCENT_W;
  localparam int FACTOR_STEP_W = $clog2(FACTOR_W + 1);

  typedef enum logic [2:0] {
    BAND_IDLE,
    BAND_PRODUCT,
    BAND_MULTIPLY,
    BAND_LOW,
    BAND_LOW_WAIT,
    BAND_HIGH_WAIT
  } band_state_e;

  typedef struct packed {
    coarse_t              median;
    logic [PERCENT_W-2:0] below;
    logic [PERCENT_W-2:0] above;
  } band_key_t;

  typedef struct packed {
    logic [GATE_COUNT_W-1:0] gate_count;
    coarse_t                 expected;
  } recip_key_t;

  // band limits
  band_state_e band_state_r, band_state_nxt;
  band_key_t band_key;
  band_key_t band_key_r, band_key_nxt;
  logic band_done_r, band_done_nxt;
  logic [BAND_NUM_W-1:0] low_num_r, low_num_nxt;
  logic [BAND_NUM_W-1:0] high_num_r, high_num_nxt;
  logic [FACTOR_W-1:0] low_factor_r, low_factor_nxt;
  logic [FACTOR_W-1:0] high_factor_r, high_factor_nxt;
  logic [FACTOR_STEP_W-1:0] factor_step_r, factor_step_nxt;
  logic [BAND_NUM_W-1:0] median_term;
  coarse_t band_low_r, band_low_nxt;
  coarse_t band_high_r, band_high_nxt;
  logic band_start;
  logic [BAND_NUM_W-1:0] band_num;
  logic band_busy;
  logic band_done;
  logic [BAND_NUM_W-1:0] band_quotient;
  logic [PERCENT_DEN_W-1:0] band_remainder;
  logic band_zero;
  logic [PERCENT_W-2:0] above;

  // gate reciprocal
  recip_key_t recip_key;
  recip_key_t recip_key_r;
  logic recip_done_r;
  logic recip_running_r;
  logic [GATE_RECIP_W-1:0] recip_r;
  logic recip_start;
  logic recip_busy;
  logic recip_done;
  logic [RECIP_NUM_W-1:0] recip_quotient;
  coarse_t recip_remainder;
  logic recip_zero;
  logic [GATE_RECIP_W-1:0] recip_value;

  // ABOVE of zero takes BELOW
  assign above = (i_above == '0) ? i_below : i_above;
  assign band_key = '{median: i_median, below: i_below, above: above};

  always_comb begin
    band_state_nxt = band_state_r;
    band_key_nxt = band_key_r;
    band_done_nxt = band_done_r;
    low_num_nxt = low_num_r;
    high_num_nxt = high_num_r;
    low_factor_nxt = low_factor_r;
    high_factor_nxt = high_factor_r;
    factor_step_nxt = factor_step_r;
    median_term = BAND_NUM_W'(band_key_r.median);
    band_low_nxt = band_low_r;
    band_high_nxt = band_high_r;
    band_start = 1'b0;
    band_num = low_num_r;

    unique case (band_state_r)
      BAND_IDLE: begin
        if (i_median_valid && !(band_done_r && (band_key_r == band_key))) begin
          band_key_nxt   = band_key;
          band_done_nxt  = 1'b0;
          band_state_nxt = BAND_PRODUCT;
        end
      end

      BAND_PRODUCT: begin
        low_factor_nxt = FACTOR_W'(PERCENT_DEN - PERCENT_DEN_W'(band_key_r.below));
        high_factor_nxt = {1'b0, PERCENT_DEN} + {1'b0, band_key_r.above};
        factor_step_nxt = FACTOR_STEP_W'(FACTOR_W);
        low_num_nxt = '0;
        high_num_nxt = '0;
        band_state_nxt = BAND_MULTIPLY;
      end

      // one factor bit per clock, most significant first
      BAND_MULTIPLY: begin
        low_num_nxt = {low_num_r[BAND_NUM_W-2:0], 1'b0} +
            (low_factor_r[FACTOR_W-1] ? median_term : '0);
        high_num_nxt = {high_num_r[BAND_NUM_W-2:0], 1'b0} +
            (high_factor_r[FACTOR_W-1] ? median_term : '0);
        low_factor_nxt = {low_factor_r[FACTOR_W-2:0], 1'b0};
        high_factor_nxt = {high_factor_r[FACTOR_W-2:0], 1'b0};
        factor_step_nxt = factor_step_r - 1'b1;
        if (factor_step_r == FACTOR_STEP_W'(1)) begin
          band_state_nxt = BAND_LOW;
        end
      end

      BAND_LOW: begin
        if (!band_busy) begin
          band_start = 1'b1;
          band_num = low_num_r;
          band_state_nxt = BAND_LOW_WAIT;
        end
      end

      BAND_LOW_WAIT: begin
        if (band_done) begin
          band_low_nxt   = band_quotient[COARSE_W-1:0];
          band_state_nxt = BAND_HIGH_WAIT;
        end
      end

      BAND_HIGH_WAIT: begin
        if (!band_busy && !band_done) begin
          band_start = 1'b1;
          band_num   = high_num_r;
        end
        if (band_done) begin
          band_high_nxt = (|band_quotient[BAND_NUM_W-1:COARSE_W]) ? '1 :
              band_quotient[COARSE_W-1:0];
          band_done_nxt = 1'b1;
          band_state_nxt = BAND_IDLE;
        end
      end

      default: begin
        band_state_nxt = BAND_IDLE;
      end
    endcase
  end

  pcp_divider #(
      .NUM_W(BAND_NUM_W),
      .DEN_W(PERCENT_DEN_W)
  ) u_band_divider (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (band_start),
      .i_num      (band_num),
      .i_den      (PERCENT_DEN),
      .o_busy     (band_busy),
      .o_done     (band_done),
      .o_quotient (band_quotient),
      .o_remainder(band_remainder),
      .o_div_zero (band_zero)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      band_state_r <= BAND_IDLE;
      band_key_r <= '0;
      band_done_r <= 1'b0;
      low_num_r <= '0;
      high_num_r <= '0;
      low_factor_r <= '0;
      high_factor_r <= '0;
      factor_step_r <= '0;
      band_low_r <= '0;
      band_high_r <= '0;
    end else begin
      band_state_r <= band_state_nxt;
      band_key_r <= band_key_nxt;
      band_done_r <= band_done_nxt;
      low_num_r <= low_num_nxt;
      high_num_r <= high_num_nxt;
      low_factor_r <= low_factor_nxt;
      high_factor_r <= high_factor_nxt;
      factor_step_r <= factor_step_nxt;
      band_low_r <= band_low_nxt;
      band_high_r <= band_high_nxt;
    end
  end

  // gate reciprocal of the settings and expected rr at the inputs
  assign recip_key = '{gate_count: i_gate_count, expected: i_expected};
  assign recip_start = i_expected_valid && !recip_running_r && !recip_busy &&
      !(recip_done_r && (recip_key_r == recip_key));

  pcp_divider #(
      .NUM_W(RECIP_NUM_W),
      .DEN_W(COARSE_W)
  ) u_recip_divider (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (recip_start),
      .i_num      ({i_gate_count, {GATE_RECIP_SHIFT{1'b0}}}),
      .i_den      (i_expected),
      .o_busy     (recip_busy),
      .o_done     (recip_done),
      .o_quotient (recip_quotient),
      .o_remainder(recip_remainder),
      .o_div_zero (recip_zero)
  );

  // a zero or illegal expected rr saturates the reciprocal
  assign recip_value = (recip_zero || (|recip_quotient[RECIP_NUM_W-1:GATE_RECIP_W])) ? '1 :
      recip_quotient[GATE_RECIP_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recip_key_r <= '0;
      recip_done_r <= 1'b0;
      recip_running_r <= 1'b0;
      recip_r <= '0;
    end else begin
      if (recip_start) begin
        recip_key_r <= recip_key;
        recip_done_r <= 1'b0;
        recip_running_r <= 1'b1;
      end
      if (recip_done) begin
        recip_r <= recip_value;
        recip_done_r <= 1'b1;
        recip_running_r <= 1'b0;
      end
    end
  end

  assign o_band_low = band_low_r;
  assign o_band_high = band_high_r;
  assign o_band_ready = i_median_valid && band_done_r && (band_key_r == band_key);
  assign o_recip = recip_r;
  assign o_recip_ready = i_expected_valid && recip_done_r && (recip_key_r == recip_key);

  // the band divisor is a constant
  logic unused_bits;
  assign unused_bits = ^{band_remainder, band_zero, recip_remainder};

`ifndef SYNTHESIS
  a_band_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) band_start |-> !band_busy)
  else $error("pcp_beat_band: band divide started while busy");

  a_recip_done_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) recip_done |-> recip_running_r)
  else $error("pcp_beat_band: reciprocal done without a divide");
`endif

endmodule
