// scenarios of tb_pcp_ingress, included inside the module

task automatic set_both(input tm_settings_t s);
  settings[0] <= s;
  settings[1] <= s;
  @(posedge clk);
endtask

task automatic setup_random(bit cal);
  tm_settings_t s;
  start();
  s = default_settings();
  s.cal_enable = cal;
  s.energy_low = 12'd200;
  s.energy_high = 12'd3800;
  s.ts_range = 32'd2000;
  s.stale_timeout = 32'd200;
  set_both(s);
  fill_table(!cal);
  clocks(2);
endtask

task automatic test_random_disorder();
  setup_random(1);
  gen_beyond_pct = 5;
  gen_idle_pct = 3;
  gen_invalid_pct = 2;
  gen_range_pct = 1;
  ready_pct = 70;
  report_pct = 5;
  host_pct = 2;
  gen_valid_bp = 6000;
  random_traffic(60000);
  drain();
  final_checks(25000);
  check(m_counts[C_LATE] > 50, $sformatf("only %0d late singles", m_counts[C_LATE]));
  finish(20000);
endtask

task automatic test_merge_backpressure();
  setup_random(1);
  gen_beyond_pct = 2;
  gen_idle_pct = 2;
  ready_pct = 15;
  report_pct = 10;
  host_pct = 20;
  gen_valid_bp = 8000;
  random_traffic(40000);
  drain();
  final_checks(15000);
  finish(10000);
endtask

task automatic test_table_access();
  setup_random(1);
  host_pct = 60;
  ready_pct = 100;
  gen_valid_bp = 10000;
  random_traffic(40000);
  drain();
  host_pct = 0;
  final_checks(25000);
  check(n_host_reads > 1000 && n_host_writes > 1000, "too few host accesses");
  finish(20000);
endtask

task automatic test_reset_mid_traffic();
  setup_random(1);
  gen_beyond_pct = 3;
  gen_idle_pct = 3;
  gen_invalid_pct = 2;
  ready_pct = 60;
  report_pct = 5;
  host_pct = 3;
  gen_valid_bp = 8000;
  for (int r = 0; r < 3; r++) begin
    random_traffic(4000);
    clocks($urandom_range(1000, 3000));
    // a beat waits on the link through reset and is taken at edge 1
    rst_n <= 1'b0;
    host_valid <= 1'b0;
    clocks(3);
    tvalid <= 1'b1;
    tdata  <= make_single(local_time, 7, 1000);
    clocks(2);
    rst_n <= 1'b1;
    clocks(4);
    check(first_accept_edge == 1, $sformatf(
          "first beat after reset taken at edge %0d", first_accept_edge));
  end
  random_traffic(4000);
  drain();
  final_checks(1500);
  finish(5000);
endtask

task automatic test_random_init();
  setup_random(1);
  gen_beyond_pct = 5;
  gen_idle_pct = 3;
  gen_invalid_pct = 2;
  ready_pct = 70;
  report_pct = 5;
  random_traffic(20000);
  drain();
  final_checks(8000);
  finish(5000);
endtask

