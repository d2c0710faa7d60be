module pcp_rwave_detector
  import pcp_pkg::*;
  import pcp_rwave_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_restart,
    input  ecg_filtered_t             i_filtered,
    input  logic                      i_filtered_valid,
    input  r_settings_t               i_settings,
    output logic                      o_rwave_valid,
    output time_t                     o_rwave_time,
    output logic                      o_leadoff_valid,
    output time_t                     o_leadoff_time,
    output logic                      o_template_valid,
    output logic          [1:0][31:0] o_counts
);

  localparam int QUIET_W = $clog2(SETTLE + 1);
  localparam int SPAN_W = $clog2(LEARN_SPAN + 1);
  localparam int SILENT_W = $clog2(DECAY_SPAN + 1);
  localparam int HOLD_W = $clog2(SEARCH_HOLD + 1);
  localparam int DRAIN_W = $clog2(DRAIN + 1);
  localparam int BEATS_W = $clog2(LEARN_BEATS + 1);
  localparam int METRIC_W = 16;
  localparam int QUOTIENT_W = MANT_W + METRIC_W + 1;
  localparam int REF_W = WINDOW_ENERGY_W;
  localparam int REF_HALF_W = REF_W / 2;
  localparam int ENERGY_GATE_W = REF_W + ENERGY_GATE_SHIFT;
  localparam int ENERGY_GATE_HALF_W = ENERGY_GATE_W / 2;
  localparam int TIME_HALF_W = TIME_W / 2;
  localparam int PERIOD_HALF_W = ECG_PERIOD_W / 2;
  localparam int LAG_BITS = $clog2(CAND_LAG + 1);
  localparam int LAG_PART_W = PERIOD_HALF_W + LAG_BITS;
  localparam int CAND_SPAN_W = ECG_PERIOD_W + LAG_BITS;
  localparam int BLEND_DELAY = 3;
  localparam logic signed [VALUE_W:0] RAIL_HIGH = (VALUE_W + 1)'(2 ** (VALUE_W - 1) - 1);
  localparam logic signed [VALUE_W:0] RAIL_LOW = -(VALUE_W + 1)'(2 ** (VALUE_W - 1));

  typedef enum logic [1:0] {
    MODE_LEARN,
    MODE_BOOT,
    MODE_NCC
  } mode_t;

  // record state
  logic leadoff_r;
  logic [QUIET_W-1:0] quiet_r;
  logic [DRAIN_W-1:0] drain_r;
  time_t stamp_r;
  logic [ECG_PERIOD_W-1:0] period_r;
  logic band_pending_r;
  logic rail;
  logic signed [VALUE_W:0] sample_value;
  logic signed [VALUE_W:0] level;
  logic ready;

  // learning
  mode_t mode_r;
  logic [SPAN_W-1:0] span_r;
  value_t amplitude_r;
  logic [BEATS_W-1:0] beats_r;
  logic template_valid_r;
  logic [TEMPLATE_ENERGY_W-1:0] template_energy_r;
  logic learn_add_r, learn_close_r;

  // peak search
  logic cand_valid_r;
  logic [HOLD_W-1:0] hold_r;
  value_t cand_value_r;
  mag_t cand_square_r, cand_energy_r, cand_product_r;
  logic [WINDOW_ENERGY_W-1:0] cand_raw_energy_r;
  logic [METRIC_W-1:0] peak_metric_r;
  logic [REF_W-1:0] energy_ref_r;
  logic energy_ref_valid_r;
  logic last_valid_r;
  time_t last_time_r;
  logic decide_r;
  logic [SILENT_W-1:0] silent_r;
  logic declare_r;
  logic suppress_r;

  // submodules
  logic ncc_done, ncc_template_done, ncc_busy;
  logic signed [CROSS_W-1:0] ncc_cross;
  logic [WINDOW_ENERGY_W-1:0] ncc_energy;
  logic [TEMPLATE_ENERGY_W-1:0] ncc_template_energy;
  value_t ncc_lead;
  logic metric_start, metric_done, metric_above, metric_strong, metric_better;
  mag_t metric_square, metric_energy, metric_product;
  logic [15:0] threshold;
  logic [15:0] adapted;
  logic refine_start, refine_done, refine_busy;
  time_t refine_time;
  logic div_start, div_busy, div_done, div_zero;
  logic [QUOTIENT_W-1:0] div_num, div_quotient;
  logic [MANT_W-1:0] div_remainder;
  logic signed [EXP_W+1:0] metric_shift;
  logic [METRIC_W-1:0] peak_value;

  // candidate state
  time_t cand_time;
  time_t refractory_end;
  logic refractory_free;
  time_t guard_end;
  logic guard_free;
  logic boot_above, boot_better;
  logic tall_above, tall_far_above, amplitude_above;
  logic ncc_gate, ncc_floor, ncc_above;
  logic above, better;
  logic cand_ncc_r;
  logic armed_r;
  logic [31:0] rwaves_r, relearn_r;
  logic unused_bits;
  logic rwave_valid_r, leadoff_valid_r;
  time_t rwave_time_r, leadoff_time_r;
  logic [CAND_SPAN_W-1:ECG_PERIOD_FRAC_W] cand_span;

  // registered terms of the settings and state
  coarse_t refractory_r;
  logic [7:0] learn_threshold_r, detect_adapt_r;
  logic [15:0] detect_threshold_r;
  logic signed [VALUE_W+4:0] boot_low_r, boot_high_r;
  logic [31:0] boot_level_r;
  logic [15:0] threshold_r;
  logic boot_above_r, tall_above_r, tall_far_above_r, ncc_floor_r, boot_better_r;
  logic  recover_r;
  time_t recover_stamp_r;
  logic [LAG_PART_W-1:0] span_low_r, span_high_r;
  logic [TIME_HALF_W-1:0] cand_time_low_r, cand_time_high_r;
  logic cand_borrow_r;
  logic refractory_borrow_r, guard_borrow_r;
  logic [TIME_HALF_W-1:0] refractory_diff, guard_diff;

  // energy reference blend and gate
  logic [REF_W-1:0] ref_quarter, raw_quarter;
  logic [REF_HALF_W-1:0] keep_low_r, keep_high_r, blend_low_r, blend_high_r;
  logic keep_borrow_r, blend_carry_r;
  logic [REF_HALF_W:0] keep_low, blend_low;
  logic [REF_W-1:0] energy_blend;
  logic [BLEND_DELAY-1:0] declare_delay_r;
  logic energy_update;
  logic [ENERGY_GATE_W-1:0] gate_energy, gate_ref;
  logic gate_low_r, gate_high_above_r, gate_high_equal_r;

  // rails, as the front end judges lead-off
  assign sample_value = (VALUE_W + 1)'(i_filtered.sample.value);
  assign level = signed'((VALUE_W + 1)'(i_settings.leadoff_level));
  assign rail = (sample_value >= RAIL_HIGH - level) || (sample_value <= RAIL_LOW + level);
  // after the first rail sample, band samples whose candidate lies before it are still
  // judged, because the filters hold the last value off the rails
  assign ready = !leadoff_r && ((quiet_r == QUIET_W'(SETTLE)) || (drain_r != '0));

  pcp_rwave_ncc u_ncc (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_restart        (i_restart),
      .i_band_valid     (i_filtered_valid && i_filtered.band_valid),
      .i_band           (i_filtered.band),
      .i_learn_clear    (1'b0),
      .i_learn_add      (learn_add_r),
      .i_learn_negate   (1'b0),
      .i_learn_close    (learn_close_r),
      .o_done           (ncc_done),
      .o_cross          (ncc_cross),
      .o_energy         (ncc_energy),
      .o_lead           (ncc_lead),
      .o_template_done  (ncc_template_done),
      .o_template_energy(ncc_template_energy),
      .o_busy           (ncc_busy)
  );

  // The amplitude times a threshold digit is written as a sum of shifted
  // copies, which synthesis builds as an adder tree. As a signed multiply it
  // had the least margin of the detector inside pcp_top.
  function automatic logic signed [VALUE_W+4:0] times_nibble(value_t value, logic [3:0] nibble);
    logic signed [VALUE_W+4:0] wide;
    wide = (VALUE_W + 5)'(value);
    return (nibble[0] ? wide : '0) + (nibble[1] ? wide <<< 1 : '0) +
        (nibble[2] ? wide <<< 2 : '0) + (nibble[3] ? wide <<< 3 : '0);
  endfunction

  assign adapted   = 16'((24'(detect_adapt_r) * 24'(peak_metric_r)) >> 8);
  assign threshold = (adapted > detect_threshold_r) ? adapted : detect_threshold_r;

  // Settings are registered, and the terms taken from them and from the state a clock
  // later. They settle long before a band sample is judged, so only a change of the
  // settings in the last few clocks before a decision can be seen late.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      refractory_r       <= '0;
      learn_threshold_r  <= '0;
      detect_adapt_r     <= '0;
      detect_threshold_r <= '0;
      boot_low_r         <= '0;
      boot_high_r        <= '0;
      boot_level_r       <= '0;
      threshold_r        <= '0;
      recover_r          <= 1'b0;
      recover_stamp_r    <= '0;
    end else begin
      refractory_r       <= i_settings.refractory;
      learn_threshold_r  <= i_settings.learn_threshold;
      detect_adapt_r     <= i_settings.detect_adapt;
      detect_threshold_r <= i_settings.detect_threshold;
      boot_low_r         <= times_nibble(amplitude_r, learn_threshold_r[3:0]);
      boot_high_r        <= times_nibble(amplitude_r, learn_threshold_r[7:4]);
      boot_level_r       <= 32'(boot_low_r) + (32'(boot_high_r) << 4);
      threshold_r        <= threshold;
      recover_r          <= i_filtered_valid && !i_filtered.sample.leadoff && leadoff_r;
      recover_stamp_r    <= i_filtered.sample.stamp;
    end
  end

  // comparisons of the lead sample with the amplitude and the candidate
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      boot_above_r <= 1'b0;
      tall_above_r <= 1'b0;
      tall_far_above_r <= 1'b0;
      ncc_floor_r <= 1'b0;
      boot_better_r <= 1'b0;
    end else begin
      boot_above_r <= boot_above;
      tall_above_r <= tall_above;
      tall_far_above_r <= tall_far_above;
      ncc_floor_r <= ncc_floor;
      boot_better_r <= boot_better;
    end
  end
  assign metric_start = ncc_done && (mode_r == MODE_NCC);

  pcp_rwave_metric u_metric (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (metric_start),
      .i_cross          (ncc_cross),
      .i_energy         (ncc_energy),
      .i_template_energy(template_energy_r),
      .i_threshold      (threshold_r),
      .i_cand_square    (cand_square_r),
      .i_cand_energy    (cand_energy_r),
      .o_done           (metric_done),
      .o_above          (metric_above),
      .o_strong         (metric_strong),
      .o_better         (metric_better),
      .o_square         (metric_square),
      .o_energy         (metric_energy),
      .o_product        (metric_product)
  );

  // refractory, judged at the candidate's R sample
  // Every wide sum here is split into halves, the carry or borrow of the low half taken
  // by the high half a clock later. The terms change only at band records, reported
  // R-waves and lead-off recovery, and are settled long before the band sample is judged.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      span_low_r          <= '0;
      span_high_r         <= '0;
      cand_span           <= '0;
      cand_time_low_r     <= '0;
      cand_time_high_r    <= '0;
      cand_borrow_r       <= 1'b0;
      refractory_end      <= '0;
      refractory_borrow_r <= 1'b0;
      refractory_free     <= 1'b1;
      guard_end           <= '0;
      guard_borrow_r      <= 1'b0;
      guard_free          <= 1'b1;
    end else begin
      // the period is read only while a band record waits for its decision
      if (band_pending_r) begin
        span_low_r  <= LAG_PART_W'(period_r[PERIOD_HALF_W-1:0]) * LAG_PART_W'(CAND_LAG);
        span_high_r <= LAG_PART_W'(period_r[ECG_PERIOD_W-1:PERIOD_HALF_W]) * LAG_PART_W'(CAND_LAG);
      end
      cand_span <= {
        span_high_r + LAG_PART_W'(span_low_r[LAG_PART_W-1:PERIOD_HALF_W]),
        span_low_r[PERIOD_HALF_W-1:ECG_PERIOD_FRAC_W]
      };

      {cand_borrow_r, cand_time_low_r} <= {1'b0, stamp_r[TIME_HALF_W-1:0]} -
          {1'b0, cand_span[ECG_PERIOD_FRAC_W+:TIME_HALF_W]};
      cand_time_high_r <= stamp_r[TIME_W-1:TIME_HALF_W] -
          TIME_HALF_W'(cand_span[CAND_SPAN_W-1:ECG_PERIOD_FRAC_W+TIME_HALF_W]) -
          TIME_HALF_W'(cand_borrow_r);

      refractory_end <= last_time_r + (time_t'(refractory_r) << COARSE_SHIFT);
      refractory_borrow_r <= cand_time[TIME_HALF_W-1:0] < refractory_end[TIME_HALF_W-1:0];
      refractory_free <= !last_valid_r || !refractory_diff[TIME_HALF_W-1];
      // a tall t-wave lies inside the guard, where the amplitude condition is needed too
      guard_end <= last_time_r + (time_t'(refractory_r) << (COARSE_SHIFT + 1));
      guard_borrow_r <= cand_time[TIME_HALF_W-1:0] < guard_end[TIME_HALF_W-1:0];
      guard_free <= !last_valid_r || !guard_diff[TIME_HALF_W-1];
    end
  end

  assign cand_time = {cand_time_high_r, cand_time_low_r};
  assign refractory_diff = cand_time[TIME_W-1:TIME_HALF_W] - refractory_end[TIME_W-1:TIME_HALF_W] -
      TIME_HALF_W'(refractory_borrow_r);
  assign guard_diff = cand_time[TIME_W-1:TIME_HALF_W] - guard_end[TIME_W-1:TIME_HALF_W] -
      TIME_HALF_W'(guard_borrow_r);

  // energy reference blend, settled BLEND_DELAY clocks after its terms change, and
  // the energy gate in halves
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      keep_low_r        <= '0;
      keep_high_r       <= '0;
      keep_borrow_r     <= 1'b0;
      blend_low_r       <= '0;
      blend_high_r      <= '0;
      blend_carry_r     <= 1'b0;
      declare_delay_r   <= '0;
      gate_low_r        <= 1'b0;
      gate_high_above_r <= 1'b0;
      gate_high_equal_r <= 1'b0;
    end else begin
      keep_low_r <= keep_low[REF_HALF_W-1:0];
      keep_borrow_r <= keep_low[REF_HALF_W];
      keep_high_r       <= energy_ref_r[REF_W-1:REF_HALF_W] - ref_quarter[REF_W-1:REF_HALF_W] -
          REF_HALF_W'(keep_borrow_r);
      blend_low_r <= blend_low[REF_HALF_W-1:0];
      blend_carry_r <= blend_low[REF_HALF_W];
      blend_high_r <= keep_high_r + raw_quarter[REF_W-1:REF_HALF_W] + REF_HALF_W'(blend_carry_r);
      declare_delay_r <= {declare_delay_r[BLEND_DELAY-2:0], declare_r};
      gate_low_r <= gate_energy[ENERGY_GATE_HALF_W-1:0] >= gate_ref[ENERGY_GATE_HALF_W-1:0];
      gate_high_above_r <= gate_energy[ENERGY_GATE_W-1:ENERGY_GATE_HALF_W] > gate_ref[ENERGY_GATE_W-1:ENERGY_GATE_HALF_W];
      gate_high_equal_r <= gate_energy[ENERGY_GATE_W-1:ENERGY_GATE_HALF_W] == gate_ref[ENERGY_GATE_W-1:ENERGY_GATE_HALF_W];
    end
  end

  assign ref_quarter = energy_ref_r >> 2;
  assign raw_quarter = cand_raw_energy_r >> 2;
  assign keep_low = {1'b0, energy_ref_r[REF_HALF_W-1:0]} - {1'b0, ref_quarter[REF_HALF_W-1:0]};
  assign blend_low = {1'b0, keep_low_r} + {1'b0, raw_quarter[REF_HALF_W-1:0]};
  assign energy_blend = {blend_high_r, blend_low_r};
  assign energy_update = declare_delay_r[BLEND_DELAY-1];
  assign gate_energy = ENERGY_GATE_W'(ncc_energy) << ENERGY_GATE_SHIFT;
  assign gate_ref = ENERGY_GATE_W'(energy_ref_r);

  assign boot_above = !ncc_lead[VALUE_W-1] && (ncc_lead != '0) &&
      ((32'(unsigned'(ncc_lead)) << 8) >= boot_level_r);
  assign tall_above = !ncc_lead[VALUE_W-1] &&
      (((VALUE_W + 3)'(ncc_lead) <<< 2) >= (VALUE_W + 3)'(TALL_QUARTERS) * (VALUE_W + 3)'(amplitude_r));
  assign tall_far_above = !ncc_lead[VALUE_W-1] &&
      (((VALUE_W + 1)'(ncc_lead) <<< TALL_FAR_SHIFT) >= (VALUE_W + 1)'(amplitude_r));
  // away from the guard a lower amplitude suffices, so that an ectopic beat is not lost
  always_comb begin
    if (mode_r != MODE_NCC) amplitude_above = boot_above_r;
    else if (guard_free) amplitude_above = tall_far_above_r;
    else amplitude_above = tall_above_r;
  end
  assign boot_better = ncc_lead > cand_value_r;
  // the gate terms are settled before the metric is done
  assign ncc_gate = gate_high_above_r || (gate_high_equal_r && gate_low_r);
  assign ncc_floor = ((VALUE_W + LEAD_FLOOR_SHIFT)'(ncc_lead) <<< LEAD_FLOOR_SHIFT) >=
      (VALUE_W + LEAD_FLOOR_SHIFT)'(amplitude_r);
  // a metric of STRONG_METRIC or more needs no energy or amplitude gate, so a fall in
  // amplitude does not cost the next beat
  assign ncc_above = metric_above && ((ncc_gate && ncc_floor_r) || metric_strong);
  // past the bootstrap, a tall beat of another shape is still taken on its amplitude
  assign above = amplitude_above || ((mode_r == MODE_NCC) && ncc_above);
  always_comb begin
    if (mode_r != MODE_NCC) better = boot_better_r;
    else if (cand_ncc_r) better = ncc_above && metric_better;
    else better = ncc_above || boot_better_r;
  end

  assign refine_start = declare_r;

  pcp_rwave_refine u_refine (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_restart(i_restart),
      .i_record (i_filtered_valid),
      .i_band   (i_filtered.band_valid),
      .i_full   (i_filtered.full),
      .i_start  (refine_start),
      .i_negate (1'b0),
      .i_stamp  (stamp_r),
      .i_period (period_r),
      .o_done   (refine_done),
      .o_time   (refine_time),
      .o_busy   (refine_busy)
  );

  // metric of the declared peak, C^2 / (E T) as a fraction of 2^16
  assign metric_shift = (EXP_W + 2)'(cand_square_r.expo) - (EXP_W + 2)'(cand_product_r.expo) +
      (EXP_W + 2)'(METRIC_W);
  assign div_num = (metric_shift < 0) ? '0 : (QUOTIENT_W'(cand_square_r.mant) << metric_shift);
  assign div_start = declare_r && (mode_r == MODE_NCC) && cand_ncc_r;

  pcp_divider #(
      .NUM_W(QUOTIENT_W),
      .DEN_W(MANT_W)
  ) u_divider (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (div_start),
      .i_num      (div_num),
      .i_den      (cand_product_r.mant),
      .o_busy     (div_busy),
      .o_done     (div_done),
      .o_quotient (div_quotient),
      .o_remainder(div_remainder),
      .o_div_zero (div_zero)
  );

  assign peak_value = (div_zero || div_quotient > QUOTIENT_W'(2 ** METRIC_W - 1)) ?
      '1 : METRIC_W'(div_quotient);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      leadoff_r          <= 1'b0;
      quiet_r            <= '0;
      drain_r            <= '0;
      stamp_r            <= '0;
      period_r           <= '0;
      band_pending_r     <= 1'b0;
      mode_r             <= MODE_LEARN;
      span_r             <= '0;
      amplitude_r        <= value_t'(AMPLITUDE_START);
      beats_r            <= '0;
      template_valid_r   <= 1'b0;
      template_energy_r  <= '0;
      learn_add_r        <= 1'b0;
      learn_close_r      <= 1'b0;
      cand_valid_r       <= 1'b0;
      cand_ncc_r         <= 1'b0;
      armed_r            <= 1'b0;
      hold_r             <= '0;
      cand_value_r       <= '0;
      cand_square_r      <= '0;
      cand_energy_r      <= '0;
      cand_product_r     <= '0;
      cand_raw_energy_r  <= '0;
      peak_metric_r      <= '0;
      energy_ref_r       <= '0;
      energy_ref_valid_r <= 1'b0;
      last_valid_r       <= 1'b0;
      last_time_r        <= '0;
      decide_r           <= 1'b0;
      silent_r           <= '0;
      declare_r          <= 1'b0;
      suppress_r         <= 1'b0;
      rwaves_r           <= '0;
      relearn_r          <= '0;
      rwave_valid_r      <= 1'b0;
      rwave_time_r       <= '0;
      leadoff_valid_r    <= 1'b0;
      leadoff_time_r     <= '0;
    end else begin
      decide_r        <= 1'b0;
      declare_r       <= 1'b0;
      learn_add_r     <= 1'b0;
      learn_close_r   <= 1'b0;
      rwave_valid_r   <= 1'b0;
      leadoff_valid_r <= 1'b0;

      // every record
      if (i_filtered_valid) begin
        leadoff_r <= i_filtered.sample.leadoff;
        quiet_r   <= rail ? '0 : ((quiet_r == QUIET_W'(SETTLE)) ? quiet_r : quiet_r + 1'b1);
        if (rail && (quiet_r == QUIET_W'(SETTLE)) && !leadoff_r && (drain_r == '0)) begin
          drain_r <= DRAIN_W'(DRAIN);
        end else if (drain_r != '0) begin
          drain_r <= drain_r - 1'b1;
        end
        if (i_filtered.band_valid) begin
          stamp_r        <= i_filtered.sample.stamp;
          period_r       <= i_filtered.sample.period;
          band_pending_r <= 1'b1;
        end

        // lead-off entry: report it and drop what is under way
        if (i_filtered.sample.leadoff && !leadoff_r) begin
          leadoff_valid_r <= 1'b1;
          leadoff_time_r  <= i_filtered.sample.stamp;
          cand_valid_r    <= 1'b0;
          suppress_r      <= 1'b1;
        end

        // recovery: keep what was learned, take no peak from before the flag cleared
        if (!i_filtered.sample.leadoff && leadoff_r) begin
          relearn_r <= relearn_r + 1'b1;
          last_valid_r <= 1'b1;
          cand_valid_r <= 1'b0;
          silent_r <= '0;
          armed_r <= 1'b0;
        end
      end

      // the recovery time is set a clock later, from registered terms
      if (recover_r) last_time_r <= recover_stamp_r - (time_t'(refractory_r) << COARSE_SHIFT);

      // the band sample is judged once its sums are in
      if ((ncc_done && mode_r != MODE_NCC) || metric_done) begin
        decide_r       <= band_pending_r;
        band_pending_r <= 1'b0;
      end

      if (decide_r) begin
        if (!ready) begin
          cand_valid_r <= 1'b0;
        end else if (mode_r == MODE_LEARN) begin
          if (!ncc_lead[VALUE_W-1] && ncc_lead > amplitude_r) amplitude_r <= ncc_lead;
          span_r <= span_r + 1'b1;
          if (span_r == SPAN_W'(LEARN_SPAN - 1)) mode_r <= MODE_BOOT;
        end else if (!cand_valid_r) begin
          // a beat under way when learning ends is not taken, as its peak may have passed
          if (!above) armed_r <= 1'b1;
          if (refractory_free && above && armed_r && (guard_free || amplitude_above)) begin
            cand_valid_r      <= 1'b1;
            cand_ncc_r        <= (mode_r == MODE_NCC) && ncc_above;
            hold_r            <= '0;
            cand_value_r      <= ncc_lead;
            cand_square_r     <= metric_square;
            cand_energy_r     <= metric_energy;
            cand_product_r    <= metric_product;
            cand_raw_energy_r <= ncc_energy;
          end
        end else if (better) begin
          cand_ncc_r        <= (mode_r == MODE_NCC) && ncc_above;
          hold_r            <= '0;
          cand_value_r      <= ncc_lead;
          cand_square_r     <= metric_square;
          cand_energy_r     <= metric_energy;
          cand_product_r    <= metric_product;
          cand_raw_energy_r <= ncc_energy;
        end else if (hold_r == HOLD_W'(SEARCH_HOLD - 1)) begin
          cand_valid_r <= 1'b0;
          declare_r    <= 1'b1;
        end else begin
          hold_r <= hold_r + 1'b1;
        end
      end

      // without beats the references halve every DECAY_SPAN band samples, so a
      // drop in amplitude is followed within a few seconds
      if (decide_r && ready && mode_r != MODE_LEARN) begin
        if (silent_r == SILENT_W'(DECAY_SPAN - 1)) begin
          silent_r     <= '0;
          energy_ref_r <= energy_ref_r >> 1;
          amplitude_r  <= amplitude_r >>> 1;
        end else begin
          silent_r <= silent_r + 1'b1;
        end

        // a rise in amplitude is taken at once, so old-scale p waves stay below A
        if (!ncc_lead[VALUE_W-1] && ncc_lead > amplitude_r) amplitude_r <= ncc_lead;
      end

      // declared peak
      if (declare_r) begin
        silent_r <= '0;
        suppress_r <= 1'b0;
        amplitude_r <= amplitude_r - (amplitude_r >>> 2) + (cand_value_r >>> 2);
        if (mode_r == MODE_BOOT) begin
          learn_add_r <= 1'b1;
          beats_r     <= beats_r + 1'b1;
          if (beats_r == BEATS_W'(LEARN_BEATS - 1)) learn_close_r <= 1'b1;
        end
      end

      // the energy reference of the declared peak, once its blend has settled
      if (energy_update) begin
        energy_ref_valid_r <= 1'b1;
        energy_ref_r       <= energy_ref_valid_r ? energy_blend : cand_raw_energy_r;
      end

      if (ncc_template_done) begin
        template_energy_r <= ncc_template_energy;
        template_valid_r  <= 1'b1;
        peak_metric_r     <= '1;
        mode_r            <= MODE_NCC;
      end

      if (div_done) begin
        peak_metric_r <= peak_metric_r - (peak_metric_r >> 3) + (peak_value >> 3);
      end

      // reported R-wave
      if (refine_done && !suppress_r && !leadoff_r) begin
        rwave_valid_r <= 1'b1;
        rwave_time_r  <= refine_time;
        rwaves_r      <= rwaves_r + 1'b1;
        last_valid_r  <= 1'b1;
        last_time_r   <= refine_time;
      end
    end
  end

  assign unused_bits = ^{i_settings.beat_source, i_settings.trigger_latency, i_settings.gate_delay,
                        i_settings.gate_count, i_settings.band_mode, i_settings.rr_low,
                        i_settings.rr_high, i_settings.rr_nominal, i_settings.missed_limit,
                        i_settings.detect_latency, i_settings.band_below, i_settings.band_above,
                        i_settings.leadoff_time, i_settings.leadoff_recover, ncc_busy,
                        div_remainder, span_low_r[ECG_PERIOD_FRAC_W-1:0]};

  assign o_rwave_valid = rwave_valid_r;
  assign o_rwave_time = rwave_time_r;
  assign o_leadoff_valid = leadoff_valid_r;
  assign o_leadoff_time = leadoff_time_r;
  assign o_template_valid = template_valid_r;
  assign o_counts[0] = rwaves_r;
  assign o_counts[1] = relearn_r;

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_restart) declare_r |-> !refine_busy)
  else $error("pcp_rwave_detector: peak declared while the last one is refined");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_restart) div_start |-> !div_busy)
  else $error("pcp_rwave_detector: metric divide while busy");

`ifndef SYNTHESIS
  logic signed [VALUE_W+4:0] boot_low_expected_r, boot_high_expected_r;
  logic                      boot_expected_valid_r;

  always_ff @(posedge i_clk) begin
    boot_low_expected_r   <= amplitude_r * signed'({1'b0, learn_threshold_r[3:0]});
    boot_high_expected_r  <= amplitude_r * signed'({1'b0, learn_threshold_r[7:4]});
    boot_expected_valid_r <= i_rst_n && !i_restart;
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_restart) boot_expected_valid_r |->
                   boot_low_r == boot_low_expected_r && boot_high_r == boot_high_expected_r)
  else $error("pcp_rwave_detector: threshold digit products differ from the multiply");
`endif

endmodule
