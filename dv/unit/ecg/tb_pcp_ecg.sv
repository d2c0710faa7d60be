module tb_pcp_ecg;
  import pcp_pkg::*;
  import pcp_reg_pkg::*;
  import pcp_ecg_pkg::*;
  import pcp_tb_pkg::*;

  typedef logic signed [255:0] wide_t;

  localparam int MAX_SAMPLES = 16384;
  localparam int DRDY_LOW_CLOCKS = 8;
  localparam int FRAME_START_LATENCY = 4;
  localparam int FIT_LATENCY = 600;

  typedef enum int {
    PLAN_TIMED,
    PLAN_OVERRUN,
    PLAN_SKIP
  } plan_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // settings
  logic enable = 1'b0;
  logic [SPI_DIV_W-1:0] spi_div = 8'd1;
  r_settings_t settings;
  longint unsigned time_step = 64'h0F42_4000;
  longint unsigned time_origin = 0;

  // local time model, L(n) = origin + floor(n * step / 2^16)
  longint unsigned edge_n = 0;
  time_t local_time;

  function automatic longint unsigned time_full(longint unsigned edge_number);
    return time_origin + ((edge_number * time_step) >> 16);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      edge_n     <= edge_n + 1;
      local_time <= time_t'(time_full(edge_n + 1));
    end else begin
      edge_n     <= 0;
      local_time <= time_t'(time_full(0));
    end
  end

  // dut
  logic sclk, cs_n, mosi, miso, drdy_n;
  fit_line_t line;
  logic line_update;
  ecg_raw_t raw;
  logic raw_valid, restart, leadoff, leadoff_event, idle;
  logic [FRONTEND_COUNTS-1:0][31:0] counts;
  ecg_sample_t sample;
  logic sample_valid;
  logic fit_valid;
  logic [ECG_PERIOD_W-1:0] fit_period;
  time_t fit_time;
  logic [ECG_INDEX_W-1:0] fit_index;

  pcp_ecg_frontend u_frontend (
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

  pcp_ecg_clockfit u_clockfit (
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

  // adc plan, one entry per sample index
  int n_plan = 0;
  int plan_next = 0;
  plan_e plan_kind[MAX_SAMPLES];
  longint unsigned plan_edge[MAX_SAMPLES];
  logic signed [ECG_SAMPLE_W-1:0] plan_value[MAX_SAMPLES];
  logic signed [ECG_SAMPLE_W-1:0] adc_latest = '0;
  longint unsigned drdy_release = 0;

  // drdy: low from the planned arrival edge on, so that edge samples it first
  initial drdy_n = 1'b1;
  always @(posedge clk) begin
    if (!rst_n) begin
      drdy_n       <= 1'b1;
      drdy_release <= 0;
    end else begin
      while (plan_next < n_plan && plan_kind[plan_next] == PLAN_SKIP &&
             plan_edge[plan_next] <= edge_n + 1) begin
        plan_next++;
      end
      if (plan_next < n_plan && plan_edge[plan_next] == edge_n + 1) begin
        drdy_n       <= 1'b0;
        adc_latest   <= plan_value[plan_next];
        drdy_release <= edge_n + 1 + DRDY_LOW_CLOCKS;
        plan_next++;
      end else if (edge_n + 1 == drdy_release) begin
        drdy_n <= 1'b1;
      end
    end
  end

  // spi slave and frame checker
  int frames_start = 0, frames_stop = 0, frames_data = 0, frame_errors = 0;
  logic prev_cs_n = 1'b1, prev_sclk = 1'b0;
  longint unsigned frame_edge = 0, last_rise_edge = 0;
  int frame_bits = 0;
  logic [SPI_FRAME_W-1:0] frame_mosi;
  logic [SPI_FRAME_W-1:0] frame_miso;
  logic [SPI_DIV_W-1:0] frame_div;
  longint unsigned data_frame_edges[$];
  longint unsigned data_rise_before[$];
  longint unsigned start_frame_edge = 0, stop_frame_edge = 0, previous_rise_edge = 0;
  longint unsigned idle_edge = 0;
  logic prev_idle = 1'b1;

  initial miso = 1'b0;
  logic reset_seen = 1'b0;
  always @(negedge clk) begin
    longint unsigned now_edge;
    now_edge = edge_n - 1;
    if (rst_n) begin
      if (prev_cs_n && !cs_n) begin
        check(
            frames_start + frames_stop + frames_data == 0 || now_edge >= last_rise_edge + frame_div,
            $sformatf("CS_N high %0d clocks between frames", now_edge - last_rise_edge));
        frame_edge = now_edge;
        frame_bits = 0;
        frame_mosi = '0;
        frame_div  = spi_div;
        frame_miso = adc_latest;
        miso       = frame_miso[SPI_FRAME_W-1];
        check(!sclk, "SCLK low when CS_N falls");
      end
      if (!cs_n && !prev_sclk && sclk) begin
        check(now_edge == frame_edge + frame_div * (2 * frame_bits + 1), $sformatf(
              "SCLK rise %0d at edge %0d of frame at %0d", frame_bits, now_edge, frame_edge));
        frame_mosi = {frame_mosi[SPI_FRAME_W-2:0], mosi};
        frame_bits++;
      end
      if (!cs_n && prev_sclk && !sclk) begin
        check(now_edge == frame_edge + frame_div * 2 * frame_bits, $sformatf(
              "SCLK fall %0d at edge %0d", frame_bits, now_edge));
        if (frame_bits < SPI_FRAME_W) miso = frame_miso[SPI_FRAME_W-1-frame_bits];
      end
      if (!prev_cs_n && cs_n) begin
        check(now_edge == frame_edge + frame_div * (2 * frame_bits + 1), $sformatf(
              "CS_N rise at edge %0d after %0d bits", now_edge, frame_bits));
        previous_rise_edge = last_rise_edge;
        last_rise_edge = now_edge;
        if (frame_bits == SPI_COMMAND_W && frame_mosi[7:0] == SPI_START) begin
          frames_start++;
          start_frame_edge = frame_edge;
        end else if (frame_bits == SPI_COMMAND_W && frame_mosi[7:0] == SPI_STOP) begin
          frames_stop++;
          stop_frame_edge = frame_edge;
        end else if (frame_bits == SPI_FRAME_W && frame_mosi == '0) begin
          frames_data++;
          data_frame_edges.push_back(frame_edge);
          data_rise_before.push_back(previous_rise_edge);
        end else begin
          frame_errors++;
          check(0, $sformatf("unknown frame of %0d bits, MOSI %h", frame_bits, frame_mosi));
        end
      end
    end else if (reset_seen) begin
      // the outputs are registered, so they are idle from the first reset edge on
      check(cs_n && !sclk && !mosi, "SPI idle in reset");
    end
    if (rst_n && idle && !prev_idle) idle_edge = now_edge;
    prev_idle  = idle;
    reset_seen = !rst_n;
    prev_cs_n  = cs_n;
    prev_sclk  = sclk;
  end

  // the reference keeps the latest fit line, which samples without a fit of their own follow
  bit line_valid = 0;
  wide_t line_fixed, line_period;
  longint unsigned line_index;
  int fit_valid_lost = 0;

  // expected front-end output
  int raw_seen = 0;
  longint unsigned raw_edge[MAX_SAMPLES];
  longint unsigned worst_latency = 0;
  int raw_timed = 0, raw_missing = 0, raw_overrun = 0, events = 0;
  logic signed [ECG_SAMPLE_W-1:0] model_value = '0;
  bit model_leadoff = 0;
  int model_rail_run = 0, model_clear_run = 0, model_events = 0;

  function automatic bit at_rail(logic signed [ECG_SAMPLE_W-1:0] value);
    longint level;
    level = longint'(settings.leadoff_level);
    return (longint'(value) >= (2 ** 23) - 1 - level) || (longint'(value) <= -(2 ** 23) + level);
  endfunction

  always @(negedge clk) begin
    if (rst_n && leadoff_event) events++;
    if (rst_n && raw_valid) begin
      int index;
      int model_events_before;
      index = raw_seen;
      model_events_before = model_events;
      check(raw.index == ECG_INDEX_W'(index), $sformatf("index %0d, expected %0d", raw.index, index
            ));
      if (index < n_plan) begin
        case (plan_kind[index])
          PLAN_TIMED: begin
            check(!raw.missing, $sformatf("sample %0d timed", index));
            check(raw.arrival == time_t'(time_full(plan_edge[index])), $sformatf(
                  "sample %0d arrival %0d, expected L(%0d) = %0d",
                  index,
                  raw.arrival,
                  plan_edge[index],
                  time_t'(time_full(
                      plan_edge[index]
                  ))
                  ));
            check(raw.value == plan_value[index], $sformatf("sample %0d value", index));
            model_value = plan_value[index];
            if (!model_leadoff) begin
              model_rail_run = at_rail(model_value) ? model_rail_run + 1 : 0;
              if (model_rail_run >= int'(settings.leadoff_time)) begin
                model_leadoff = 1;
                model_events++;
                model_rail_run  = 0;
                model_clear_run = 0;
              end
            end else begin
              model_clear_run = at_rail(model_value) ? 0 : model_clear_run + 1;
              if (model_clear_run >= int'(settings.leadoff_recover)) begin
                model_leadoff   = 0;
                model_rail_run  = 0;
                model_clear_run = 0;
              end
            end
            raw_timed++;
          end
          PLAN_OVERRUN: begin
            check(raw.missing, $sformatf("overrun sample %0d flagged", index));
            check(raw.arrival == time_t'(time_full(plan_edge[index])), $sformatf(
                  "overrun sample %0d arrival", index));
            check(raw.value == model_value, $sformatf("overrun sample %0d keeps the value", index));
            raw_overrun++;
          end
          default: begin
            check(raw.missing, $sformatf("missing sample %0d flagged", index));
            // the deadline, 1.5 periods past the expected arrival of the index before
            if (line_valid) begin
              wide_t  deadline;
              longint distance;
              deadline = floor_div(
                line_fixed + wide_t'(longint'(index) - longint'(line_index)) * line_period +
                  line_period / 2,
                2 ** 16
              );
              distance = longint'($signed(raw.arrival - time_t'(deadline)));
              check(distance <= longint'(time_step >> 16) && distance >= -longint'(time_step >> 16),
                    $sformatf(
                    "missing sample %0d deadline %0d, expected about %0d",
                    index,
                    raw.arrival,
                    deadline[TIME_W-1:0]
                    ));
            end
            check(raw.value == model_value, $sformatf("missing sample %0d keeps the value", index));
            raw_missing++;
          end
        endcase
        check(raw.leadoff == model_leadoff && leadoff == model_leadoff, $sformatf(
              "sample %0d lead-off %0d", index, model_leadoff));
        check(leadoff_event == (model_events != model_events_before), $sformatf(
              "sample %0d lead-off event", index));
      end else begin
        // the adc has stopped, so every later index is missing
        check(raw.missing && raw.value == model_value, $sformatf(
              "sample %0d after the last arrival is missing", index));
        raw_missing++;
      end
      raw_edge[index%MAX_SAMPLES] = edge_n;
      raw_seen++;
    end
  end

  // reference fit over the last FIT_WINDOW timed samples, in exact integers
  longint unsigned window_x[$];
  longint unsigned window_y[$];
  wide_t sum_n, sum_x, sum_y, sum_xx, sum_xy;
  longint unsigned newest_x, newest_y;
  int fit_seen = 0, fit_exact = 0;
  real worst_error = 0.0;

  function automatic wide_t floor_div(wide_t a, wide_t b);
    wide_t q;
    q = a / b;
    if ((a % b != 0) && ((a < 0) != (b < 0))) q = q - 1;
    return q;
  endfunction

  function automatic real to_real(wide_t v);
    real r;
    bit  negative;
    negative = v < 0;
    if (negative) v = -v;
    r = 0.0;
    for (int chunk = 7; chunk >= 0; chunk--) begin
      r = r * 4294967296.0 + real'(longint'(v[chunk*32+:32]));
    end
    return negative ? -r : r;
  endfunction

  task automatic window_reset();
    window_x.delete();
    window_y.delete();
    sum_n  = 0;
    sum_x  = 0;
    sum_y  = 0;
    sum_xx = 0;
    sum_xy = 0;
  endtask

  always @(negedge clk) begin
    if (rst_n && sample_valid) begin
      int k;
      bit timed;
      wide_t dxx, dxy, period, sv, su, a, relative, fixed, stamp;
      k = fit_seen;
      timed = (k < n_plan) && (plan_kind[k] == PLAN_TIMED);
      check(sample.index == ECG_INDEX_W'(k), $sformatf("fit output index %0d", sample.index));
      if (edge_n - raw_edge[k%MAX_SAMPLES] > worst_latency) begin
        worst_latency = edge_n - raw_edge[k%MAX_SAMPLES];
      end
      check(edge_n - raw_edge[k%MAX_SAMPLES] <= FIT_LATENCY, $sformatf(
            "sample %0d spent %0d clocks in the fit", k, edge_n - raw_edge[k%MAX_SAMPLES]));

      // samples FIT_SPAN or more indices back leave the window
      while (window_x.size() > 0 && longint'(k) - longint'(window_x[0]) >= FIT_SPAN) begin
        longint unsigned ox, oy;
        ox = window_x.pop_front();
        oy = window_y.pop_front();
        sum_n -= 1;
        sum_x -= wide_t'(ox);
        sum_y -= wide_t'(oy);
        sum_xx -= wide_t'(ox) * wide_t'(ox);
        sum_xy -= wide_t'(ox) * wide_t'(oy);
      end
      if (timed) begin
        longint unsigned y;
        y = time_full(plan_edge[k]);
        window_x.push_back(k);
        window_y.push_back(y);
        sum_n += 1;
        sum_x += wide_t'(k);
        sum_y += wide_t'(y);
        sum_xx += wide_t'(k) * wide_t'(k);
        sum_xy += wide_t'(k) * wide_t'(y);
        if (window_x.size() > FIT_WINDOW) begin
          longint unsigned ox, oy;
          ox = window_x.pop_front();
          oy = window_y.pop_front();
          sum_n -= 1;
          sum_x -= wide_t'(ox);
          sum_y -= wide_t'(oy);
          sum_xx -= wide_t'(ox) * wide_t'(ox);
          sum_xy -= wide_t'(ox) * wide_t'(oy);
        end
        newest_x = k;
        newest_y = y;
      end
      check(fit_valid == (sum_n >= 2), $sformatf("sample %0d FIT_VALID %0d", k, fit_valid));
      if (!fit_valid) fit_valid_lost++;

      if (timed && sum_n >= 2) begin
        real b, xbar, ybar, estimate, error, bound;
        dxx = sum_n * sum_xx - sum_x * sum_x;
        dxy = sum_n * sum_xy - sum_x * sum_y;
        period = floor_div(dxy * (2 ** 17) + dxx, 2 * dxx);
        sv = sum_y - sum_n * wide_t'(newest_y);
        su = sum_x - sum_n * wide_t'(newest_x);
        a = sv * (2 ** 16) - period * su;
        relative = floor_div(2 * a + sum_n, 2 * sum_n);
        fixed = wide_t'(newest_y) * (2 ** 16) + relative;
        stamp = floor_div(fixed + (2 ** 15), 2 ** 16);
        line_valid = 1;
        line_fixed = fixed;
        line_period = period;
        line_index = k;
        check(sample.period == ECG_PERIOD_W'(period), $sformatf(
              "sample %0d period %0d, expected %0d", k, sample.period, period[ECG_PERIOD_W-1:0]));
        check(sample.stamp == time_t'(stamp), $sformatf(
              "sample %0d stamp %0d, expected %0d", k, sample.stamp, stamp[TIME_W-1:0]));
        if (sample.stamp == time_t'(stamp) && sample.period == ECG_PERIOD_W'(period)) fit_exact++;

        // against the real-valued fit
        b = to_real(dxy) / to_real(dxx);
        xbar = to_real(su) / to_real(sum_n);
        ybar = to_real(sv) / to_real(sum_n);
        estimate = ybar - b * xbar;
        error = real'(longint'($signed(time_t'(sample.stamp - time_t'(newest_y))))) - estimate;
        if (error < 0) error = -error;
        bound = 0.5 + ((xbar < 0 ? -xbar : xbar) + 1.0) / 131072.0;
        if (error > worst_error) worst_error = error;
        check(error <= bound + 1.0e-6, $sformatf(
              "sample %0d off the real fit by %f LSB, bound %f", k, error, bound));
      end else if (!timed && line_valid) begin
        fixed = line_fixed + wide_t'(longint'(k) - longint'(line_index)) * line_period;
        stamp = floor_div(fixed + (2 ** 15), 2 ** 16);
        check(sample.stamp == time_t'(stamp), $sformatf(
              "sample %0d on the line at %0d, expected %0d", k, sample.stamp, stamp[TIME_W-1:0]));
        check(sample.period == ECG_PERIOD_W'(line_period), $sformatf(
              "sample %0d carries the line period", k));
      end else begin
        if (k < n_plan && plan_kind[k] != PLAN_SKIP) begin
          check(sample.stamp == time_t'(time_full(plan_edge[k])), $sformatf(
                "sample %0d without a fit keeps its arrival", k));
        end
        check(sample.period == '0, $sformatf("sample %0d without a fit has no period", k));
      end
      fit_seen++;
    end
  end

  // plans
  task automatic plan_samples(int count, real period_clocks, int jitter, int skip_every,
                              int overrun_every, int rail_from, int rail_count, int rail_gap,
                              int gap_from = 0, int gap_count = 0, int boundary_every = 0,
                              int keep_every = 0);
    longint unsigned origin;
    origin = edge_n + 40 + 2 * longint'(spi_div);
    n_plan = 0;
    plan_next = 0;
    for (int j = 0; j < count; j++) begin
      longint offset;
      offset = longint'(real'(j) * period_clocks);
      if (jitter > 0) offset += $urandom_range(2 * jitter) - jitter;
      plan_edge[j]  = origin + offset;
      plan_kind[j]  = PLAN_TIMED;
      plan_value[j] = ECG_SAMPLE_W'($urandom_range(200000) - 100000);
      if (rail_count > 0 && j >= rail_from && ((j - rail_from) % (rail_count + rail_gap)) <
          rail_count) begin
        plan_value[j] = ($urandom_range(1) != 0) ? 24'sh7FFF00 : -24'sh7FFF00;
      end
      if (skip_every > 0 && j > 16 && (j % skip_every) == 5) plan_kind[j] = PLAN_SKIP;
      if (j >= gap_from && j < gap_from + gap_count) plan_kind[j] = PLAN_SKIP;
      if (keep_every > 0 && j > 16 && (j % keep_every) != 0) plan_kind[j] = PLAN_SKIP;

      // arrivals three and two clocks before CS_N rises at the end of the previous frame
      if (boundary_every > 0 && j > 16 && plan_kind[j-1] == PLAN_TIMED) begin
        if ((j % boundary_every) == 3) begin
          plan_kind[j] = PLAN_OVERRUN;
          plan_edge[j] = plan_edge[j-1] + FRAME_START_LATENCY + 49 * spi_div - 3;
        end else if ((j % boundary_every) == boundary_every / 2) begin
          plan_edge[j] = plan_edge[j-1] + FRAME_START_LATENCY + 49 * spi_div - 2;
        end
      end
      if (overrun_every > 0 && j > 16 && (j % overrun_every) == 7 &&
          plan_kind[j-1] == PLAN_TIMED) begin
        plan_kind[j] = PLAN_OVERRUN;
        plan_edge[j] = plan_edge[j-1] + 20;
      end
    end
    n_plan = count;
  endtask

  task automatic clocks(int n);
    repeat (n) @(negedge clk);
  endtask

  // the front end first sees a new ENABLE at the edge after the negedge that sets it
  task automatic start_path();
    longint unsigned seen_edge;
    int starts;
    starts = frames_start;
    enable = 1'b1;
    seen_edge = edge_n;
    wait (frames_start > starts);
    check(start_frame_edge == seen_edge + 1, $sformatf(
          "START at edge %0d, ENABLE seen at edge %0d", start_frame_edge, seen_edge));
  endtask

  task automatic wait_samples(int count, int limit);
    int waited = 0;
    while (fit_seen < count && waited < limit) begin
      clocks(1);
      waited++;
    end
    check(fit_seen == count, $sformatf("%0d of %0d samples left the fit", fit_seen, count));
  endtask

  task automatic stop_path();
    longint unsigned seen_edge, expected;
    int stops;
    stops = frames_stop;
    enable = 1'b0;
    seen_edge = edge_n;
    wait (frames_stop > stops);
    expected = seen_edge + 2;
    if (previous_rise_edge + spi_div + 1 > expected) expected = previous_rise_edge + spi_div + 1;
    check(stop_frame_edge == expected, $sformatf(
          "STOP at edge %0d, expected %0d (ENABLE cleared at %0d, previous frame ended at %0d)",
          stop_frame_edge,
          expected,
          seen_edge,
          previous_rise_edge
          ));
    clocks(int'(spi_div) + 3);
    check(idle && idle_edge == last_rise_edge + spi_div + 1, $sformatf(
          "IDLE at edge %0d, STOP ended at %0d", idle_edge, last_rise_edge));
  endtask

  // longest busy run of each clock-fit stage, for the record only
  int stage_run  [4] = '{default: 0};
  int stage_worst[4] = '{default: 0};
  always @(negedge clk) begin
    logic [3:0] busy;
    busy = {
      u_clockfit.u_intercept.offset_state_r != 0,
      u_clockfit.u_slope.slope_state_r != 0,
      u_clockfit.u_moments.moment_state_r != 0,
      u_clockfit.u_window.update_state_r != 0
    };
    for (int stage = 0; stage < 4; stage++) begin
      stage_run[stage] = busy[stage] ? stage_run[stage] + 1 : 0;
      if (stage_run[stage] > stage_worst[stage]) stage_worst[stage] = stage_run[stage];
    end
  end

  // frames requested while the timeline waits for the deadline
  int late_decisions = 0;
  always @(negedge clk) begin
    if (rst_n && u_frontend.arrival_new_r && !u_frontend.deciding) late_decisions++;
  end

  // tests
  string test_name;
  int samples;
  int reset_clocks;
  initial begin
    settings = '0;
    settings.leadoff_level = 24'd65536;
    settings.leadoff_time = 16'd200;
    settings.leadoff_recover = 16'd1000;
    window_reset();
    if (!$value$plusargs("test=%s", test_name)) test_name = "frames";
    if (!$value$plusargs("samples=%d", samples)) samples = 64;
    if (!$value$plusargs("origin=%d", time_origin)) time_origin = 0;
    if ($value$plusargs("div=%d", spi_div));
    if ($value$plusargs("step=%h", time_step));
    if (!$value$plusargs("reset_clocks=%d", reset_clocks)) reset_clocks = 4;
    local_time = time_t'(time_full(0));
    rst_n = 1'b0;
    clocks(5);
    rst_n = 1'b1;

    case (test_name)
      // frame timing, START and STOP, values and arrival times
      "frames": begin
        check(idle && cs_n, "idle after reset");
        start_path();
        plan_samples(samples, 400.0 + 50.0 * real'(spi_div), 7, 0, 0, 0, 0, 0);
        wait_samples(samples, samples * (500 + 60 * int'(spi_div)) + 4000);
        stop_path();
        check(frames_start == 1 && frames_stop == 1, "one START and one STOP");
        check(frames_data == samples, $sformatf("%0d DATA frames", frames_data));
        check(counts[ECG_COUNT_SAMPLES] == 32'(samples), "SAMPLES count");
        foreach (data_frame_edges[j]) begin
          check(data_frame_edges[j] == plan_edge[j] + FRAME_START_LATENCY, $sformatf(
                "DATA frame %0d at edge %0d, arrival edge %0d", j, data_frame_edges[j], plan_edge[j]
                ));
        end
      end

      // fit lines that reach the front end a few clocks before an arrival, with arrivals at
      // the end of a DATA frame
      "line_race": begin
        int frame;
        longint unsigned expected;
        start_path();
        plan_samples(samples, 174.0, 0, 0, 0, 0, 0, 0, 0, 0, 10);
        wait_samples(samples, samples * 200 + 4000);
        stop_path();
        check(raw_overrun > 0, "overruns seen");
        check(late_decisions > 0, "frames requested before the index decision");
        frame = 0;
        for (int j = 0; j < samples; j++) begin
          if (plan_kind[j] != PLAN_TIMED) continue;
          expected = plan_edge[j] + FRAME_START_LATENCY;
          if (data_rise_before[frame] + spi_div + 1 > expected) begin
            expected = data_rise_before[frame] + spi_div + 1;
          end
          check(data_frame_edges[frame] == expected, $sformatf(
                "DATA frame %0d at edge %0d, expected %0d (arrival edge %0d)",
                frame,
                data_frame_edges[frame],
                expected,
                plan_edge[j]
                ));
          frame++;
        end
        check(frames_data == frame, $sformatf("%0d DATA frames, expected %0d", frames_data, frame));
      end

      // ENABLE cleared while the index of a started DATA frame waits for a new fit line
      "line_stop": begin
        int stopped;
        start_path();
        plan_samples(samples, 174.0, 0, 0, 0, 0, 0, 0);
        stopped = -1;
        for (int j = 2; j < samples && stopped < 0; j++) begin
          while (edge_n < plan_edge[j] + 3) clocks(1);
          if (u_frontend.pending_r && !u_frontend.take_arrival) stopped = j;
          else clocks(1);
        end
        check(stopped >= 0, "index of an arrival placed after its frame started");
        stop_path();
        wait_samples(stopped + 1, FIT_LATENCY + 400);
        check(frames_data == stopped + 1, $sformatf(
              "%0d DATA frames, expected %0d", frames_data, stopped + 1));
        check(counts[ECG_COUNT_SAMPLES] == 32'(stopped + 1), "SAMPLES count");
        check(raw_timed == stopped + 1, $sformatf("%0d timed samples", raw_timed));
        $display("line_stop: ENABLE cleared at arrival %0d", stopped);
        check(data_frame_edges[stopped] == plan_edge[stopped] + FRAME_START_LATENCY,
              "last DATA frame from its arrival");
      end

      // fit over more than a full window, with jitter, missing samples and overruns
      "fit": begin
        start_path();
        plan_samples(samples, 160.37, 3, 97, 131, 0, 0, 0);
        wait_samples(samples, samples * 170 + 4000);
        check(raw_missing > 0 && raw_overrun > 0, "missing and overrun samples seen");
        check(counts[ECG_COUNT_MISSING] == 32'(raw_missing), "MISSING count");
        check(counts[ECG_COUNT_OVERRUN] == 32'(raw_overrun), "OVERRUN count");
        check(fit_exact > 0, "exact fits");
        stop_path();
        $display("fit: %0d samples, %0d exact, worst distance from the real fit %f LSB", fit_seen,
                 fit_exact, worst_error);
      end

      // the highest rate, one sample every 128 clocks, with missing samples
      "rate": begin
        start_path();
        plan_samples(samples, 128.0, 0, 61, 0, 0, 0, 0);
        wait_samples(samples, samples * 140 + 4000);
        check(raw_missing > 0, "missing samples seen");
        stop_path();
        $display("rate: %0d samples, %0d exact, worst distance from the real fit %f LSB", fit_seen,
                 fit_exact, worst_error);
      end

      // a second enable restarts the indices, the fit and the lead-off state
      "reenable": begin
        settings.leadoff_level = 24'd1000;
        settings.leadoff_time = 16'd4;
        settings.leadoff_recover = 16'd50;
        start_path();
        plan_samples(samples, 200.0, 2, 0, 0, samples - 6, 6, 100);
        wait_samples(samples, samples * 220 + 4000);
        check(leadoff, "lead off before the restart");
        stop_path();
        clocks($urandom_range(0, 50));
        raw_seen = 0;
        fit_seen = 0;
        window_reset();
        line_valid = 0;
        model_value = '0;
        model_leadoff = 0;
        model_rail_run = 0;
        model_clear_run = 0;
        start_path();
        check(!leadoff, "lead-off cleared by the enable");
        plan_samples(samples, 230.0, 2, 0, 0, 0, 0, 0);
        wait_samples(samples, samples * 250 + 4000);
        check(counts[ECG_COUNT_SAMPLES] == 32'(2 * samples), "SAMPLES counts both runs");
        stop_path();
      end

      // arrivals at the end of a DATA frame, overrun or read
      "boundary": begin
        start_path();
        plan_samples(samples, 400.0, 0, 0, 0, 0, 0, 0, 0, 0, 10);
        wait_samples(samples, samples * 420 + 4000);
        check(raw_overrun > 0, "overruns seen");
        check(counts[ECG_COUNT_OVERRUN] == 32'(raw_overrun), "OVERRUN count");
        stop_path();
      end

      // one sample in three, so the span limit bounds the window
      "sparse": begin
        start_path();
        plan_samples(samples, 130.0, 2, 0, 0, 0, 0, 0, 0, 0, 0, 3);
        wait_samples(samples, samples * 140 + 4000);
        check(window_x.size() < FIT_WINDOW && window_x.size() > FIT_SPAN / 3 - 2, $sformatf(
              "window of %0d samples held by the span", window_x.size()));
        stop_path();
        $display("sparse: %0d samples, %0d exact, worst distance from the real fit %f LSB",
                 fit_seen, fit_exact, worst_error);
      end

      // a gap longer than FIT_SPAN empties the window while missing samples go on
      "gap": begin
        start_path();
        plan_samples(samples, 150.0, 0, 0, 0, 0, 0, 0, 200, 8300);
        wait_samples(samples, samples * 160 + 4000);
        check(raw_missing >= 8300, $sformatf("%0d missing samples", raw_missing));
        check(fit_valid_lost > 8300 - FIT_SPAN, "window emptied in the gap");
        check(fit_valid, "fit valid again");
        stop_path();
      end

      // lead-off entry and recovery, with missing samples inside the runs
      "leadoff": begin
        settings.leadoff_level = 24'd1000;
        settings.leadoff_time = 16'd6;
        settings.leadoff_recover = 16'd9;
        start_path();
        plan_samples(samples, 200.0, 2, 11, 0, 20, 8, 12);
        wait_samples(samples, samples * 220 + 4000);
        check(model_events > 0, "lead-off entered");
        check(events == model_events, $sformatf(
              "%0d lead-off events, expected %0d", events, model_events));
        check(counts[ECG_COUNT_LEADOFF] == 32'(model_events), "LEADOFF count");
        check(leadoff == model_leadoff, "lead-off state");
        stop_path();
      end

      // reset in the middle of a DATA frame, then an enable in the first cycle after reset
      // (a reset of one clock is legal)
      "reset": begin
        start_path();
        plan_samples(8, 300.0, 0, 0, 0, 0, 0, 0);
        wait (frames_data == 3);
        wait (!cs_n);
        clocks(3 * int'(spi_div) + 1);
        rst_n = 1'b0;
        clocks(1);
        check(cs_n && !sclk && !mosi, "SPI idle one clock into reset");
        clocks(reset_clocks - 1);
        n_plan = 0;
        plan_next = 0;
        raw_seen = 0;
        fit_seen = 0;
        window_reset();
        frames_start = 0;
        frames_stop  = 0;
        frames_data  = 0;
        data_frame_edges.delete();
        data_rise_before.delete();
        prev_cs_n = 1'b1;
        rst_n = 1'b1;
        enable = 1'b1;
        clocks(1);
        check(counts == '0, "counters cleared by reset");
        wait (frames_start == 1);
        check(frame_edge == 1, $sformatf("START frame at edge %0d", frame_edge));
        plan_samples(samples, 300.0, 2, 0, 0, 0, 0, 0);
        wait_samples(samples, samples * 320 + 4000);
        stop_path();
      end

      default: check(0, {"unknown test ", test_name});
    endcase

    check(frame_errors == 0, "frames well formed");
    $display("longest time in the clock fit %0d clocks", worst_latency);
    $display("longest stage runs: update %0d, moments %0d, slope %0d, intercept %0d clocks",
             stage_worst[0], stage_worst[1], stage_worst[2], stage_worst[3]);
    finish(10);
  end

  initial begin
    longint unsigned limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 4_000_000;
    repeat (limit) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $fatal(1, "watchdog expired");
  end

endmodule