task automatic test_watermarks_only();
  tm_settings_t s;
  start();
  s = default_settings();
  s.stale_timeout = 32'd64;
  set_both(s);
  // the first watermarks lie before the reset horizon and leave it alone
  send(make_idle(48'd1000));
  send(make_idle(48'd2047));
  wait_sent();
  clocks(8);
  check(horizon == '1, $sformatf("horizon %h after early watermarks", horizon));
  send(make_idle(48'd2048));
  wait_sent();
  clocks(8);
  check(horizon == '0, $sformatf("horizon %h after watermark 2048", horizon));
  for (int k = 0; k < 300; k++) begin
    int n = $urandom_range(1, 3);
    for (int i = 0; i < n; i++) begin
      time_t w = local_time + 10 * DB - rand_time(20 * DB);
      send(make_idle(w), $urandom_range(0, 2));
    end
    wait_sent();
    clocks(8);
    check(horizon == m_h, $sformatf("horizon %h, model %h", horizon, m_h));
  end
  check(time_before(48'd0, horizon), "horizon never moved");
  drain();
  final_checks(0);
  finish(1000);
endtask

task automatic test_watermark_offset();
  tm_settings_t s;
  cal_t c;
  start();
  // crystals 1, 2, 3: offsets -2000, -2048, +2047
  c.gain   = 12'd2048;
  c.offset = -12'sd2000;
  host_access(1, 1, 0, c);
  c.offset = -12'sd2048;
  host_access(1, 2, 0, c);
  c.offset = 12'sd2047;
  host_access(1, 3, 0, c);
  s = default_settings();
  s.cal_enable = 1'b1;
  s.stale_timeout = 32'd100000;
  set_both(s);
  clocks(300);
  for (int k = 0; k < 50; k++) begin
    time_t w = local_time - 2 * DB;
    send(make_idle(w));
    send(make_single(w + 1, 1, 1000));
    send(make_single(w + 1, 2, 1000));
    send(make_single(w + 2, 2, 1000));
    send(make_single(w + 1, 3, 1000));
    // breaks the promise: raw at w, corrected w - 2048 is late
    send(make_single(w, 2, 1000));
    wait_sent();
    clocks(20);
  end
  drain();
  final_checks(200);
  check(counts[C_SINGLES] == 200, $sformatf("%0d singles kept, 200 expected", counts[C_SINGLES]));
  check(counts[C_LATE] == 50, $sformatf("%0d late, 50 expected", counts[C_LATE]));
  finish(300);
endtask

task automatic test_forced_release();
  tm_settings_t s;
  time_t base;
  int expected_forced;
  start();
  s = default_settings();
  s.stale_timeout = 32'd64;
  set_both(s);
  clocks(400);
  ready_pct = 100;
  // ascending times inside the disorder margin: nothing is releasable
  base = local_time;
  for (int i = 0; i < 100; i++) send(make_single(base + 1000 * i, i, 500));
  wait_sent();
  clocks(10);
  check(counts[C_FORCED] == 68, $sformatf("%0d forced, 68 expected", counts[C_FORCED]));
  check(horizon == base + 67000, $sformatf("horizon %h after forced releases", horizon));
  // after the horizon but before every entry: forces the head out, then is late
  send(make_single(base + 67500, 1, 500));
  wait_sent();
  clocks(10);
  check(counts[C_FORCED] == 69, $sformatf("%0d forced, 69 expected", counts[C_FORCED]));
  check(counts[C_LATE] == 1, $sformatf("%0d late, 1 expected", counts[C_LATE]));
  // refill the sorter to its depth
  send(make_single(base + 48'd99_500, 19, 600));
  wait_sent();
  clocks(10);
  expected_forced = 69;
  // a single forces the head out while the next one is checked: the second lies between
  // the old horizon and the forced time, or carries a term in that gap
  for (int k = 0; k < 40; k++) begin
    time_t head = m_sorter[m_oldest(1)].s.stamp;
    time_t last = base + 48'd100_000 + 48'd1000 * k;
    send(make_single(last, 20, 600));
    if (k % 2 == 0) send(make_single(head - 100, 21, 600));
    else send(make_single(head + DIS_MARGIN - 1, 22, 600));
    wait_sent();
    clocks(10);
    // the second single of an odd round is kept and forces one more release
    expected_forced += (k % 2 == 0) ? 1 : 2;
    check(counts[C_FORCED] == 32'(expected_forced), $sformatf(
          "%0d forced, %0d expected", counts[C_FORCED], expected_forced));
  end
  check(counts[C_LATE] == 21, $sformatf("%0d late, 21 expected", counts[C_LATE]));
  // dense random times with backpressure
  gen_disorder = DB / 40;
  gen_valid_bp = 9000;
  ready_pct = 40;
  report_pct = 3;
  random_traffic(8000);
  drain();
  final_checks(4000);
  check(m_counts[C_FORCED] > 200, $sformatf("only %0d forced releases", m_counts[C_FORCED]));
  finish(8000);
endtask

task automatic test_equal_times();
  tm_settings_t s;
  start();
  s = default_settings();
  s.stale_timeout = 32'd64;
  set_both(s);
  clocks(300);
  ready_pct = 50;
  for (int k = 0; k < 400; k++) begin
    time_t t = local_time - rand_time(DB / 2);
    int n = $urandom_range(1, 6);
    for (int i = 0; i < n; i++)
    send(make_single(t, $urandom_range(0, N_CRYSTALS - 1), $urandom_range(0, 4095)), $urandom_range(
         0, 1));
    if ($urandom_range(0, 1))
      send(make_single(t - rand_time(1000), $urandom_range(0, N_CRYSTALS - 1), 100));
    wait_sent();
  end
  drain();
  final_checks(1200);
  finish(1500);
endtask

task automatic test_time_wrap();
  tm_settings_t s;
  longint n_high = 0, n_low = 0;
  check_stale_exact = 0;
  start();
  s = default_settings();
  s.stale_timeout = 32'd16;
  set_both(s);
  // silent from reset, so the sector is stale; local time jumps near the wrap
  jump_pending = 48'hFFFF_FFFF_FFFF - local_time - 48'd15_000_000;
  while (!stale) @(posedge clk);
  clocks(4);
  gen_idle_pct = 2;
  gen_beyond_pct = 2;
  gen_valid_bp = 8000;
  ready_pct = 60;
  random_traffic(6000);
  wait_random_done();
  drain();
  final_checks(4000);
  check(local_time < 48'd100_000_000, "local time did not wrap");
  check(n_rejoins >= 1, "no rejoin");
  finish(4000);
endtask

task automatic test_bank_swap_tags();
  tm_settings_t s0, s1;
  time_t t;
  cal_t  c;
  check_stale_exact = 0;
  start();
  fill_table(0);
  // crystal 10: bank 0 gain 1.0 offset +2000, bank 1 gain 0.75 offset -2000
  c.gain   = 12'd2048;
  c.offset = 12'sd2000;
  host_access(1, 10, 0, c);
  c.gain   = 12'd1536;
  c.offset = -12'sd2000;
  host_access(1, 10, 1, c);
  host_access(1, 11, 1, c);
  c.gain   = 12'd2048;
  c.offset = 12'sd2000;
  host_access(1, 11, 0, c);
  s0 = default_settings();
  s0.cal_enable = 1'b1;
  s0.bank_select = 1'b0;
  s0.stale_timeout = 32'd64;
  s1 = s0;
  s1.bank_select = 1'b1;
  s1.energy_low = 12'd100;
  settings[0] <= s0;
  settings[1] <= s1;
  clocks(400);
  for (int round = 0; round < 6; round++) begin
    // request with T well ahead of local time
    t = local_time + 48'd2_000_000;
    commit_time <= t;
    pending <= 1'b1;
    clocks(8);
    for (int i = 0; i < 200; i++) begin
      // raw before T with a positive offset, raw after T with a negative offset
      if (i == 100) begin
        send(make_single(t - 1000, 10, 1000));
        send(make_single(t + 500, 11, 1000));
        send(make_single(t - 1, 10, 999));
        send(make_single(t, 11, 998));
      end
      send(make_single(
           t - 48'd1_000_000 + 48'd10_000 * i - DB / 4 + rand_time(
               DB / 2
           ),
           $urandom_range(
               0, N_CRYSTALS - 1
           ),
           $urandom_range(
               0, 4095)
           ), $urandom_range(0, 3));
    end
    wait_sent();
    while (time_before(local_time, t + 2 * DB)) @(posedge clk);
    clocks(8);
    if (round == 0) begin
      // each single calibrated from the bank of its own tag
      single_t expected[4];
      expected[0] = '{stamp: t + 1000, energy: 12'd1000, crystal: {4'(SECTOR), 11'd10}, tag: 1'b0};
      expected[1] = '{stamp: t - 1500, energy: 12'd750, crystal: {4'(SECTOR), 11'd11}, tag: 1'b1};
      expected[2] = '{stamp: t + 1999, energy: 12'd999, crystal: {4'(SECTOR), 11'd10}, tag: 1'b0};
      expected[3] = '{stamp: t - 2000, energy: 12'd748, crystal: {4'(SECTOR), 11'd11}, tag: 1'b1};
      while (m_sorter.size() > 0) @(posedge clk);
      foreach (expected[i]) begin
        int found = 0;
        foreach (released_log[j]) if (released_log[j] == expected[i]) found++;
        check(found == 1, $sformatf("directed single %0d released %0d times", i, found));
      end
    end
    // retire: the new tag becomes current
    cur_tag <= !cur_tag;
    pending <= 1'b0;
    clocks(8);
    // the bank not in use is rewritten for the next round
    s0.bank_select = !s0.bank_select;
    s0.energy_low  = 12'($urandom_range(0, 300));
    settings[!cur_tag] <= s0;
    clocks(8);
  end
  drain();
  final_checks(1000);
  finish(1500);
endtask

task automatic test_energy_window();
  tm_settings_t s;
  cal_t c;
  check_stale_exact = 0;
  start();
  fill_table(0);
  c.gain   = 12'd2048;
  c.offset = '0;
  for (int i = 0; i < 8; i++) host_access(1, i, 0, c);
  c.gain = 12'd4095;
  host_access(1, 8, 0, c);
  s = default_settings();
  s.stale_timeout = 32'd64;
  s.cal_enable = 1'b1;
  clocks(300);
  for (int w = 0; w < 12; w++) begin
    int unsigned low = $urandom_range(0, 4095);
    int unsigned high = $urandom_range(0, 4095);
    if (w == 0) begin
      low  = 0;
      high = 4095;
    end
    if (w == 1) high = low;
    if (w == 2) high = 4094;
    s.energy_low  = 12'(low);
    s.energy_high = 12'(high);
    s.cal_enable  = (w != 3);
    set_both(s);
    clocks(4);
    for (int i = 0; i < 200; i++) begin
      int unsigned e = $urandom_range(0, 4095);
      case ($urandom_range(
          0, 5
      ))
        0: e = low;
        1: e = high;
        2: e = (low > 0) ? low - 1 : 0;
        3: e = (high < 4095) ? high + 1 : 4095;
        default: ;
      endcase
      send(make_single(local_time - rand_time(DB / 4), $urandom_range(0, 8), e));
      if ($urandom_range(0, 9) == 0)
        send(make_single(local_time - rand_time(DB / 4), $urandom_range(9, N_CRYSTALS - 1), e));
    end
    wait_sent();
    clocks(8);
  end
  drain();
  final_checks(500);
  check(m_counts[C_FILTERED] > 200, "too few filtered singles");
  finish(2500);
endtask

task automatic test_range_check();
  tm_settings_t s;
  time_t r;
  check_stale_exact = 0;
  start();
  s = default_settings();
  s.stale_timeout = 32'd64;
  clocks(300);
  for (int k = 0; k < 6; k++) begin
    s.ts_range = (k == 5) ? 32'hFFFF_FFFF : 32'($urandom_range(1, 5000));
    r = {4'd0, s.ts_range, 12'd0};
    set_both(s);
    clocks(4);
    for (int i = 0; i < 40; i++) begin
      time_t offsets[10];
      offsets = '{
          r,
          r + 1,
          r - 1,
          -r,
          -(r + 1),
          -(r - 1),
          48'h8000_0000_0000,
          48'h7FFF_FFFF_FFFF,
          48'h8000_0000_0001,
          -rand_time(DB / 2)
      };
      foreach (offsets[j])
      send(make_single(offsets[j], $urandom_range(0, N_CRYSTALS - 1), 700), 0, 1);
      // a watermark keeps the horizon near local time after the far singles
      send(make_idle(-48'd3 * DB), 0, 1);
      wait_sent();
      clocks(80);
    end
  end
  drain();
  final_checks(100);
  check(m_counts[C_RANGE] > 1000, $sformatf("only %0d range drops", m_counts[C_RANGE]));
  finish(3000);
endtask

task automatic test_invalid_kinds();
  tm_settings_t s;
  int unsigned ids[8] = '{N_CRYSTALS - 1, N_CRYSTALS, N_CRYSTALS + 1, 2047, 2048, 65535, 0, 4096};
  int expected_invalid = 0;
  start();
  s = default_settings();
  s.stale_timeout = 32'd64;
  set_both(s);
  clocks(300);
  for (int k = 0; k < 40; k++) begin
    foreach (ids[i]) begin
      beat_t b = make_single(local_time - rand_time(DB / 2), ids[i], 900);
      send(b);
      if (ids[i] >= N_CRYSTALS) expected_invalid++;
      b.kind = beat_kind_e'($urandom_range(2, 3));
      send(b);
      expected_invalid++;
      // an idle beat ignores its crystal field
      b = make_idle(local_time - 3 * DB);
      b.crystal = 16'(ids[i]);
      send(b);
    end
    wait_sent();
    clocks(4);
  end
  drain();
  final_checks(80);
  check(counts[C_INVALID] == 32'(expected_invalid), $sformatf(
        "%0d invalid, %0d expected", counts[C_INVALID], expected_invalid));
  finish(1000);
endtask

task automatic test_late_commit();
  tm_settings_t s;
  time_t t;
  int expected = 0;
  start();
  s = default_settings();
  s.stale_timeout = 32'd5000;
  set_both(s);
  clocks(300);
  for (int round = 0; round < 12; round++) begin
    t = local_time + 48'd4_000_000;
    case (round % 3)
      0: begin
        // raw at T before the request: late
        send(make_single(t, 5, 500));
        expected++;
      end
      1: send(make_single(t - 1, 5, 500));
      default: begin
        send(make_single(t + 48'd100_000, 5, 500));
        expected++;
      end
    endcase
    wait_sent();
    clocks(10);
    commit_time <= t;
    pending <= 1'b1;
    clocks(10);
    // singles during the request take the new tag from T on
    send(make_single(t + 48'd200_000, 6, 500));
    send(make_single(t + 48'd150_000, 6, 500));
    wait_sent();
    while (time_before(local_time, t + 48'd400_000)) @(posedge clk);
    clocks(10);
    cur_tag <= !cur_tag;
    pending <= 1'b0;
    clocks(10);
  end
  // the single is two stages in when the request arrives
  for (int round = 0; round < 4; round++) begin
    longint n0 = n_accepted;
    t = local_time + 48'd4_000_000;
    send(make_single(t + round, 5, 500));
    expected++;
    while (n_accepted == n0) @(negedge clk);
    @(posedge clk);
    commit_time <= t;
    pending <= 1'b1;
    while (time_before(local_time, t + 48'd400_000)) @(posedge clk);
    clocks(10);
    cur_tag <= !cur_tag;
    pending <= 1'b0;
    clocks(10);
  end
  drain();
  final_checks(20);
  check(n_late_commits == expected, $sformatf(
        "%0d late commits, %0d expected", n_late_commits, expected));
  finish(100);
endtask

task automatic test_stale_rejoin();
  tm_settings_t s;
  start();
  s = default_settings();
  s.stale_timeout = 32'd40;
  set_both(s);
  clocks(300);
  gen_valid_bp   = 6000;
  gen_beyond_pct = 2;
  for (int round = 0; round < 8; round++) begin
    time_t f;
    ready_pct = 60;
    random_traffic(600);
    wait_random_done();
    ready_pct = 100;
    while (!stale) @(posedge clk);
    ready_pct = $urandom_range(20, 100);
    clocks($urandom_range(0, 60));
    // rejoin against a frontier inside the recent past
    frontier_follow = 0;
    f = local_time - rand_time(DB);
    frontier <= f;
    @(posedge clk);
    for (int i = 0; i < 30; i++)
    send(make_single(f - 48'd4000 + rand_time(48'd8000), $urandom_range(0, N_CRYSTALS - 1), 800),
         $urandom_range(0, 2));
    send(make_single(f, 3, 800));
    send(make_single(f + 1, 3, 800));
    wait_sent();
    frontier_follow = 1;
  end
  drain();
  final_checks(2000);
  check(m_counts[C_STALE_LATE] > 50, $sformatf("only %0d stale-late", m_counts[C_STALE_LATE]));
  check(n_rejoins >= 8, $sformatf("%0d rejoins", n_rejoins));
  finish(5000);
endtask

// the merge's marker of this sector is busy across the timeout and across the first beat
// after a stale declaration, so both wait for it
task automatic test_marker_busy();
  tm_settings_t s;
  start();
  s = default_settings();
  s.stale_timeout = 32'd40;
  set_both(s);
  check_stale_exact = 0;
  clocks(300);
  gen_valid_bp   = 6000;
  gen_beyond_pct = 2;
  for (int round = 0; round < 8; round++) begin
    time_t f;
    ready_pct = 60;
    random_traffic(600);
    wait_random_done();
    ready_pct = 100;

    marker_busy <= 1'b1;
    clocks(40 + $urandom_range(20, 200));
    check(!stale, "stale declared while the marker was busy");
    marker_busy <= 1'b0;
    while (!stale) @(posedge clk);

    marker_busy <= 1'b1;
    frontier_follow = 0;
    f = local_time - rand_time(DB);
    frontier <= f;
    @(posedge clk);
    for (int i = 0; i < 10; i++)
    send(make_single(f - 48'd4000 + rand_time(48'd8000), $urandom_range(0, N_CRYSTALS - 1), 800),
         $urandom_range(0, 2));
    send(make_single(f + 1, 3, 800));
    clocks($urandom_range(5, 120));
    check(stale, "rejoined while the marker was busy");
    marker_busy <= 1'b0;
    wait_sent();
    frontier_follow = 1;
  end
  drain();
  final_checks(2000);
  $display("held for a busy marker: %0d stale clocks, %0d rejoin clocks", n_held_stale,
           n_held_rejoin);
  check(n_held_stale >= 8 && n_held_rejoin >= 8, "too few held declarations or rejoins");
  check(n_rejoins >= 8, $sformatf("%0d rejoins", n_rejoins));
  finish(5000);
endtask

task automatic test_stale_long_silence();
  tm_settings_t s;
  longint singles_before;
  start();
  s = default_settings();
  s.stale_timeout = 32'd32;
  set_both(s);
  clocks(300);
  gen_valid_bp = 1000;
  for (int round = 0; round < 4; round++) begin
    random_traffic(800);
    wait_random_done();
    while (!stale || m_sorter.size() > 0) @(posedge clk);
    clocks(4);
    // more than half the time range passes in silence: the old horizon now looks later
    jump_pending = 48'h8000_0000_0000 + rand_time(48'h1000_0000_0000);
    clocks(4);
    check(time_before(local_time, horizon), "old horizon does not look later after the jump");
    singles_before = m_counts[C_SINGLES];
    random_traffic(800);
    wait_random_done();
    clocks(10);
    check(m_counts[C_SINGLES] - singles_before > 400, "singles lost after the long silence");
  end
  drain();
  final_checks(2000);
  check(m_counts[C_LATE] == 0 && m_counts[C_STALE_LATE] == 0, "late singles after rejoin");
  finish(3000);
endtask

task automatic test_sorter_rate();
  tm_settings_t s;
  int rates[14] = '{2, 4, 6, 8, 10, 12, 16, 20, 24, 28, 32, 40, 48, 64};
  int first_rate = -1;
  start();
  s = default_settings();
  s.stale_timeout = 32'd64;
  set_both(s);
  clocks(400);
  ready_pct = 100;
  gen_disorder = DB;
  foreach (rates[i]) begin
    longint forced_before = m_counts[C_FORCED];
    longint singles_before = m_counts[C_SINGLES];
    longint n_clocks = (rates[i] == 6) ? 200000 : 60000;
    longint dut_forced;
    gen_valid_bp = rates[i] * 10000 / 64;
    random_traffic(n_clocks * rates[i] / 64);
    wait_random_done();
    clocks(100);
    dut_forced = longint'(counts[C_FORCED]) - forced_before;
    check(dut_forced == m_counts[C_FORCED] - forced_before, "forced count against the model");
    $display("rate %0d Mcps: %0d singles, %0d forced releases", rates[i],
             m_counts[C_SINGLES] - singles_before, dut_forced);
    if (rates[i] == 6) check(dut_forced == 0, "forced releases at 6 Mcps");
    if (dut_forced > 0 && first_rate < 0) first_rate = rates[i];
    if (first_rate > 0 && rates[i] > first_rate) break;
  end
  $display("first forced releases at %0d Mcps (sorter %0d entries, disorder 1 us)", first_rate,
           SORTER_DEPTH);
  check(first_rate > 6, "forced releases at or below 6 Mcps");
  drain();
  final_checks(10000);
  finish(10000);
endtask

// a stray single raw before T behind a watermark past T + 2048, with the
// merge stalled so that the watermark waits in the pipeline
task automatic tag_stall_round(time_t t, int unsigned gap, output longint distance);
  longint first;
  longint stall_clocks;
  commit_time <= t;
  pending <= 1'b1;
  clocks(4);

  // fill the sorter and stage 5
  ready_pct = 0;
  clocks(2);
  for (int i = 0; i < SORTER_DEPTH + 1; i++)
    send(make_single(t - 48'd1_000_000 + 48'(i * 100), 1, 1500));
  wait_sent();
  clocks(4);

  // watermark, two idle beats when the gap is short, then the stray single
  send(make_idle(t + 48'd10_000), gap);
  if (gap < 2) begin
    send(make_idle(t - 48'd2_000_000));
    send(make_idle(t - 48'd2_000_000));
  end
  send(make_single(t - 48'd100, 3, 1000));
  first = n_accepted;
  wait_sent();
  @(negedge clk);
  distance = accept_edge[n_accepted-1] - accept_edge[first];

  // hold the stall well past the tag decision
  stall_clocks = 0;
  repeat (30) begin
    @(posedge clk);
    if (single_valid && !single_ready && m_sorter.size() == SORTER_DEPTH + 1) stall_clocks++;
  end
  check(stall_clocks == 30, $sformatf("sorter stalled on %0d of 30 clocks", stall_clocks));
  ready_pct = 100;
  while (m_sorter.size() > 0) @(posedge clk);
  clocks(10);

  // retire
  cur_tag <= !cur_tag;
  pending <= 1'b0;
  clocks(4);
endtask

task automatic test_tag_stall();
  tm_settings_t old_settings, new_settings;
  time_t  t;
  longint distance;
  longint filtered_before, late_before;
  check_stale_exact = 0;
  start();
  old_settings = default_settings();
  old_settings.stale_timeout = 32'd5000;
  new_settings = old_settings;
  new_settings.energy_low = 12'd2000;
  settings[0] <= old_settings;
  settings[1] <= new_settings;
  clocks(300);

  // accepted five clocks after the watermark: the new tag filters it
  t = local_time + 48'd4_000_000;
  filtered_before = m_counts[C_FILTERED];
  late_before = m_counts[C_LATE];
  tag_stall_round(t, 6, distance);
  check(distance >= 5, $sformatf("single %0d clocks after the watermark", distance));
  check(m_counts[C_FILTERED] == filtered_before + 1 && m_counts[C_LATE] == late_before,
        "stray single not filtered by the model in the first round");

  // accepted three clocks after it, held in stage 1: the old tag makes it late
  settings[0] <= new_settings;
  settings[1] <= old_settings;
  clocks(4);
  t = t + 48'd20_000_000;
  filtered_before = m_counts[C_FILTERED];
  late_before = m_counts[C_LATE];
  tag_stall_round(t, 0, distance);
  check(distance < 5, $sformatf("single %0d clocks after the watermark", distance));
  check(m_counts[C_LATE] == late_before + 1 && m_counts[C_FILTERED] == filtered_before,
        "stray single not late in the model in the second round");

  drain();
  final_checks(2 * (SORTER_DEPTH + 1));
  finish(100);
endtask

task automatic run_test(string name);
  case (name)
    "ingress_random_disorder": test_random_disorder();
    "ingress_merge_backpressure": test_merge_backpressure();
    "ingress_table_access": test_table_access();
    "ingress_reset_mid_traffic": test_reset_mid_traffic();
    "ingress_random_init": test_random_init();
    "ingress_watermarks_only": test_watermarks_only();
    "ingress_watermark_offset": test_watermark_offset();
    "ingress_forced_release": test_forced_release();
    "ingress_equal_times": test_equal_times();
    "ingress_time_wrap": test_time_wrap();
    "ingress_bank_swap_tags": test_bank_swap_tags();
    "ingress_energy_window": test_energy_window();
    "ingress_range_check": test_range_check();
    "ingress_invalid_kinds": test_invalid_kinds();
    "ingress_late_commit": test_late_commit();
    "ingress_stale_rejoin": test_stale_rejoin();
    "ingress_stale_long_silence": test_stale_long_silence();
    "ingress_marker_busy": test_marker_busy();
    "ingress_sorter_rate": test_sorter_rate();
    "ingress_tag_stall": test_tag_stall();
    default: begin
      $display("TEST FAILED: no test %s", name);
      $error("unknown test");
      $finish;
    end
  endcase
endtask
