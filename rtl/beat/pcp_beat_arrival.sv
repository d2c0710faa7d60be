module pcp_beat_arrival
  import pcp_pkg::*;
  import pcp_beat_pkg::*;
(
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  logic           i_trigger_valid,
    input  time_t          i_trigger_time,
    input  logic           i_ecg_rwave_valid,
    input  time_t          i_ecg_rwave_time,
    input  logic           i_leadoff_valid,
    input  time_t          i_leadoff_time,
    input  logic           i_beat_source,
    input  coarse_t        i_refractory,
    input  logic           i_pending,
    output logic           o_rwave_valid,
    output time_t          o_rwave_time,
    output logic           o_rwave_source,
    output logic           o_rwave_pending,
    output logic           o_leadoff_valid,
    output time_t          o_leadoff_time,
    output logic    [31:0] o_refractory_count
);

  localparam int SETTLE_W = $clog2(RR_SETTLE + 1);
  localparam int GAP_TOP_W = TIME_W - COARSE_SHIFT - COARSE_W;

  // arrival, one clock, then the refractory check
  logic arrive_valid_r;
  time_t arrive_time_r;
  logic arrive_source_r;
  logic arrive_pending_r;
  logic [HALF_W-COARSE_SHIFT-1:0] arrive_low_r;
  logic arrive_borrow_r;
  coarse_t arrive_refractory_r;
  logic arrive_leadoff_r;
  time_t arrive_leadoff_time_r;
  logic [HALF_W:0] arrive_low;
  logic arrive_rwave;
  time_t arrive_rwave_time;

  // refractory state
  half_t gap_high;
  logic gap_before;
  logic too_close_time;
  logic too_close_clock;
  logic take;
  logic last_taken_valid_r;
  time_t last_taken_r;
  logic [SETTLE_W-1:0] settle_r;
  logic ignored_r;
  logic [31:0] refractory_count_r;

  // the active source; a lead-off counts only with the detector selected
  assign arrive_rwave = i_beat_source ? i_ecg_rwave_valid : i_trigger_valid;
  assign arrive_rwave_time = i_beat_source ? i_ecg_rwave_time : i_trigger_time;
  assign arrive_low = {1'b0, arrive_rwave_time[HALF_W-1:0]} - {1'b0, last_taken_r[HALF_W-1:0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arrive_valid_r <= 1'b0;
      arrive_time_r <= '0;
      arrive_source_r <= 1'b0;
      arrive_pending_r <= 1'b0;
      arrive_low_r <= '0;
      arrive_borrow_r <= 1'b0;
      arrive_refractory_r <= '0;
      arrive_leadoff_r <= 1'b0;
      arrive_leadoff_time_r <= '0;
    end else begin
      arrive_valid_r <= arrive_rwave;
      arrive_time_r <= arrive_rwave_time;
      arrive_source_r <= i_beat_source;
      arrive_pending_r <= i_pending;
      arrive_borrow_r <= arrive_low[HALF_W];
      arrive_low_r <= arrive_low[HALF_W-1:COARSE_SHIFT];
      arrive_refractory_r <= i_refractory;
      arrive_leadoff_r <= i_beat_source && i_leadoff_valid;
      arrive_leadoff_time_r <= i_leadoff_time;
    end
  end

  // refractory rules
  // The low half of the gap is taken against the last r-wave before this
  // clock's; an r-wave right behind a taken one fails the clock rule anyway.
  assign gap_high = arrive_time_r[TIME_W-1:HALF_W] - last_taken_r[TIME_W-1:HALF_W] -
      half_t'(arrive_borrow_r);
  // A gap with its top bit set is an r-wave timed before the last one taken,
  // and the time rule ignores it. An equal time fails the compare, because
  // REFRACTORY is at least 1.
  assign gap_before = gap_high[HALF_W-1];
  assign too_close_time = last_taken_valid_r && (gap_before ||
      ((gap_high[HALF_W-2:HALF_W-GAP_TOP_W] == '0) &&
      ({gap_high[HALF_W-GAP_TOP_W-1:0], arrive_low_r} < arrive_refractory_r)));
  assign too_close_clock = (settle_r < SETTLE_W'(RR_SETTLE));
  assign take = arrive_valid_r && !too_close_time && !too_close_clock;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_taken_valid_r <= 1'b0;
      last_taken_r <= '0;
      settle_r <= SETTLE_W'(RR_SETTLE);
      ignored_r <= 1'b0;
      refractory_count_r <= '0;
    end else begin
      if (take) begin
        last_taken_valid_r <= 1'b1;
        last_taken_r <= arrive_time_r;
        settle_r <= SETTLE_W'(1);
      end else if (too_close_clock) begin
        settle_r <= settle_r + 1'b1;
      end
      // counted a clock after the check, which fills its own clock
      ignored_r <= arrive_valid_r && !take;
      if (ignored_r) begin
        refractory_count_r <= refractory_count_r + 1'b1;
      end
    end
  end

  assign o_rwave_valid = take;
  assign o_rwave_time = arrive_time_r;
  assign o_rwave_source = arrive_source_r;
  assign o_rwave_pending = arrive_pending_r;
  assign o_leadoff_valid = arrive_leadoff_r;
  assign o_leadoff_time = arrive_leadoff_time_r;
  assign o_refractory_count = refractory_count_r;

  // the fraction of a coarse unit never decides the time rule
  logic unused_bits;
  assign unused_bits = ^arrive_low[COARSE_SHIFT-1:0];

`ifndef SYNTHESIS
  a_settle_saturates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) settle_r <= SETTLE_W'(RR_SETTLE))
  else $error("pcp_beat_arrival: settle count past RR_SETTLE");

  a_taken_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |=> !take)
  else $error("pcp_beat_arrival: r-waves taken in consecutive clocks");
`endif

endmodule
