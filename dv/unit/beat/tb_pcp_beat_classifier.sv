module tb_pcp_beat_classifier;
  import pcp_pkg::*;
  import pcp_tb_pkg::*;

  // The scenario and its sizes are plusargs, not parameters, so that every
  // test of this bench shares one Verilator build. They are read at the start
  // of the stimulus block, because a variable initializer that calls a
  // function would shift the random seeds of the processes after it.
  // +scenario: 0 verdicts and misses, 1 r-wave class commits, 2 gate delay
  // shortened, 3 adaptive band, 4 lead-off, 5 source switching, 6 refractory
  // rules, 7 full record queue, 8 r-waves at or before the last one taken
  int unsigned scenario;
  int unsigned n_beats;
  // local time per clock is the register's largest step shifted left by
  // +step_shift, to compress cardiac time
  longint unsigned time_step;
  real coarse_per_clock;
  localparam longint unsigned MARK = 250_000_000;
  localparam int unsigned GUARD = 2_500_000;
  localparam int unsigned SETTLE = 512;
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam longint unsigned BIN = 30518;
  localparam int unsigned HISTORY = 128;
  localparam int unsigned ADAPT_MIN = 16;
  // coarse units per millisecond and per clock
  localparam real MS = 3814.697265625;

  logic clk, clk_rst_n, rst_n, tb_rst_n;
  time_t local_time;
  logic trigger_valid, ecg_valid, leadoff_valid;
  time_t trigger_time, ecg_time, leadoff_time;
  r_settings_t active, pending, base_settings;
  logic pending_valid;
  logic [3:0] record_count;
  logic r_applied;
  beat_event_t ev;
  logic ev_valid;
  logic [31:0] refractory_count;

  pcp_tb_clk #(
      .MAX_CYCLES(2_000_000)
  ) u_clk (
      .o_clk  (clk),
      .o_rst_n(clk_rst_n)
  );

  assign rst_n = clk_rst_n && tb_rst_n;

  pcp_beat_classifier dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_trigger_valid   (trigger_valid),
      .i_trigger_time    (trigger_time),
      .i_ecg_rwave_valid (ecg_valid),
      .i_ecg_rwave_time  (ecg_time),
      .i_leadoff_valid   (leadoff_valid),
      .i_leadoff_time    (leadoff_time),
      .i_local_time      (local_time),
      .i_commit_guard    (32'(GUARD)),
      .i_r_active        (active),
      .i_r_pending_valid (pending_valid),
      .i_r_pending       (pending),
      .i_record_count    (record_count),
      .o_r_applied       (r_applied),
      .o_event           (ev),
      .o_event_valid     (ev_valid),
      .o_refractory_count(refractory_count)
  );

  function automatic time_t local_at(longint n);
    logic [127:0] product;
    product = 128'(n) * 128'(time_step);
    return time_t'(product >> 16);
  endfunction

  function automatic time_t span(longint unsigned coarse);
    return time_t'(coarse << 16);
  endfunction

  function automatic coarse_t ms(real value);
    return coarse_t'(longint'(value * MS));
  endfunction

  function automatic logic [33:0] reciprocal(int unsigned gates, longint unsigned expected);
    logic [63:0] q;
    q = (64'(gates) << 40) / 64'(expected);
    return (q > 64'h3_FFFF_FFFF) ? '1 : q[33:0];
  endfunction

  // beat model from the specification; the testbench also plays the
  // configuration unit's banks and the tagger's queue count
  typedef struct {
    beat_event_kind_e kind;
    time_t r_time;
    time_t start;
    int unsigned beat;
    bit close_valid;
    verdict_e verdict;
    int unsigned closed_beat;
    coarse_t rr;
    bit commit;
    int unsigned gate_count;
    logic [33:0] recip;
  } model_event_t;

  model_event_t expected[$];

  function automatic model_event_t empty_event();
    model_event_t e;
    e.kind = BEAT_EVENT_RWAVE;
    e.r_time = '0;
    e.start = '0;
    e.beat = 0;
    e.close_valid = 0;
    e.verdict = VERDICT_ACCEPTED;
    e.closed_beat = 0;
    e.rr = '0;
    e.commit = 0;
    e.gate_count = 0;
    e.recip = '0;
    return e;
  endfunction
  r_settings_t m_active, m_pending;
  bit m_pend, m_open, m_have_last, m_wait_t, m_full;
  bit m_src;
  int unsigned m_num;
  time_t m_tr, m_x, m_last, m_miss, m_decide, m_t;
  longint unsigned m_ml;
  coarse_t m_gd;
  bit m_taken_valid;
  time_t m_taken_time;
  longint m_taken_edge;
  longint unsigned m_refractory;
  longint unsigned m_history[$];
  longint unsigned n_ignored;
  int unsigned n_deferred;
  int unsigned n_accepted, n_rejected, n_missed, n_leadoff, n_adaptive, n_entered, n_last_bin;

  task automatic model_reset();
    expected.delete();
    m_active = base_settings;
    m_pend = 0;
    m_open = 0;
    m_have_last = 0;
    m_wait_t = 0;
    m_num = 0;
    m_taken_valid = 0;
    m_refractory = 0;
    m_history.delete();
  endtask

  // median of the rr history, by counting bins
  function automatic longint unsigned median();
    int unsigned counts[256];
    int unsigned target, sum;
    foreach (counts[b]) counts[b] = 0;
    foreach (m_history[i]) begin
      longint unsigned b;
      b = m_history[i] / BIN;
      counts[(b>255)?255 : b]++;
    end
    target = (m_history.size() + 1) / 2;
    sum = 0;
    for (int b = 0; b < 256; b++) begin
      sum += counts[b];
      if (sum >= target) return longint'(b) * BIN + BIN / 2;
    end
    return 0;
  endfunction

  function automatic bit adaptive(r_settings_t s);
    return s.band_mode && (m_history.size() >= ADAPT_MIN);
  endfunction

  task automatic model_apply();
    m_active = m_pending;
    m_pend   = 0;
    m_wait_t = 0;
  endtask

  // first mark at least the guard after a local time
  task automatic model_mark_after(time_t now);
    longint unsigned k;
    k = (longint'(now) + GUARD + MARK - 1) / MARK;
    if (k == 0) k = 1;
    m_t = time_t'(k * MARK);
    m_wait_t = 1;
  endtask

  task automatic model_close(time_t start, verdict_e verdict, time_t now);
    model_event_t e;
    bit apply;
    apply = m_pend && !m_full;
    if (m_pend && m_full) n_deferred++;
    e = empty_event();
    e.kind = BEAT_EVENT_MISSED;
    e.start = start;
    e.close_valid = 1;
    e.verdict = verdict;
    e.closed_beat = m_num;
    e.commit = apply;
    expected.push_back(e);
    if (apply) model_apply();
    else if (m_pend) model_mark_after(now);
    m_open = 0;
    m_have_last = 1;
    m_last = start;
    if (verdict == VERDICT_MISSED) n_missed++;
    else n_leadoff++;
  endtask

  task automatic model_rwave(time_t t, bit src, longint edge_n, time_t now);
    model_event_t e;
    r_settings_t old, nxt;
    time_t rr_full, sum;
    longint unsigned rr, m, expected_rr;
    bit apply;
    // the other source is ignored without a count
    if (src != m_active.beat_source) return;
    // an r-wave that is not after the last one taken is ignored too
    if (m_taken_valid && ((edge_n - m_taken_edge) < SETTLE || !time_before(
            m_taken_time, t
        ) || (t - m_taken_time) < span(
            m_active.refractory
        ))) begin
      m_refractory++;
      return;
    end
    m_taken_valid = 1;
    m_taken_time = t;
    m_taken_edge = edge_n;
    m_wait_t = 0;

    old = m_active;
    rr_full = t - m_tr;
    if (m_open && rr_full > span(m_ml)) model_close(m_miss, VERDICT_MISSED, now);
    apply = m_pend && !m_full;
    if (m_pend && m_full) n_deferred++;
    nxt = apply ? m_pending : m_active;
    m = median();
    e = empty_event();
    e.kind = BEAT_EVENT_RWAVE;
    e.r_time = t;
    e.beat = m_num + 1;
    e.close_valid = m_open;
    if (m_open) begin
      longint unsigned low, high, above;
      rr = rr_full >> 16;
      if (rr > 24'hFF_FFFF) rr = 24'hFF_FFFF;
      e.rr = coarse_t'(rr);
      e.closed_beat = m_num;
      if (adaptive(old)) begin
        above = (old.band_above == 0) ? old.band_below : old.band_above;
        low   = m * (100 - old.band_below) / 100;
        high  = m * (100 + above) / 100;
        n_adaptive++;
      end else begin
        low  = old.rr_low;
        high = old.rr_high;
      end
      e.verdict = (rr >= low && rr <= high) ? VERDICT_ACCEPTED : VERDICT_REJECTED;
      if (e.verdict == VERDICT_ACCEPTED) n_accepted++;
      else n_rejected++;
    end
    sum = t + span(nxt.gate_delay);
    e.start = (m_have_last && time_before(sum, m_last)) ? m_last : sum;
    e.commit = apply;
    e.gate_count = nxt.gate_count;
    expected_rr = adaptive(nxt) ? m : nxt.rr_nominal;
    e.recip = reciprocal(nxt.gate_count, expected_rr);
    expected.push_back(e);
    // the interval enters after its own verdict, between r-waves of one source
    if (m_open && src == m_src) begin
      m_history.push_back(rr);
      if (m_history.size() > HISTORY) void'(m_history.pop_front());
      n_entered++;
      if (rr / BIN >= 255) n_last_bin++;
    end
    if (apply) model_apply();
    m_num++;
    m_open = 1;
    m_have_last = 1;
    m_src = src;
    m_tr = t;
    m_x = e.start;
    m_last = e.start;
    m_ml = nxt.missed_limit;
    m_gd = nxt.gate_delay;
    m_miss = e.start + span(nxt.missed_limit);
    m_decide = t + span(nxt.missed_limit + nxt.detect_latency);
  endtask

  task automatic model_leadoff(time_t t_l, time_t now);
    time_t close;
    if (!m_active.beat_source || !m_open) return;
    close = t_l + span(m_gd);
    model_close(time_before(close, m_x) ? m_x : close, VERDICT_LEAD_OFF, now);
  endtask

  task automatic model_request(time_t now, r_settings_t settings);
    m_pend = 1;
    m_pending = settings;
    if (!m_open) model_mark_after(now);
  endtask

  // local time, configuration banks and event check
  longint edge_n;
  bit request_now;
  r_settings_t request_settings;
  int unsigned n_events;
  int unsigned n_commits;
  bit full_now;

  always @(posedge clk) begin
    if (!rst_n) begin
      edge_n <= -1;
      local_time <= '0;
      active <= base_settings;
      pending_valid <= 1'b0;
    end else begin
      longint n;
      time_t  now;
      n = edge_n + 1;
      edge_n <= n;
      now = local_at(n);
      local_time <= local_at(n + 1);
      m_full = full_now;
      // inputs sampled at this edge, then the model's own decisions
      if (trigger_valid) model_rwave(trigger_time, 1'b0, n, now);
      if (ecg_valid) model_rwave(ecg_time, 1'b1, n, now);
      if (leadoff_valid) model_leadoff(leadoff_time, now);
      if (m_open && time_at_or_before(m_decide, now)) model_close(m_miss, VERDICT_MISSED, now);
      if (m_wait_t && time_at_or_before(m_t, now)) begin
        if (m_full) begin
          // no room for the record: the commit waits for the next mark
          m_t = m_t + time_t'(MARK);
          n_deferred++;
        end else begin
          model_event_t e;
          e = empty_event();
          e.kind = BEAT_EVENT_COMMIT;
          e.r_time = m_t;
          e.start = m_t;
          e.commit = 1;
          expected.push_back(e);
          model_apply();
        end
      end
      if (r_applied) begin
        check(pending_valid, "applied without a pending commit");
        active <= pending;
        pending_valid <= 1'b0;
        n_commits++;
      end
      if (request_now) begin
        pending <= request_settings;
        pending_valid <= 1'b1;
        model_request(now, request_settings);
      end
      if (ev_valid) begin
        if (expected.size() == 0) begin
          check(0, $sformatf("unexpected event kind %0d at edge %0d", ev.kind, n));
        end else begin
          model_event_t e;
          e = expected.pop_front();
          check(ev.kind == e.kind, $sformatf(
                "event %0d kind %0d expected %0d", n_events, ev.kind, e.kind));
          check(ev.start == e.start, $sformatf(
                "event %0d start %h expected %h", n_events, ev.start, e.start));
          check(ev.commit == e.commit, $sformatf(
                "event %0d commit %0d expected %0d", n_events, ev.commit, e.commit));
          check(r_applied == e.commit, $sformatf("event %0d o_r_applied %0d", n_events, r_applied));
          if (e.kind != BEAT_EVENT_COMMIT) begin
            check(ev.close_valid == e.close_valid, $sformatf("event %0d close_valid", n_events));
          end
          if (e.close_valid) begin
            check(ev.verdict == e.verdict && ev.closed_beat == e.closed_beat && ev.rr == e.rr,
                  $sformatf(
                  "event %0d verdict %0d beat %0d rr %0d expected %0d %0d %0d",
                  n_events,
                  ev.verdict,
                  ev.closed_beat,
                  ev.rr,
                  e.verdict,
                  e.closed_beat,
                  e.rr
                  ));
          end
          if (e.kind == BEAT_EVENT_RWAVE) begin
            check(ev.r_time == e.r_time && ev.beat == e.beat, $sformatf(
                  "event %0d r-wave %h beat %0d expected %h %0d",
                  n_events,
                  ev.r_time,
                  ev.beat,
                  e.r_time,
                  e.beat
                  ));
            check(ev.gate_count == e.gate_count && ev.gate_recip == e.recip, $sformatf(
                  "event %0d gates %0d recip %h expected %0d %h",
                  n_events,
                  ev.gate_count,
                  ev.gate_recip,
                  e.gate_count,
                  e.recip
                  ));
          end
          n_events++;
        end
      end
    end
  end

  // clocks from an interval's push to its median, and to the next beat's band
  // and reciprocal
  int unsigned walk_clocks, walk_max, ready_clocks, ready_max, n_walks;
  bit walking, preparing;

  always @(posedge clk) begin
    if (!rst_n) begin
      walking   <= 1'b0;
      preparing <= 1'b0;
    end else begin
      if (dut.push) begin
        walking <= 1'b1;
        preparing <= 1'b1;
        walk_clocks <= 1;
        ready_clocks <= 1;
      end else begin
        if (walking) begin
          if (dut.median_valid) begin
            walking <= 1'b0;
            n_walks++;
            if (walk_clocks > walk_max) walk_max = walk_clocks;
          end else begin
            walk_clocks <= walk_clocks + 1;
          end
        end
        if (preparing) begin
          if (!walking && dut.recip_ready && (!dut.active_adaptive || dut.band_ready)) begin
            preparing <= 1'b0;
            if (ready_clocks > ready_max) ready_max = ready_clocks;
          end else begin
            ready_clocks <= ready_clocks + 1;
          end
        end
      end
    end
  end

  // stimulus
  task automatic pulse_trigger(int unsigned clocks, time_t detect = 0);
    repeat (clocks) @(posedge clk);
    trigger_valid <= 1'b1;
    trigger_time  <= local_time - detect;
    @(posedge clk);
    trigger_valid <= 1'b0;
  endtask

  // a trigger at a time measured from the last r-wave that the model took
  task automatic pulse_trigger_after_taken(int unsigned clocks, time_t offset);
    repeat (clocks) @(posedge clk);
    trigger_valid <= 1'b1;
    trigger_time  <= m_taken_time + offset;
    @(posedge clk);
    trigger_valid <= 1'b0;
  endtask

  task automatic pulse_ecg_after_taken(int unsigned clocks, time_t offset);
    repeat (clocks) @(posedge clk);
    ecg_valid <= 1'b1;
    ecg_time  <= m_taken_time + offset;
    @(posedge clk);
    ecg_valid <= 1'b0;
  endtask

  task automatic pulse_ecg(int unsigned clocks, time_t detect = 0);
    repeat (clocks) @(posedge clk);
    ecg_valid <= 1'b1;
    ecg_time  <= local_time - detect;
    @(posedge clk);
    ecg_valid <= 1'b0;
  endtask

  task automatic pulse_leadoff(int unsigned clocks, time_t detect = 0);
    repeat (clocks) @(posedge clk);
    leadoff_valid <= 1'b1;
    leadoff_time  <= local_time - detect;
    @(posedge clk);
    leadoff_valid <= 1'b0;
  endtask

  // an r-wave of the active source, about one coarse unit per clock
  task automatic rwave_after(int unsigned clocks, int unsigned detect = 0);
    if (active.beat_source) pulse_ecg(clocks, span(detect));
    else pulse_trigger(clocks, span(detect));
  endtask

  // an r-wave at a cardiac interval in milliseconds, with a detection delay
  // below a clock so intervals fall between clock multiples
  task automatic rwave_ms(real interval, bit ecg);
    int unsigned clocks;
    time_t detect;
    clocks = int'(interval * MS / coarse_per_clock);
    detect = time_t'({$urandom, $urandom} % (time_step >> 16));
    if (ecg) pulse_ecg(clocks, detect);
    else pulse_trigger(clocks, detect);
  endtask

  task automatic commit(r_settings_t settings);
    request_settings = settings;
    request_now <= 1'b1;
    @(posedge clk);
    request_now <= 1'b0;
  endtask

  task automatic wait_clocks(int unsigned clocks);
    repeat (clocks) @(posedge clk);
  endtask

  task automatic beats(int unsigned n);
    for (int i = 0; i < n; i++) begin
      int unsigned pick;
      pick = $urandom_range(99);
      if (pick < 50) rwave_after($urandom_range(820, 1180), $urandom_range(50));
      else if (pick < 75) rwave_after($urandom_range(520, 1600), $urandom_range(50));
      else if (pick < 88) rwave_after($urandom_range(2600, 2700), $urandom_range(50));
      else rwave_after($urandom_range(3200, 4200), $urandom_range(50));
    end
  endtask

  task automatic settle();
    wait_clocks(400);
    check(expected.size() == 0, $sformatf("%0d events never came", expected.size()));
  endtask

  // a rhythm that drifts, with ectopic short-long pairs, long pauses past the
  // histogram range and misses
  real rhythm;

  task automatic cardiac_beats(int unsigned n, bit ecg);
    for (int i = 0; i < n; i++) begin
      int unsigned pick;
      rhythm = rhythm + real'($urandom_range(80)) - 40.0;
      if (rhythm < 650.0) rhythm = 650.0;
      if (rhythm > 1300.0) rhythm = 1300.0;
      pick = $urandom_range(99);
      if (pick < 78) begin
        rwave_ms(rhythm * (0.96 + real'($urandom_range(80)) / 1000.0), ecg);
      end else if (pick < 88) begin
        rwave_ms(rhythm * (0.55 + real'($urandom_range(15)) / 100.0), ecg);
        rwave_ms(rhythm * (1.3 + real'($urandom_range(20)) / 100.0), ecg);
      end else if (pick < 94) begin
        rwave_ms(1700.0 + real'($urandom_range(1000)), ecg);
      end else if (pick < 97) begin
        rwave_ms(3400.0 + real'($urandom_range(400)), ecg);
      end else begin
        // a second r-wave inside the refractory time
        rwave_ms(rhythm, ecg);
        rwave_ms(real'($urandom_range(150, 40)), ecg);
      end
    end
  endtask

  task automatic set_band(int unsigned below, int unsigned above);
    r_settings_t s;
    s = active;
    s.band_below = 7'(below);
    s.band_above = 7'(above);
    s.gate_count = 6'($urandom_range(1, 32));
    commit(s);
  endtask

  initial begin
    r_settings_t s;
    int unsigned step_shift;
    if (!$value$plusargs("scenario=%d", scenario)) $fatal(1, "no +scenario= given");
    if (!$value$plusargs("beats=%d", n_beats)) n_beats = 40;
    if (!$value$plusargs("step_shift=%d", step_shift)) step_shift = 0;
    time_step = 64'hFFFF_0000 << step_shift;
    coarse_per_clock = real'(time_step) / 4294967296.0;

    base_settings = '0;
    if (scenario >= 3 && scenario <= 5) begin
      // cardiac settings in milliseconds, adaptive band
      base_settings.gate_delay = ms(200);
      base_settings.gate_count = 8;
      base_settings.band_mode = 1;
      base_settings.rr_low = ms(500);
      base_settings.rr_high = ms(1500);
      base_settings.rr_nominal = ms(1000);
      base_settings.missed_limit = ms(3000);
      base_settings.detect_latency = ms(160);
      base_settings.band_below = 20;
      base_settings.refractory = ms(200);
      base_settings.beat_source = (scenario == 4);
    end else begin
      base_settings.gate_delay = 300;
      base_settings.gate_count = 8;
      base_settings.rr_low = 800;
      base_settings.rr_high = 1200;
      base_settings.rr_nominal = 5000;
      base_settings.missed_limit = 2500;
      base_settings.detect_latency = 400;
      base_settings.band_below = 20;
      base_settings.refractory = 1;
    end
    tb_rst_n = 1'b1;
    trigger_valid = 1'b0;
    trigger_time = '0;
    ecg_valid = 1'b0;
    ecg_time = '0;
    leadoff_valid = 1'b0;
    leadoff_time = '0;
    request_now = 1'b0;
    full_now <= 1'b0;
    record_count = '0;
    pending = base_settings;
    n_events = 0;
    n_commits = 0;
    rhythm = 900.0;
    walk_max = 0;
    ready_max = 0;
    n_walks = 0;
    n_deferred = 0;
    model_reset();
    @(posedge clk_rst_n);
    wait_clocks(100);

    case (scenario)
      0: begin
        beats(n_beats);
        wait_clocks(3500);
        settle();
      end
      1: begin
        // no beat open since reset: applies at the time mark
        s = base_settings;
        s.gate_count = 12;
        s.rr_nominal = 4096;
        commit(s);
        wait_clocks(4200);
        settle();
        // beat open: applies at the next r-wave, which still uses the old band
        beats(4);
        s.rr_low = 1100;
        s.gate_delay = 500;
        s.gate_count = 32;
        s.rr_nominal = 9000;
        commit(s);
        rwave_after(1000, 10);
        beats(4);
        settle();
        // beat open, closed by a miss decided in time
        s.gate_count = 5;
        s.rr_low = 800;
        commit(s);
        wait_clocks(3600);
        settle();
        // no beat open, an r-wave before the mark applies it
        s.gate_count = 16;
        s.gate_delay = 250;
        commit(s);
        rwave_after(600, 5);
        beats(3);
        settle();
        // beat open, a late r-wave makes the miss first
        s.gate_count = 24;
        commit(s);
        rwave_after(2650, 20);
        beats(3);
        settle();
      end
      2: begin
        // gate delay from 2500 down to 100 with RR of 1000
        s = base_settings;
        s.gate_delay = 2500;
        commit(s);
        wait_clocks(4200);
        beats(3);
        s.gate_delay = 100;
        commit(s);
        rwave_after(1000, 0);
        rwave_after(1000, 0);
        rwave_after(1000, 0);
        rwave_after(1000, 0);
        settle();
      end
      3: begin
        // adaptive band over a varying rhythm; the band sides change by commit
        // in the middle of a beat, and once the fixed band comes back
        cardiac_beats(n_beats / 4, 0);
        rwave_ms(rhythm, 0);
        wait_clocks(300);
        set_band(10, 35);
        cardiac_beats(n_beats / 4, 0);
        rwave_ms(rhythm, 0);
        wait_clocks(300);
        set_band(40, 5);
        cardiac_beats(n_beats / 4, 0);
        rwave_ms(rhythm, 0);
        wait_clocks(300);
        s = active;
        s.band_mode = 0;
        s.rr_nominal = ms(850);
        commit(s);
        cardiac_beats(8, 0);
        rwave_ms(rhythm, 0);
        wait_clocks(300);
        s = active;
        s.band_mode = 1;
        s.band_below = 25;
        s.band_above = 100;
        commit(s);
        cardiac_beats(n_beats / 4, 0);
        // slow beats past the histogram range move the median to the last bin,
        // the longest walk
        for (int i = 0; i < 80; i++) rwave_ms(2100.0 + real'($urandom_range(800)), 0);
        cardiac_beats(8, 0);
        wait_clocks(12000);
        settle();
      end
      4: begin
        // ecg source: lead-off closes the open beat, a lead-off with no beat
        // open writes nothing, and pauses run past the histogram range
        cardiac_beats(24, 1);
        for (int k = 0; k < 8; k++) begin
          rwave_ms(rhythm, 1);
          if (k == 3) begin
            // a commit applies at the lead-off close
            wait_clocks(400);
            set_band(15, 30);
          end
          pulse_leadoff(int'(rhythm * MS / coarse_per_clock / 2.0), span($urandom_range(4000)));
          // a trigger of the unselected source is ignored
          pulse_trigger(20);
          if (k % 2 == 1) pulse_leadoff(int'(300.0 * MS / coarse_per_clock));
          // lead-off longer than the histogram range on every third one
          rwave_ms((k % 3 == 0) ? 2500.0 + real'($urandom_range(3000
                   )) : 1000.0 + real'($urandom_range(800)), 1);
          cardiac_beats(6, 1);
        end
        // a lead-off timed before the r-wave closes the beat at its start
        rwave_ms(rhythm, 1);
        pulse_leadoff(2, span(ms(20)));
        rwave_ms(2200.0, 1);
        cardiac_beats(10, 1);
        wait_clocks(12000);
        settle();
      end
      5: begin
        // both sources run side by side; commits switch between them
        for (int k = 0; k < 6; k++) begin
          for (int i = 0; i < 20; i++) begin
            int unsigned gap;
            gap = int'(rhythm * MS / coarse_per_clock);
            rhythm = 700.0 + real'($urandom_range(500));
            fork
              pulse_trigger(gap, span($urandom_range(3000)));
              pulse_ecg(gap + $urandom_range(60, 20), span($urandom_range(3000)));
            join
            // a lead-off counts only while the detector is selected
            if (i == 10) pulse_leadoff(300);
            if (i == 15) begin
              wait_clocks(600);
              s = active;
              s.beat_source = !active.beat_source;
              commit(s);
            end
          end
        end
        wait_clocks(12000);
        settle();
      end
      6: begin
        // clock rule: the next r-wave fewer than 512 clocks on, even within a
        // divide for a new commit
        s = base_settings;
        s.refractory = 600;
        commit(s);
        wait_clocks(4200);
        rwave_after(1000);
        rwave_after(1000);
        s.gate_count = 20;
        s.rr_nominal = 7000;
        commit(s);
        rwave_after(1);
        rwave_after(7);
        rwave_after(30);
        rwave_after(400);
        rwave_after(1);
        // time rule: past 512 clocks but within REFRACTORY
        rwave_after(1000);
        rwave_after(560, 30);
        rwave_after(600, 0);
        rwave_after(900, 0);
        // measured from the last r-wave taken, not the last ignored
        rwave_after(300);
        rwave_after(350);
        rwave_after(1000);
        // the time rule at its edge: one LSB short of REFRACTORY is ignored
        pulse_trigger_after_taken(700, span(600) - 1);
        pulse_trigger_after_taken(100, span(600));
        rwave_after(1000);
        s.refractory = 1;
        commit(s);
        rwave_after(1000);
        // the clock rule at its edge: 511 clocks apart is ignored, 512 taken
        rwave_after(1000);
        rwave_after(SETTLE - 2);
        rwave_after(1000);
        rwave_after(SETTLE - 1);
        for (int i = 0; i < n_beats; i++) begin
          rwave_after($urandom_range(100, 1400), $urandom_range(50));
        end
        wait_clocks(3500);
        settle();
      end
      8: begin
        // every r-wave comes past RR_SETTLE, so only the time rule decides
        beats(4);
        pulse_trigger_after_taken(600, '0);
        pulse_trigger_after_taken(600, -time_t'(1));
        pulse_trigger_after_taken(600, -span(1300));
        pulse_trigger_after_taken(600, time_t'(1) << (TIME_W - 1));
        rwave_after(600, 10);

        // a commit that switches to the detector applies at a trigger r-wave,
        // and the detector's r-wave of the same heartbeat is timed before it
        s = base_settings;
        s.beat_source = 1'b1;
        s.detect_latency = 1500;
        commit(s);
        rwave_after(1000, 10);
        pulse_ecg_after_taken(530, -span(20));
        rwave_after(1000, 10);
        pulse_ecg_after_taken(700, -span(2));
        rwave_after(900, 10);
        rwave_after(3000, 10);
        pulse_ecg_after_taken(600, -span(3000));
        rwave_after(1000, 10);
        wait_clocks(4500);
        settle();
      end
      default: begin
        // a full record queue holds a commit back to a boundary with room
        beats(4);
        s = base_settings;
        s.gate_count = 3;
        commit(s);
        wait_clocks(300);
        full_now <= 1'b1;
        record_count <= 4'(QUEUE_DEPTH);
        rwave_after(700, 5);
        wait_clocks(300);
        full_now <= 1'b0;
        record_count <= 4'(QUEUE_DEPTH - 1);
        rwave_after(700, 5);
        beats(2);
        settle();
        // a miss while full leaves the commit to a mark
        s.gate_count = 9;
        commit(s);
        wait_clocks(200);
        full_now <= 1'b1;
        record_count <= 4'(QUEUE_DEPTH);
        wait_clocks(3500);
        full_now <= 1'b0;
        record_count <= '0;
        wait_clocks(9000);
        settle();
        // with no beat open, the mark passes while full
        s.gate_count = 14;
        commit(s);
        full_now <= 1'b1;
        record_count <= 4'(QUEUE_DEPTH);
        wait_clocks(5000);
        full_now <= 1'b0;
        record_count <= '0;
        wait_clocks(5000);
        settle();
        beats(n_beats / 2);
        settle();
      end
    endcase

    check(refractory_count == 32'(m_refractory), $sformatf(
          "REFRACTORY %0d, model %0d", refractory_count, m_refractory));
    n_ignored = m_refractory;

    // reset in mid-traffic, then a few more beats
    fork
      beats(3);
      begin
        wait_clocks(1500);
        tb_rst_n <= 1'b0;
      end
    join_any
    disable fork;
    trigger_valid <= 1'b0;
    ecg_valid <= 1'b0;
    leadoff_valid <= 1'b0;
    request_now <= 1'b0;
    wait_clocks(3);
    tb_rst_n <= 1'b1;
    model_reset();
    wait_clocks(100);
    beats(n_beats / 4);
    wait_clocks(4000);
    settle();
    check(refractory_count == 32'(m_refractory), $sformatf(
          "REFRACTORY after reset %0d, model %0d", refractory_count, m_refractory));

    $display("%0d events checked, %0d commits applied, %0d held back for room", n_events,
             n_commits, n_deferred);
    $display(
        "verdicts: %0d accepted, %0d rejected (%0d on the adaptive band), %0d missed, %0d lead-off",
        n_accepted, n_rejected, n_adaptive, n_missed, n_leadoff);
    $display("intervals entered %0d (%0d in the last bin), r-waves ignored as refractory %0d",
             n_entered, n_last_bin, n_ignored + m_refractory);
    if (n_walks != 0) begin
      $display("median walk: at most %0d clocks from an interval's push to its median", walk_max);
      $display("band and reciprocal: at most %0d clocks from the push (RR_SETTLE %0d)", ready_max,
               SETTLE);
      check(ready_max < SETTLE, "band and reciprocal ready within RR_SETTLE");
    end
    check(n_events >= n_beats / 2, "too few events");
    case (scenario)
      3: begin
        check(n_adaptive >= 200, "too few verdicts on the adaptive band");
        check(n_accepted >= 50 && n_rejected >= 50, "verdicts of one kind only");
        check(n_last_bin >= 1, "no interval in the last bin");
      end
      4: check(n_leadoff >= 8 && n_adaptive >= 20, "too few lead-off closes");
      5: check(n_commits >= 6, "too few source switches");
      6: check(n_ignored >= 10, "too few refractory r-waves");
      8:
      check(n_ignored == 7, $sformatf(
            "%0d r-waves ignored, 7 sent at or before the last taken", n_ignored));
      7:
      check(n_commits >= 3 && n_deferred >= 3, $sformatf(
            "%0d commits, %0d held back for room", n_commits, n_deferred));
      default: ;
    endcase
    finish((scenario == 2) ? 100 : 4 * n_beats);
  end

endmodule
