module tb_pcp_rwave #(
    parameter int unsigned SPACING = 128,
    parameter bit CHECK_FILTER = 1'b0,
    parameter bit CHECK_DETECT = 1'b1,
    parameter int unsigned REFRACTORY = 762939,
    parameter int MAX_SAMPLES = 80000,
    parameter int MAX_BEATS = 200
);
  import pcp_pkg::*;
  import pcp_rwave_pkg::*;
  import pcp_tb_pkg::*;

  // sample clock of 2 kSPS in scanner LSBs, 16 fraction bits, a little off nominal
  localparam longint unsigned PERIOD = 64'd8192000032768;
  localparam longint unsigned STAMP_BASE = 64'd123456789;
  localparam real LSB_PER_SAMPLE = real'(PERIOD) / 65536.0;
  localparam real MS = 250000000.0;
  localparam real MATCH_SPAN = 75.0 * MS;
  localparam real LATENCY_SAMPLES = 265.0;
  localparam longint LATENCY_CLOCKS = 512;
  // the filter's limit per sample, and the clocks from the declaring band sample to the
  // r-wave within the detection latency
  localparam longint FILTER_CLOCKS = 110;
  localparam longint DECLARE_CLOCKS = 256;

  logic clk, clk_rst_n, rst_n;
  logic restart;
  ecg_sample_t sample;
  logic sample_valid;
  ecg_filtered_t filtered;
  logic filtered_valid;
  r_settings_t settings;
  logic rwave_valid, leadoff_valid, template_valid;
  time_t rwave_time, leadoff_time;
  logic [1:0][31:0] counts;

  pcp_tb_clk #(
      .MAX_CYCLES(MAX_SAMPLES * SPACING + 100000)
  ) u_clk (
      .o_clk  (clk),
      .o_rst_n(clk_rst_n)
  );
  assign rst_n = clk_rst_n;

  pcp_rwave_filter u_filter (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_restart       (restart),
      .i_sample        (sample),
      .i_sample_valid  (sample_valid),
      .i_leadoff_level (settings.leadoff_level),
      .o_filtered      (filtered),
      .o_filtered_valid(filtered_valid)
  );

  pcp_rwave_detector dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_restart       (restart),
      .i_filtered      (filtered),
      .i_filtered_valid(filtered_valid),
      .i_settings      (settings),
      .o_rwave_valid   (rwave_valid),
      .o_rwave_time    (rwave_time),
      .o_leadoff_valid (leadoff_valid),
      .o_leadoff_time  (leadoff_time),
      .o_template_valid(template_valid),
      .o_counts        (counts)
  );

  // stimulus and truth
  string folder;
  int n_samples, n_beats;
  logic [23:0] codes[MAX_SAMPLES];
  logic [1:0] flags[MAX_SAMPLES];
  real beat_pos[MAX_BEATS];
  bit beat_required[MAX_BEATS];
  int beat_hits[MAX_BEATS];
  real full_ref[MAX_SAMPLES];
  real band_ref[MAX_SAMPLES];
  real full_bound, band_bound;

  function automatic time_t stamp_of(longint index);
    logic [127:0] product;
    product = 128'(index) * 128'(PERIOD);
    return time_t'(STAMP_BASE + 64'(product >> 16));
  endfunction

  function automatic real signed_lsb(time_t a, time_t b);
    time_t diff;
    diff = a - b;
    if (diff[TIME_W-1]) return -real'(~diff + 1'b1);
    return real'(diff);
  endfunction

  task automatic load();
    int fd, code;
    int value, flag, required;
    real pos, full_value, band_value;
    string kind;
    fd = $fopen({folder, "/stim.txt"}, "r");
    if (fd == 0) $fatal(1, "no stimulus in %s", folder);
    code = $fscanf(fd, "%d\n", n_samples);
    for (int i = 0; i < n_samples; i++) begin
      code = $fscanf(fd, "%h %d\n", value, flag);
      if (code != 2) $fatal(1, "stimulus line %0d unreadable", i);
      codes[i] = 24'(value);
      flags[i] = 2'(flag);
    end
    $fclose(fd);
    fd = $fopen({folder, "/truth.txt"}, "r");
    if (fd == 0) $fatal(1, "no truth in %s", folder);
    code = $fscanf(fd, "%d\n", n_beats);
    for (int i = 0; i < n_beats; i++) begin
      code = $fscanf(fd, "%f %d %s\n", pos, required, kind);
      if (code != 3) $fatal(1, "truth line %0d unreadable", i);
      beat_pos[i] = pos;
      beat_required[i] = (required != 0);
      beat_hits[i] = 0;
    end
    $fclose(fd);
    if (CHECK_FILTER) begin
      fd = $fopen({folder, "/ref.txt"}, "r");
      if (fd == 0) $fatal(1, "no filter reference in %s", folder);
      code = $fscanf(fd, "%f %f\n", full_bound, band_bound);
      for (int i = 0; i < n_samples; i++) begin
        code = $fscanf(fd, "%f %f\n", full_value, band_value);
        if (code != 2) $fatal(1, "reference line %0d unreadable", i);
        full_ref[i] = full_value;
        band_ref[i] = band_value;
      end
      $fclose(fd);
    end
  endtask

  always_comb begin
    settings = '0;
    settings.refractory = coarse_t'(REFRACTORY);
    settings.detect_threshold = 16'h8000;
    settings.detect_adapt = 8'd160;
    settings.learn_threshold = 8'd128;
    settings.leadoff_level = 24'd65536;
    settings.leadoff_time = 16'd200;
    settings.leadoff_recover = 16'd1000;
  end

  // samples, one every SPACING clocks
  int sent;
  bit done_sending;
  longint cycle;
  longint sent_cycle[MAX_SAMPLES];
  initial cycle = 0;
  always @(posedge clk) cycle++;
  initial begin
    if (!$value$plusargs("vectors=%s", folder)) $fatal(1, "no +vectors= given");
    load();
    restart = 1'b0;
    sample = '0;
    sample_valid = 1'b0;
    sent = 0;
    done_sending = 1'b0;
    wait (rst_n);
    @(posedge clk);
    restart <= 1'b1;
    @(posedge clk);
    restart <= 1'b0;
    repeat (10) @(posedge clk);
    for (int i = 0; i < n_samples; i++) begin
      sample.value   <= codes[i];
      sample.index   <= ECG_INDEX_W'(i);
      sample.stamp   <= stamp_of(i);
      sample.period  <= ECG_PERIOD_W'(PERIOD);
      sample.missing <= flags[i][0];
      sample.leadoff <= flags[i][1];
      sample_valid   <= 1'b1;
      sent_cycle[i] = cycle;
      @(posedge clk);
      sample_valid <= 1'b0;
      sent = i + 1;
      repeat (SPACING - 1) @(posedge clk);
    end
    repeat (2000) @(posedge clk);
    done_sending = 1'b1;
  end

  // filter outputs against SciPy
  int record;
  real full_hist[MAX_SAMPLES];
  int last_band_record;
  real worst_full, worst_band;
  initial begin
    record = 0;
    worst_full = 0.0;
    worst_band = 0.0;
  end
  always @(posedge clk) begin
    if (rst_n && filtered_valid) begin
      if (CHECK_FILTER) begin
        real err;
        err = real'(filtered.full) - full_ref[record];
        if (err < 0) err = -err;
        if (err > worst_full) worst_full = err;
        check(err <= full_bound, $sformatf(
              "sample %0d: full %0d, SciPy %f", record, filtered.full, full_ref[record]));
        check(filtered.band_valid == (record % DECIMATE == DECIMATE - 1), $sformatf(
              "sample %0d: band_valid %0b", record, filtered.band_valid));
        if (filtered.band_valid) begin
          err = real'(filtered.band) - band_ref[record];
          if (err < 0) err = -err;
          if (err > worst_band) worst_band = err;
          check(err <= band_bound, $sformatf(
                "sample %0d: band %0d, SciPy %f", record, filtered.band, band_ref[record]));
        end
      end
      check(filtered.sample.index == ECG_INDEX_W'(record), $sformatf(
            "record %0d carries sample %0d", record, filtered.sample.index));
      full_hist[record] = real'(filtered.full);
      if (filtered.band_valid) last_band_record = record;
      record++;
    end
  end

  // clocks through the filter and the detector
  longint band_record_cycle;
  int timed_records, band_record_sample;
  longint filter_band_max, filter_other_max, judged_max, rwave_max, declare_max;
  initial begin
    band_record_cycle = 0;
    timed_records = 0;
    band_record_sample = 0;
    filter_band_max = 0;
    filter_other_max = 0;
    judged_max = 0;
    rwave_max = 0;
    declare_max = 0;
  end
  always @(posedge clk) begin
    if (rst_n && !restart) begin
      if (filtered_valid) begin
        longint clocks;
        clocks = cycle - sent_cycle[timed_records];
        check(clocks <= FILTER_CLOCKS, $sformatf(
              "sample %0d filtered in %0d clocks", timed_records, clocks));
        if (filtered.band_valid) begin
          if (clocks > filter_band_max) filter_band_max = clocks;
          band_record_cycle  = cycle;
          band_record_sample = timed_records;
        end else if (clocks > filter_other_max) begin
          filter_other_max = clocks;
        end
        timed_records++;
      end
      if (dut.decide_r && cycle - band_record_cycle > judged_max) begin
        judged_max = cycle - band_record_cycle;
      end
      if (rwave_valid) begin
        longint clocks;
        if (cycle - band_record_cycle > rwave_max) rwave_max = cycle - band_record_cycle;
        clocks = cycle - sent_cycle[band_record_sample];
        if (clocks > declare_max) declare_max = clocks;
        check(clocks <= DECLARE_CLOCKS, $sformatf(
              "r-wave %0d clocks after its declaring sample %0d", clocks, band_record_sample));
      end
    end
  end

  // correlation terms and metric decisions against the testbench's own sums
  int  band_count;
  real metric_at  [MAX_SAMPLES/4];
  int above_count, decided, strong_count;
  localparam real STRONG = real'(STRONG_METRIC) / 65536.0;
  initial begin
    band_count = 0;
    strong_count = 0;
    above_count = 0;
    decided = 0;
  end
  always @(posedge clk) begin
    if (!rst_n || restart) begin
    end else begin
      if (dut.u_ncc.i_band_valid) band_count++;
      if (dut.u_ncc.o_done) begin
        longint energy, cross_sum;
        energy = 0;
        cross_sum = 0;
        for (int i = 0; i < NCC_TAPS; i++) begin
          longint x;
          x = longint'(dut.u_ncc.line_r[i]);
          energy += x * x;
        end
        if (template_valid) begin
          for (int i = 0; i < NCC_TAPS; i++) begin
            longint x, t;
            x = longint'(dut.u_ncc.line_r[NCC_TAPS-1-i]);
            t = longint'(dut.u_ncc.learn_sum_r[i]) >>> dut.u_ncc.template_shift_r;
            cross_sum += x * t;
          end
          check(longint'(dut.u_ncc.o_cross) == cross_sum, $sformatf(
                "band %0d: cross %0d, expected %0d", band_count, dut.u_ncc.o_cross, cross_sum));
        end
        check(longint'(dut.u_ncc.o_energy) == energy, $sformatf(
              "band %0d: energy %0d, expected %0d", band_count, dut.u_ncc.o_energy, energy));
      end
      if (dut.u_ncc.o_template_done) begin
        longint t_energy;
        t_energy = 0;
        for (int i = 0; i < NCC_TAPS; i++) begin
          longint t;
          t = longint'(dut.u_ncc.learn_sum_r[i]) >>> dut.u_ncc.template_shift_r;
          check(t < 32768 && t >= -32768, $sformatf("template tap %0d is %0d", i, t));
          t_energy += t * t;
        end
        check(longint'(dut.u_ncc.o_template_energy) == t_energy, "template energy");
      end
      if (dut.u_metric.o_done) begin
        real c, e, t, m, level;
        bit expect_above;
        c = real'(dut.u_metric.i_cross);
        e = real'(dut.u_metric.i_energy);
        t = real'(dut.u_metric.i_template_energy);
        m = (c > 0 && e > 0) ? c * c / (e * t) : 0.0;
        level = real'(dut.u_metric.i_threshold) / 65536.0;
        metric_at[band_count] = m;
        expect_above = (c > 0) && (m >= level);
        if (m < STRONG * (1.0 - 1e-5) || m > STRONG * (1.0 + 1e-5) || c <= 0) begin
          check(dut.u_metric.o_strong == ((c > 0) && (m >= STRONG)), $sformatf(
                "band %0d: metric %f, design says strong %0b", band_count, m, dut.u_metric.o_strong
                ));
          if (dut.u_metric.o_strong) strong_count++;
        end
        // ties within the mantissa rounding are not judged
        if (m < level * (1.0 - 1e-5) || m > level * (1.0 + 1e-5) || c <= 0) begin
          check(dut.u_metric.o_above == expect_above, $sformatf(
                "band %0d: metric %f, level %f, design says above %0b",
                band_count,
                m,
                level,
                dut.u_metric.o_above
                ));
          decided++;
        end
        if (dut.u_metric.o_above) above_count++;
      end
      if (dut.div_done) begin
        real m;
        int  expected;
        m = metric_at[band_count-SEARCH_HOLD];
        expected = (m >= 1.0) ? 65535 : int'($floor(m * 65536.0));
        check(int'(dut.peak_value) >= expected - 1 && int'(dut.peak_value) <= expected + 1,
              $sformatf("declared metric %0d, expected %0d", dut.peak_value, expected));
      end
    end
  end

  // the refinement rule of the specification on the filter's own outputs: the hum sums
  // 200 to 210 records before the declaring band record less the baseline through the
  // sums 13 and 397 records before it, the largest of entries 1 to 9, a parabola through
  // it and its neighbours, and the lag with the filter delays removed
  int refined;
  task automatic check_refinement();
    int n, best;
    real rise, newer, older, peak, curve, delta, lag, expected;
    real level[WINDOW_LEN];
    n = last_band_record;
    if (n < SLOPE_OLD_LAG) return;
    rise = full_hist[n-SLOPE_NEW_LAG] - full_hist[n-SLOPE_OLD_LAG];
    for (int j = 0; j < WINDOW_LEN; j++) begin
      level[j] = $floor((2.0 * SLOPE_SPAN * full_hist[n-WINDOW_READ_LAG-j] + real'(j) * rise) /
                        real'(64'd1 << LEVEL_SHIFT));
    end
    best = 1;
    for (int j = 2; j <= WINDOW_LEN - 2; j++) begin
      if (level[j] > level[best]) best = j;
    end
    newer = level[best-1];
    peak  = level[best];
    older = level[best+1];
    curve = 2.0 * peak - newer - older;
    delta = (curve > 0.0) ? (newer - older) / (2.0 * curve) : 0.0;
    if (delta > 0.5) delta = 0.5;
    if (delta < -0.5) delta = -0.5;
    lag = 255.5 + real'(best) - delta;
    expected = signed_lsb(stamp_of(n), time_t'(STAMP_BASE)) - lag * LSB_PER_SAMPLE;
    check((signed_lsb(rwave_time, time_t'(STAMP_BASE)
          ) - expected) / LSB_PER_SAMPLE < 2.0 / 1024.0 && (expected - signed_lsb(
          rwave_time, time_t'(STAMP_BASE))) / LSB_PER_SAMPLE < 2.0 / 1024.0, $sformatf(
          "r-wave at %0d, refinement of record %0d gives %f samples before it", rwave_time, n, lag
          ));
    refined++;
  endtask

  // r-waves against the true peaks
  int rwaves, within_ms, extras;
  real worst_ms;
  int  leadoffs;
  bit  lead_off_now;
  initial begin
    refined = 0;
    last_band_record = 0;
    rwaves = 0;
    within_ms = 0;
    extras = 0;
    worst_ms = 0.0;
    leadoffs = 0;
    lead_off_now = 1'b0;
  end
  always @(posedge clk) begin
    if (!rst_n || restart) begin
    end else begin
      if (sample_valid) begin
        if (sample.leadoff) lead_off_now = 1'b1;
        else lead_off_now = 1'b0;
      end
      if (leadoff_valid) begin
        int first, entries;
        first   = -1;
        entries = 0;
        for (int i = 0; i < n_samples && first < 0; i++) begin
          if (flags[i][1] && (i == 0 || !flags[i-1][1])) begin
            if (entries == leadoffs) first = i;
            entries++;
          end
        end
        leadoffs++;
        check(first >= 0 && leadoff_time == stamp_of(first), $sformatf(
              "lead-off %0d at %0d, expected the stamp of sample %0d", leadoffs, leadoff_time, first
              ));
      end
      if (rwave_valid) begin
        real best, err;
        int hit;
        best = 1.0e30;
        hit  = -1;
        check(!lead_off_now, "r-wave while the lead is off");
        for (int i = 0; i < n_beats; i++) begin
          real t;
          t   = real'(STAMP_BASE) + beat_pos[i] * LSB_PER_SAMPLE;
          err = signed_lsb(rwave_time, time_t'(longint'(t))) - (t - $floor(t));
          if ((err < 0 ? -err : err) < (best < 0 ? -best : best)) begin
            best = err;
            hit  = i;
          end
        end
        rwaves++;
        check_refinement();
        if (hit < 0 || (best < 0 ? -best : best) > MATCH_SPAN) begin
          extras++;
          check(1'b0, $sformatf("r-wave at %0d matches no beat", rwave_time));
        end else begin
          real ms;
          beat_hits[hit]++;
          ms = (best < 0 ? -best : best) / MS;
          if (ms > worst_ms) worst_ms = ms;
          if (ms <= 1.0) within_ms++;
          else $display("beat %0d (sample %f): r-wave %f ms off", hit, beat_pos[hit], best / MS);
          check(beat_hits[hit] == 1, $sformatf("beat %0d reported twice", hit));
          // latency: reported within LATENCY_CLOCKS of the arrival of the sample
          // LATENCY_SAMPLES after its R time
          begin
            int bound_sample;
            bound_sample = int'($ceil(signed_lsb(rwave_time, time_t'(STAMP_BASE)) / LSB_PER_SAMPLE +
                                      LATENCY_SAMPLES));
            if (bound_sample < sent) begin
              check(cycle - sent_cycle[bound_sample] <= LATENCY_CLOCKS, $sformatf(
                    "beat %0d reported %0d clocks after sample %0d",
                    hit,
                    cycle - sent_cycle[bound_sample],
                    bound_sample
                    ));
            end
          end
        end
      end
    end
  end

  // The closing counts are plusargs, not parameters, so that the tests share
  // one Verilator build: +min_rwaves, +min_leadoff, +relearn and +min_above.
  initial begin
    wait (done_sending);
    begin
      int required, found;
      int min_rwaves, min_leadoff, relearn, min_above;
      if (!$value$plusargs("min_rwaves=%d", min_rwaves)) min_rwaves = 0;
      if (!$value$plusargs("min_leadoff=%d", min_leadoff)) min_leadoff = 0;
      if (!$value$plusargs("relearn=%d", relearn)) relearn = 0;
      if (!$value$plusargs("min_above=%d", min_above)) min_above = 0;
      $display("closing counts: r-waves %0d, lead-offs %0d, relearn %0d, above %0d", min_rwaves,
               min_leadoff, relearn, min_above);
      required = 0;
      found = 0;
      for (int i = 0; i < n_beats; i++) begin
        if (beat_required[i]) begin
          required++;
          if (beat_hits[i] > 0) found++;
          else $display("missed beat %0d at sample %f", i, beat_pos[i]);
        end
      end
      $display("records %0d, r-waves %0d, required beats %0d, found %0d, extra %0d", record,
               rwaves, required, found, extras);
      $display("r-waves within 1 ms %0d of %0d, worst %f ms", within_ms, rwaves - extras, worst_ms);
      $display("refinements checked %0d", refined);
      $display(
          "filter clocks: band %0d, others %0d; band sample judged %0d clocks after its record",
          filter_band_max, filter_other_max, judged_max);
      $display("r-wave at most %0d clocks after its band record, %0d after its sample", rwave_max,
               declare_max);
      $display("metric decisions judged %0d, above %0d, strong %0d; lead-offs %0d; counts %0d %0d",
               decided, above_count, strong_count, leadoffs, counts[0], counts[1]);
      if (CHECK_FILTER)
        $display(
            "worst filter error: full %f (bound %f), band %f (bound %f)",
            worst_full,
            full_bound,
            worst_band,
            band_bound
        );
      check(record == n_samples, "every sample gave a filtered record");
      if (CHECK_DETECT) check(found == required, "every required beat reported");
      check(rwaves >= min_rwaves, $sformatf("at least %0d r-waves", min_rwaves));
      if (CHECK_DETECT)
        check(100 * within_ms >= 99 * (rwaves - extras), "99% of r-waves within 1 ms");
      check(counts[0] == rwaves, "RWAVES count");
      check(refined == rwaves, "every r-wave's refinement checked");
      check(leadoffs >= min_leadoff, "lead-off reports");
      check(int'(counts[1]) == relearn, "RELEARN count");
      check(above_count >= min_above, "metric above the threshold often enough");
      finish(1);
    end
  end

endmodule
