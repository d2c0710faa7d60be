module tb_ecg_frontend;

  import pcp_pkg::*;
  import pcp_reg_pkg::*;
  import pcp_tb_pkg::*;

  localparam int ADC_CLOCKS = 136;
  localparam logic [31:0] STEP = TIME_STEP_RESET;
  localparam int RAIL_HIGH = (1 << (ECG_SAMPLE_W - 1)) - 1;
  localparam int RAIL_LOW = -(1 << (ECG_SAMPLE_W - 1));

  logic clk;
  logic clock_rst_n;
  logic test_rst_n = 1'b1;
  logic rst_n;

  pcp_tb_clk #(
      .MAX_CYCLES(8_000_000)
  ) clock (
      .o_clk  (clk),
      .o_rst_n(clock_rst_n)
  );

  assign rst_n = clock_rst_n & test_rst_n;

  // local time: L(n) at edge n, counted from the first edge out of reset
  longint edge_next = 0;
  logic [63:0] step_sum = '0;
  time_t local_time = '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      edge_next  <= 0;
      step_sum   <= 64'(STEP);
      local_time <= '0;
    end else begin
      edge_next  <= edge_next + 1;
      step_sum   <= step_sum + 64'(STEP);
      local_time <= time_t'(step_sum >> 16);
    end
  end

  function automatic longint local_at(longint edge_n);
    return longint'((64'(edge_n) * 64'(STEP)) >> 16) % (64'd1 << TIME_W);
  endfunction

  // design
  logic enable = 1'b0;
  logic [7:0] spi_div = 8'd1;
  r_settings_t settings;
  logic sclk;
  logic cs_n;
  logic mosi;
  logic pin_sclk;
  logic pin_cs_n;
  logic pin_mosi;
  logic miso;
  logic drdy_n;
  pcp_ecg_pkg::fit_line_t line;
  logic line_update;
  ecg_raw_t raw;
  logic raw_valid;
  logic restart;
  logic leadoff;
  logic leadoff_event;
  logic idle;
  logic [3:0][31:0] counts;
  ecg_sample_t sample;
  logic sample_valid;
  logic fit_valid;
  logic [47:0] fit_period;
  time_t fit_time;
  logic [31:0] fit_index;

  pcp_ecg_frontend frontend (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_enable       (enable),
      .i_spi_div      (spi_div),
      .i_settings     (settings),
      .i_local_time   (local_time),
      .o_sclk         (sclk),
      .o_cs_n         (cs_n),
      .o_mosi         (mosi),
      .i_miso         (miso),
      .i_drdy_n       (drdy_n),
      .i_line         (line),
      .i_line_update  (line_update),
      .o_raw          (raw),
      .o_raw_valid    (raw_valid),
      .o_restart      (restart),
      .o_leadoff      (leadoff),
      .o_leadoff_event(leadoff_event),
      .o_idle         (idle),
      .o_counts       (counts)
  );

  pcp_ecg_clockfit clockfit (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_restart     (restart),
      .i_raw         (raw),
      .i_raw_valid   (raw_valid),
      .o_sample      (sample),
      .o_sample_valid(sample_valid),
      .o_line        (line),
      .o_line_update (line_update),
      .o_fit_valid   (fit_valid),
      .o_fit_period  (fit_period),
      .o_fit_time    (fit_time),
      .o_fit_index   (fit_index)
  );

  // the top level gates the SPI outputs with the reset input
  assign pin_sclk = sclk & rst_n;
  assign pin_cs_n = cs_n | ~rst_n;
  assign pin_mosi = mosi & rst_n;

  tb_ecg_adc adc (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_sclk  (pin_sclk),
      .i_cs_n  (pin_cs_n),
      .i_mosi  (pin_mosi),
      .o_miso  (miso),
      .o_drdy_n(drdy_n)
  );

  initial begin
    settings = '0;
    settings.leadoff_level = LEADOFF_LEVEL_RESET[ECG_SAMPLE_W-1:0];
    settings.leadoff_time = 16'd20;
    settings.leadoff_recover = 16'd40;
  end

  // pins seen at each edge: arrivals, frame starts and ends
  logic drdy_seen = 1'b1;
  logic cs_seen = 1'b1;
  longint arrival_of[longint];
  longint arrival_edges[$];
  longint arrival_list_index[$];
  longint data_rise[$];
  longint frame_fall[$];
  longint last_rise = -1;
  longint reading_arrival = -1;
  int overruns_expected = 0;
  int late_frames = 0;
  int frame_checks = 0;
  bit started = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      drdy_seen = 1'b1;
      cs_seen   = 1'b1;
      started   = 0;
      arrival_edges.delete();
      arrival_list_index.delete();
      data_rise.delete();
    end else begin
      longint n;
      n = edge_next;
      // an edge counts from the CS_N rise that ends START
      if (drdy_n === 1'b0 && drdy_seen === 1'b1 && started && enable) begin
        arrival_edges.push_back(n);
        arrival_list_index.push_back(adc.latest_index);
        arrival_of[adc.latest_index] = n;
      end
      drdy_seen = drdy_n;
      if (pin_cs_n === 1'b0 && cs_seen === 1'b1) frame_fall.push_back(n - 1);
      if (pin_cs_n === 1'b1 && cs_seen === 1'b0) begin
        if (adc.starts > 0 && !started && adc.bit_count == 8) started = 1;
        if (adc.bit_count == 24) data_rise.push_back(n - 1);
        last_rise = n - 1;
      end
      cs_seen = pin_cs_n;
    end
  end

  // samples leaving the front end and the clock fit
  ecg_raw_t raw_seen[$];
  longint raw_edge[$];
  ecg_sample_t fitted_seen[$];

  always @(posedge clk) begin
    if (rst_n && raw_valid) begin
      raw_seen.push_back(raw);
      raw_edge.push_back(edge_next);
    end
    if (rst_n && sample_valid) fitted_seen.push_back(sample);
  end

  // lead-off state by the rule, over timed samples
  int rail_run = 0;
  int clear_run = 0;
  bit lead_off = 0;

  function automatic bit next_leadoff(ecg_raw_t item);
    int value;
    bit at_rail;
    if (item.missing) return lead_off;
    value = int'(item.value);
    at_rail = value >= RAIL_HIGH - int'(settings.leadoff_level) ||
        value <= RAIL_LOW + int'(settings.leadoff_level);
    if (at_rail) begin
      rail_run++;
      clear_run = 0;
      if (!lead_off && rail_run >= int'(settings.leadoff_time)) begin
        lead_off = 1;
        rail_run = 0;
      end
    end else begin
      clear_run++;
      rail_run = 0;
      if (lead_off && clear_run >= int'(settings.leadoff_recover)) begin
        lead_off  = 0;
        clear_run = 0;
      end
    end
    return lead_off;
  endfunction

  // one enable: every raw sample against the ADC and the pins, then the fit inputs
  int arrivals_fd;
  int fitted_fd;
  bit overrun_of[longint];
  int run = 0;
  longint skipped_total = 0;

  task automatic check_run(longint skipped);
    logic signed [ECG_SAMPLE_W-1:0] previous;
    int index_errors;
    int value_errors;
    int arrival_errors;
    int flag_errors;
    int timed;
    previous = '0;
    index_errors = 0;
    value_errors = 0;
    arrival_errors = 0;
    flag_errors = 0;
    timed = 0;
    rail_run = 0;
    clear_run = 0;
    lead_off = 0;
    // overruns: an arrival after the one being read and three or more clocks before the CS_N
    // rise that ends its DATA frame
    begin
      int frame;
      frame = 0;
      overrun_of.delete();
      foreach (arrival_edges[a]) begin
        if (a == 0) continue;
        if (frame < data_rise.size() && arrival_edges[a] <= data_rise[frame] - 3) begin
          overrun_of[arrival_list_index[a]] = 1;
        end else begin
          frame++;
        end
      end
    end
    // a sample still waiting when ENABLE is cleared never leaves, and is not counted
    foreach (overrun_of[k]) if (k < raw_seen.size()) overruns_expected++;
    foreach (raw_seen[k]) begin
      ecg_raw_t item;
      bit expect_missing;
      item = raw_seen[k];
      if (longint'(item.index) != k) index_errors++;
      expect_missing = !adc.announced.exists(k) || !adc.announced[k] || !arrival_of.exists(k) ||
          overrun_of.exists(k);
      if (item.missing != expect_missing) begin
        flag_errors++;
        if (flag_errors <= 3)
          $display("sample %0d: missing flag %0d, expected %0d", k, item.missing, expect_missing);
      end
      item.missing = expect_missing;
      if (item.missing) begin
        if (item.value != previous) value_errors++;
      end else begin
        timed++;
        if (item.value != adc.value_of[k]) value_errors++;
        if (longint'(item.arrival) != local_at(arrival_of[k])) begin
          arrival_errors++;
          if (arrival_errors <= 3)
            $display(
                "sample %0d: arrival %0d, L(%0d) = %0d",
                k,
                item.arrival,
                arrival_of[k],
                local_at(
                    arrival_of[k]
                )
            );
        end
        $fdisplay(arrivals_fd, "%0d %0d %0d", run, k, local_at(arrival_of[k]));
        if (!adc.value_of.exists(k)) value_errors++;
      end
      if (item.leadoff != next_leadoff(item)) flag_errors++;
      previous = item.value;
    end
    foreach (fitted_seen[k])
      $fdisplay(
          fitted_fd,
          "%0d %0d %0d %0d",
          run,
          fitted_seen[k].index,
          fitted_seen[k].stamp,
          fitted_seen[k].period
      );
    check(index_errors == 0, $sformatf("run %0d: %0d samples out of index order", run, index_errors
          ));
    check(value_errors == 0, $sformatf("run %0d: %0d sample values differ", run, value_errors));
    check(arrival_errors == 0, $sformatf(
          "run %0d: %0d arrival times differ from L at the arrival edge", run, arrival_errors));
    check(flag_errors == 0, $sformatf(
          "run %0d: %0d missing or lead-off flags differ", run, flag_errors));
    check(
        fitted_seen.size() == raw_seen.size(), $sformatf(
        "run %0d: %0d samples into the clock fit, %0d out", run, raw_seen.size(), fitted_seen.size()
        ));
    $display("run %0d: %0d samples, %0d timed, %0d held back by the ADC", run, raw_seen.size(),
             timed, skipped);
    raw_seen.delete();
    raw_edge.delete();
    fitted_seen.delete();
    arrival_of.delete();
    arrival_edges.delete();
    arrival_list_index.delete();
    data_rise.delete();
    run++;
  endtask

  // a front end that sends no START frame ends the test at once
  task automatic set_enable(bit value);
    int starts;
    starts = adc.starts;
    @(posedge clk);
    enable <= value;
    if (value) begin
      started = 0;
      for (int k = 0; k < 2000 && adc.starts == starts; k++) @(posedge clk);
      check(adc.starts == starts + 1, "START frame when ENABLE is set");
      if (adc.starts == starts) finish(1);
    end
  endtask

  task automatic stop_and_check(longint skipped);
    set_enable(0);
    for (int k = 0; k < 20000 && !(idle === 1'b1); k++) @(posedge clk);
    check(idle === 1'b1, "front end idle after ENABLE cleared");
    repeat (600) @(posedge clk);
    check_run(skipped);
  endtask

  initial begin : main
    string outdir;
    string command;
    int rc;
    int stops;
    int missing_expected;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = "build/ecg/frontend";
    void'($system({"mkdir -p ", outdir}));
    arrivals_fd = $fopen({outdir, "/arrivals.txt"}, "w");
    fitted_fd = $fopen({outdir, "/fitted.txt"}, "w");
    adc.period_ns = 15.625 * ADC_CLOCKS;
    adc.offset_ppm = -200.0;
    adc.drift_ppm = 0.6;
    adc.jitter_ns = 12.0;
    for (int k = 0; k < 40000; k++) adc.push_sample(24'($urandom_range(400000)) - 24'd200000);

    wait (rst_n === 1'b1);
    repeat (4) @(posedge clk);
    check(idle === 1'b1, "front end idle after reset");

    // run 0: 21,000 samples at SPI_DIV 1 with held-back samples, a gap and lead-offs
    adc.spi_div = 1;
    spi_div = 8'd1;
    adc.skip(600);
    adc.skip(4100);
    for (int k = 0; k < 30; k++) adc.skip(9000 + k);
    adc.skip(15000);
    set_enable(1);
    while (adc.index_next < 12000) @(posedge clk);
    adc.lead_off(60, 1);
    while (adc.index_next < 12400) @(posedge clk);
    adc.lead_off(int'(settings.leadoff_time) - 1, 0);
    while (adc.index_next < 12600) @(posedge clk);
    adc.lead_off(90, 0);
    while (adc.index_next < 21000) @(posedge clk);
    missing_expected = 33;
    stop_and_check(missing_expected);
    check(counts[1] == 32'(missing_expected), $sformatf(
          "MISSING %0d, %0d held back", counts[1], missing_expected));
    check(counts[3] == 32'd2, $sformatf("LEADOFF %0d, 2 entries", counts[3]));
    check(counts[2] == 32'd0, $sformatf("OVERRUN %0d at SPI_DIV 1", counts[2]));
    check(counts[0] == 32'(adc.frames_read), $sformatf(
          "SAMPLES %0d, DATA frames %0d", counts[0], adc.frames_read));

    // run 1: a restart at SPI_DIV 2
    adc.spi_div = 2;
    spi_div = 8'd2;
    set_enable(1);
    while (adc.index_next < 3000) @(posedge clk);
    stop_and_check(0);

    // run 2: DATA frames longer than the sample period give overruns
    adc.spi_div = 4;
    spi_div = 8'd4;
    set_enable(1);
    while (adc.index_next < 600) @(posedge clk);
    stop_and_check(0);
    check(overruns_expected > 100 && counts[2] == 32'(overruns_expected), $sformatf(
          "OVERRUN %0d, %0d arrivals inside DATA frames", counts[2], overruns_expected));
    check(counts[0] == 32'(adc.frames_read), $sformatf(
          "SAMPLES %0d, DATA frames %0d", counts[0], adc.frames_read));
    check(adc.violations == 0, $sformatf("%0d SPI rule violations", adc.violations));
    $fclose(arrivals_fd);
    $fclose(fitted_fd);

    command = $sformatf(
        "python3 dv/ecg/clockfit_ref.py --arrivals %s/arrivals.txt --fitted %s/fitted.txt --min-samples 20000",
        outdir,
        outdir
    );
    $display("%s", command);
    $fflush();
    rc = $system(command);
    check(rc == 0, $sformatf("clock fit against the least-squares reference (exit %0d)", rc));

    // reset inside a DATA frame, then ENABLE in the first cycle after reset
    adc.spi_div = 8;
    spi_div = 8'd8;
    stops = adc.stops;
    set_enable(1);
    while (adc.index_next < 30) @(posedge clk);
    wait (pin_cs_n === 1'b0);
    repeat (50) @(posedge clk);
    test_rst_n <= 1'b0;
    enable <= 1'b0;
    repeat (5) @(posedge clk);
    check(pin_sclk === 1'b0 && pin_cs_n === 1'b1 && pin_mosi === 1'b0, "SPI pins idle in reset");
    test_rst_n <= 1'b1;
    enable <= 1'b1;
    started = 0;
    raw_seen.delete();
    fitted_seen.delete();
    @(posedge clk);
    check(counts == '0, "counters cleared by reset");
    begin
      int starts;
      starts = adc.starts;
      repeat (400) @(posedge clk);
      check(adc.starts == starts + 1, "START frame after ENABLE in the first cycle after reset");
    end
    while (adc.index_next < 100) @(posedge clk);
    repeat (400) @(posedge clk);
    check(raw_seen.size() >= 95 && raw_seen[0].index == 0, $sformatf(
          "%0d samples after the reset, from index %0d",
          raw_seen.size(),
          raw_seen.size() > 0 ? raw_seen[0].index : -1
          ));
    check(adc.violations == 0, $sformatf("%0d SPI rule violations", adc.violations));
    finish(10);
  end

endmodule
