module tb_pcp_beat_classifier #(
    // 0 verdicts and misses, 1 r-wave class commits, 2 gate delay shortened
    parameter int unsigned SCENARIO = 0,
    parameter int unsigned N_BEATS  = 40
);
  import pcp_pkg::*;
  import pcp_tb_pkg::*;

  localparam longint unsigned TIME_STEP = 64'hFFFF_0000;
  localparam longint unsigned MARK = 250_000_000;
  localparam int unsigned GUARD = 2_500_000;

  logic clk, clk_rst_n, rst_n, tb_rst_n;
  time_t local_time;
  logic  rwave_valid;
  time_t rwave_time;
  r_settings_t active, pending, base_settings;
  logic pending_valid;
  logic r_applied;
  beat_event_t ev;
  logic ev_valid;

  pcp_tb_clk #(
      .MAX_CYCLES(600_000)
  ) u_clk (
      .o_clk  (clk),
      .o_rst_n(clk_rst_n)
  );

  assign rst_n = clk_rst_n && tb_rst_n;

  pcp_beat_classifier dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_rwave_valid    (rwave_valid),
      .i_rwave_time     (rwave_time),
      .i_local_time     (local_time),
      .i_commit_guard   (32'(GUARD)),
      .i_r_active       (active),
      .i_r_pending_valid(pending_valid),
      .i_r_pending      (pending),
      .o_r_applied      (r_applied),
      .o_event          (ev),
      .o_event_valid    (ev_valid)
  );

  function automatic time_t local_at(longint n);
    logic [127:0] product;
    product = 128'(n) * 128'(TIME_STEP);
    return time_t'(product >> 16);
  endfunction

  function automatic time_t span(longint unsigned coarse);
    return time_t'(coarse << 16);
  endfunction

  function automatic logic [33:0] reciprocal(int unsigned gates, int unsigned nominal);
    logic [63:0] q;
    q = (64'(gates) << 40) / 64'(nominal);
    return (q > 64'h3_FFFF_FFFF) ? '1 : q[33:0];
  endfunction

  // beat model; the testbench also plays the configuration unit's banks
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
  r_settings_t m_active, m_pending;
  bit m_pend, m_open, m_have_last, m_wait_t;
  int unsigned m_num;
  time_t m_tr, m_x, m_last, m_miss, m_decide, m_t;
  longint unsigned m_ml;

  task automatic model_reset();
    expected.delete();
    m_active = base_settings;
    m_pend = 0;
    m_open = 0;
    m_have_last = 0;
    m_wait_t = 0;
    m_num = 0;
  endtask

  task automatic model_apply();
    m_active = m_pending;
    m_pend   = 0;
    m_wait_t = 0;
  endtask

  task automatic model_missed();
    model_event_t e;
    e = '{default: 0};
    e.kind = BEAT_EVENT_MISSED;
    e.start = m_miss;
    e.close_valid = 1;
    e.verdict = VERDICT_MISSED;
    e.closed_beat = m_num;
    e.commit = m_pend;
    expected.push_back(e);
    if (m_pend) model_apply();
    m_open = 0;
    m_last = m_miss;
  endtask

  task automatic model_rwave(time_t t);
    model_event_t e;
    r_settings_t old, nxt;
    time_t rr_full, sum;
    longint unsigned rr;
    bit apply;
    old = m_active;
    rr_full = t - m_tr;
    if (m_open && rr_full > span(m_ml)) model_missed();
    apply = m_pend;
    nxt = m_pend ? m_pending : m_active;
    e = '{default: 0};
    e.kind = BEAT_EVENT_RWAVE;
    e.r_time = t;
    e.beat = m_num + 1;
    e.close_valid = m_open;
    if (m_open) begin
      rr = rr_full >> 16;
      if (rr > 24'hFF_FFFF) rr = 24'hFF_FFFF;
      e.rr = coarse_t'(rr);
      e.closed_beat = m_num;
      e.verdict = (rr >= old.rr_low && rr <= old.rr_high) ? VERDICT_ACCEPTED : VERDICT_REJECTED;
    end
    sum = t + span(nxt.gate_delay);
    e.start = (m_have_last && time_before(sum, m_last)) ? m_last : sum;
    e.commit = apply;
    e.gate_count = nxt.gate_count;
    e.recip = reciprocal(nxt.gate_count, nxt.rr_nominal);
    expected.push_back(e);
    if (apply) model_apply();
    m_num++;
    m_open = 1;
    m_have_last = 1;
    m_tr = t;
    m_x = e.start;
    m_last = e.start;
    m_ml = nxt.missed_limit;
    m_miss = e.start + span(nxt.missed_limit);
    m_decide = t + span(nxt.missed_limit + nxt.detect_latency);
  endtask

  task automatic model_request(time_t now, r_settings_t settings);
    m_pend = 1;
    m_pending = settings;
    if (!m_open) begin
      longint unsigned k;
      k = (longint'(now) + GUARD + MARK - 1) / MARK;
      if (k == 0) k = 1;
      m_t = time_t'(k * MARK);
      m_wait_t = 1;
    end
  endtask

  // local time, configuration banks and event check
  longint edge_n;
  bit request_now;
  r_settings_t request_settings;
  bit rwave_now;
  time_t rwave_now_time;
  int unsigned n_events;
  int unsigned n_commits;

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
      // inputs sampled at this edge, then the model's own decisions
      if (rwave_valid) model_rwave(rwave_time);
      if (m_open && time_at_or_before(m_decide, now)) model_missed();
      if (m_wait_t && time_at_or_before(m_t, now)) begin
        model_event_t e;
        e = '{default: 0};
        e.kind = BEAT_EVENT_COMMIT;
        e.r_time = m_t;
        e.start = m_t;
        e.commit = 1;
        expected.push_back(e);
        model_apply();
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

  // stimulus, about one coarse unit per clock
  task automatic rwave_after(int unsigned clocks, int unsigned detect = 0);
    repeat (clocks) @(posedge clk);
    rwave_valid <= 1'b1;
    rwave_time  <= local_time - span(detect);
    @(posedge clk);
    rwave_valid <= 1'b0;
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
      else if (pick < 75) rwave_after($urandom_range(400, 1600), $urandom_range(50));
      else if (pick < 88) rwave_after($urandom_range(2600, 2700), $urandom_range(50));
      else rwave_after($urandom_range(3200, 4200), $urandom_range(50));
    end
  endtask

  task automatic settle();
    wait_clocks(200);
    check(expected.size() == 0, $sformatf("%0d events never came", expected.size()));
  endtask

  initial begin
    r_settings_t s;
    base_settings = '0;
    base_settings.gate_delay = 300;
    base_settings.gate_count = 8;
    base_settings.rr_low = 800;
    base_settings.rr_high = 1200;
    base_settings.rr_nominal = 5000;
    base_settings.missed_limit = 2500;
    base_settings.detect_latency = 400;
    base_settings.band_below = 20;
    base_settings.refractory = 1;
    tb_rst_n = 1'b1;
    rwave_valid = 1'b0;
    rwave_time = '0;
    request_now = 1'b0;
    pending = base_settings;
    n_events = 0;
    n_commits = 0;
    model_reset();
    @(posedge clk_rst_n);
    wait_clocks(100);

    case (SCENARIO)
      0: begin
        beats(N_BEATS);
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
        rwave_after(300, 5);
        beats(3);
        settle();
        // beat open, a late r-wave makes the miss first
        s.gate_count = 24;
        commit(s);
        rwave_after(2650, 20);
        beats(3);
        settle();
      end
      default: begin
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
    endcase

    // reset in mid-traffic, then a few more beats
    fork
      beats(3);
      begin
        wait_clocks(1500);
        tb_rst_n <= 1'b0;
      end
    join_any
    disable fork;
    rwave_valid <= 1'b0;
    request_now <= 1'b0;
    wait_clocks(3);
    tb_rst_n <= 1'b1;
    model_reset();
    wait_clocks(100);
    beats(N_BEATS / 4);
    wait_clocks(3500);
    settle();

    $display("%0d events checked, %0d commits applied", n_events, n_commits);
    check(n_events >= N_BEATS / 2, "too few events");
    finish(SCENARIO == 2 ? 100 : 4 * N_BEATS);
  end

endmodule
