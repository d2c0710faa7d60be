module tb_ecg_detect;

  import pcp_pkg::*;
  import pcp_reg_pkg::*;
  import pcp_tb_pkg::*;

  localparam int SAMPLE_CLOCKS = 128;
  localparam real LSB_PER_SECOND = 250.0e9;
  localparam real FS = 2000.0;
  localparam longint WRAP = 64'd1 << TIME_W;
  localparam int RAIL_HIGH = (1 << (ECG_SAMPLE_W - 1)) - 1;
  localparam int RAIL_LOW = -(1 << (ECG_SAMPLE_W - 1));

  logic clk;
  logic rst_n;

  pcp_tb_clk #(
      .MAX_CYCLES(200_000_000)
  ) clock (
      .o_clk  (clk),
      .o_rst_n(rst_n)
  );

  // design
  logic                      restart = 1'b0;
  ecg_sample_t               sample;
  logic                      sample_valid = 1'b0;
  ecg_filtered_t             filtered;
  logic                      filtered_valid;
  r_settings_t               settings;
  logic                      rwave_valid;
  time_t                     rwave_time;
  logic                      leadoff_valid;
  time_t                     leadoff_time;
  logic                      template_valid;
  logic          [1:0][31:0] detector_counts;

  pcp_rwave_filter filter (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_restart       (restart),
      .i_sample        (sample),
      .i_sample_valid  (sample_valid),
      .i_leadoff_level (settings.leadoff_level),
      .o_filtered      (filtered),
      .o_filtered_valid(filtered_valid)
  );

  pcp_rwave_detector detector (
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
      .o_counts        (detector_counts)
  );

  // settings at their reset values
  initial begin
    settings = '0;
    settings.beat_source = 1'b1;
    settings.trigger_latency = coarse_t'(TRIGGER_LATENCY_RESET);
    settings.gate_delay = coarse_t'(GATE_DELAY_RESET);
    settings.gate_count = GATE_COUNT_W'(GATE_COUNT_RESET);
    settings.band_mode = BAND_MODE_RESET[0];
    settings.rr_low = coarse_t'(RR_LOW_RESET);
    settings.rr_high = coarse_t'(RR_HIGH_RESET);
    settings.rr_nominal = coarse_t'(RR_NOMINAL_RESET);
    settings.missed_limit = coarse_t'(MISSED_LIMIT_RESET);
    settings.detect_latency = coarse_t'(DETECT_LATENCY_RESET);
    settings.band_below = 7'(BAND_PERCENT_RESET[7:0]);
    settings.band_above = 7'(BAND_PERCENT_RESET[7:0]);
    settings.refractory = coarse_t'(REFRACTORY_RESET);
    settings.detect_threshold = DETECT_THRESHOLD_RESET[15:0];
    settings.detect_adapt = DETECT_ADAPT_RESET[7:0];
    settings.learn_threshold = LEARN_THRESHOLD_RESET[7:0];
    settings.leadoff_level = LEADOFF_LEVEL_RESET[ECG_SAMPLE_W-1:0];
    settings.leadoff_time = LEADOFF_TIME_RESET[15:0];
    settings.leadoff_recover = LEADOFF_RECOVER_RESET[15:0];
  end

  // run state
  longint fed = -1;
  longint rwaves = 0;
  int det_fd;
  longint leadoff_expected[$];
  longint leadoff_seen[$];
  bit template_seen = 0;

  always @(posedge clk) begin
    if (rst_n && rwave_valid) begin
      rwaves++;
      $fdisplay(det_fd, "%0d %0d", rwave_time, fed);
    end
    if (rst_n && leadoff_valid) leadoff_seen.push_back(longint'(leadoff_time));
    if (rst_n && template_valid === 1'b1) template_seen = 1;
  end

  // seeds 5 to 8 repeat the events and clocks of seeds 1 to 4 on other waveforms
  function automatic int events_of(int seed);
    return (seed - 1) % 4 + 1;
  endfunction

  // events at fixed fractions of the run, so that shorter runs keep them
  function automatic string options_for(int seed, int beats);
    real span;
    span = real'(beats) * 60.0 / 72.0;
    case (events_of(
        seed
    ))
      1: return $sformatf("--step %.1f:10", 0.43 * span);
      2: return $sformatf("--leadoff %.1f:4 --step %.1f:0.1", 0.36 * span, 0.62 * span);
      3: return $sformatf("--tall-t 0.8 --step %.1f:10", 0.48 * span);
      default:
      return $sformatf(
          "--leadoff %.1f:3 --leadoff %.1f:2.5:- --step %.1f:10",
          0.29 * span,
          0.72 * span,
          0.53 * span
      );
    endcase
  endfunction

  function automatic real ppm_for(int seed);
    case (events_of(
        seed
    ))
      1: return 37.0;
      2: return -120.0;
      3: return 180.0;
      default: return -15.0;
    endcase
  endfunction

  // scanner time wraps in the middle of the runs of seeds 4 and 8
  function automatic longint t0_for(int seed, int beats);
    if (events_of(seed) == 4)
      return WRAP - longint'(0.48 * real'(beats) * 60.0 / 72.0 * LSB_PER_SECOND);
    return 64'd123_456_789_012 * longint'(seed);
  endfunction

  initial begin : main
    int seed;
    int beats;
    string outdir;
    string prefix;
    string command;
    int rc;
    int smp_fd;
    int value;
    real period_lsb;
    longint t0;
    logic [ECG_PERIOD_W-1:0] period_fixed;
    int rail_run;
    int clear_run;
    bit lead_off;

    if (!$value$plusargs("wave_seed=%d", seed)) seed = 1;
    if (!$value$plusargs("beats=%d", beats)) beats = 500;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = "build/ecg/detect";
    prefix = {outdir, "/wave"};
    void'($system({"mkdir -p ", outdir}));

    command = $sformatf(
        "python3 dv/ecg/ecg_wave.py --out %s --seed %0d --beats %0d --preset detect %s",
        prefix,
        seed,
        beats,
        options_for(
            seed, beats
        )
    );
    $display("%s", command);
    rc = $system(command);
    check(rc == 0, $sformatf("waveform generator exit %0d", rc));
    smp_fd = $fopen({prefix, ".smp"}, "r");
    check(smp_fd != 0, "sample file opened");
    det_fd = $fopen({prefix, ".det"}, "w");
    check(det_fd != 0, "detection file opened");
    if (rc != 0 || smp_fd == 0 || det_fd == 0) finish(1);

    // sample clock of the ADC on scanner time
    period_lsb = LSB_PER_SECOND / FS * (1.0 + ppm_for(seed) * 1.0e-6);
    period_fixed = ECG_PERIOD_W'(longint'(period_lsb * 65536.0));
    period_lsb = real'(period_fixed) / 65536.0;
    t0 = t0_for(seed, beats);
    $display("seed %0d: %0d beats, period %.4f LSB (%.1f ppm), first stamp %0d", seed, beats,
             period_lsb, ppm_for(seed), t0);

    wait (rst_n === 1'b1);
    repeat (4) @(posedge clk);
    restart <= 1'b1;
    @(posedge clk);
    restart <= 1'b0;
    repeat (SAMPLE_CLOCKS) @(posedge clk);

    rail_run  = 0;
    clear_run = 0;
    lead_off  = 0;
    while ($fscanf(
        smp_fd, "%d", value
    ) == 1) begin
      ecg_sample_t next;
      longint stamp;
      bit at_rail;
      fed++;
      stamp = (t0 + longint'(real'(fed) * period_lsb)) % WRAP;

      // lead-off state after this sample
      at_rail = value >= RAIL_HIGH - int'(settings.leadoff_level) ||
          value <= RAIL_LOW + int'(settings.leadoff_level);
      if (at_rail) begin
        rail_run++;
        clear_run = 0;
        if (!lead_off && rail_run >= int'(settings.leadoff_time)) begin
          lead_off = 1;
          leadoff_expected.push_back(stamp);
        end
      end else begin
        clear_run++;
        rail_run = 0;
        if (lead_off && clear_run >= int'(settings.leadoff_recover)) lead_off = 0;
      end

      next = '0;
      next.value = ECG_SAMPLE_W'(value);
      next.index = ECG_INDEX_W'(fed);
      next.stamp = time_t'(stamp);
      next.period = period_fixed;
      next.missing = 1'b0;
      next.leadoff = lead_off;
      sample <= next;
      sample_valid <= 1'b1;
      @(posedge clk);
      sample_valid <= 1'b0;
      repeat (SAMPLE_CLOCKS - 1) @(posedge clk);
    end
    $fclose(smp_fd);
    repeat (SAMPLE_CLOCKS * 4) @(posedge clk);
    $fclose(det_fd);
    $display("fed %0d samples, %0d R-waves reported", fed + 1, rwaves);

    // lead-off entries, each at the fitted time of the run's last rail sample
    check(leadoff_seen.size() == leadoff_expected.size(), $sformatf(
          "%0d lead-off reports, %0d entries", leadoff_seen.size(), leadoff_expected.size()));
    foreach (leadoff_expected[k])
    if (k < leadoff_seen.size())
      check(leadoff_seen[k] == leadoff_expected[k], $sformatf(
            "lead-off %0d at %0d, expected %0d", k, leadoff_seen[k], leadoff_expected[k]));
    check(template_seen, "template learned");
    check(longint'(detector_counts[0]) == rwaves, $sformatf(
          "RWAVES counter %0d, %0d reported", detector_counts[0], rwaves));

    // scoring against the truth
    command = $sformatf(
        "python3 dv/ecg/ecg_score.py --truth %s.truth --det %s.det --t0 %0d --period %.6f --leadoff-time %0d --leadoff-recover %0d",
        prefix,
        prefix,
        t0,
        period_lsb,
        settings.leadoff_time,
        settings.leadoff_recover
    );
    $display("%s", command);
    $fflush();
    rc = $system(command);
    check(rc == 0, $sformatf("detection targets (scorer exit %0d)", rc));
    finish(5);
  end

endmodule
