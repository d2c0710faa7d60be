// tb_pcp_ingress: one sector ingress and its crystal table against a model of the
// ingress rules. +test=NAME selects the scenario.
module tb_pcp_ingress #(
    parameter int unsigned SECTOR = 5,
    parameter int unsigned N_CRYSTALS = 512,
    parameter int unsigned SORTER_DEPTH = 32,
    parameter longint unsigned MAX_CYCLES = 2000000
);
  import pcp_pkg::*;
  import pcp_tb_pkg::*;

  localparam time_t STEP = 48'd3906;
  localparam time_t WM_MARGIN = 48'd2048;
  localparam time_t DIS_MARGIN = 48'd252049;
  localparam time_t DB = 48'(DISORDER_BOUND);
  localparam int C_INVALID = 0;
  localparam int C_RANGE = 1;
  localparam int C_LATE = 2;
  localparam int C_STALE_LATE = 3;
  localparam int C_FILTERED = 4;
  localparam int C_SINGLES = 5;
  localparam int C_FORCED = 6;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #7.8125 clk = ~clk;

  // dut signals
  logic                                         tvalid = 1'b0;
  logic                                         tready;
  beat_t                                        tdata = '0;
  time_t                                        local_time = '0;
  tm_settings_t                                 settings            [2];
  logic                                         cur_tag = 1'b0;
  logic                                         pending = 1'b0;
  time_t                                        commit_time = '0;
  logic                                         late_commit;
  logic                                         table_read;
  logic         [         LOCAL_ID_W-1:0]       table_addr;
  cal_t                                         table_data          [2];
  logic                                         table_hold;
  single_t                                      single;
  logic                                         single_valid;
  logic                                         single_ready = 1'b0;
  time_t                                        horizon;
  logic                                         stale;
  logic                                         rejoin;
  logic                                         marker_busy = 1'b0;
  time_t                                        frontier = '0;
  logic                                         report = 1'b0;
  logic         [INGRESS_LOSS_CAUSES-1:0][31:0] loss_report;
  logic         [                    6:0][31:0] counts;
  logic                                         host_valid = 1'b0;
  logic                                         host_write = 1'b0;
  logic         [         LOCAL_ID_W-1:0]       host_addr = '0;
  logic                                         host_bank = 1'b0;
  cal_t                                         host_wdata = '0;
  logic                                         host_done;
  cal_t                                         host_rdata;

  pcp_ingress #(
      .SECTOR      (SECTOR),
      .N_CRYSTALS  (N_CRYSTALS),
      .SORTER_DEPTH(SORTER_DEPTH)
  ) dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_tvalid        (tvalid),
      .o_tready        (tready),
      .i_tdata         (tdata),
      .i_local_time    (local_time),
      .i_tm_settings   (settings),
      .i_tm_cur_tag    (cur_tag),
      .i_tm_pending    (pending),
      .i_tm_commit_time(commit_time),
      .o_late_commit   (late_commit),
      .o_table_read    (table_read),
      .o_table_addr    (table_addr),
      .i_table_data    (table_data),
      .i_table_hold    (table_hold),
      .o_single        (single),
      .o_single_valid  (single_valid),
      .i_single_ready  (single_ready),
      .o_horizon       (horizon),
      .o_stale         (stale),
      .o_rejoin        (rejoin),
      .i_marker_busy   (marker_busy),
      .i_frontier      (frontier),
      .i_report        (report),
      .o_loss_report   (loss_report),
      .o_counts        (counts)
  );

  pcp_crystal_table #(
      .N_CRYSTALS(N_CRYSTALS)
  ) u_table (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_read      (table_read),
      .i_read_addr (table_addr),
      .o_read_data (table_data),
      .o_hold      (table_hold),
      .i_host_valid(host_valid),
      .i_host_write(host_write),
      .i_host_addr (host_addr),
      .i_host_bank (host_bank),
      .i_host_wdata(host_wdata),
      .o_host_done (host_done),
      .o_host_rdata(host_rdata)
  );

  // ---------------------------------------------------------------------------
  // model of the ingress rules
  // ---------------------------------------------------------------------------
  typedef struct {
    single_t     s;
    int unsigned seq;
  } entry_t;

  entry_t      m_sorter      [$];
  int unsigned m_seq;
  time_t       m_h;
  bit          m_rejoined;
  time_t       m_rejoin_time;
  bit          m_seen_valid;
  time_t       m_seen;
  longint      m_counts      [7];
  longint      m_loss        [4];
  cal_t        m_table       [2] [N_CRYSTALS];
  longint      report_sum    [4];
  longint      n_released;

  // tag rule: terms of the beats accepted at least five clocks earlier
  localparam int TAG_CLOCKS = 5;
  longint m_term_edge [$];
  time_t  m_term_value[$];
  time_t  m_tag_h;
  bit     m_passed;

  function automatic void m_reset();
    m_sorter.delete();
    m_seq = 0;
    m_h = '1;
    m_tag_h = '1;
    m_passed = 0;
    m_term_edge.delete();
    m_term_value.delete();
    m_rejoined   = 0;
    m_seen_valid = 0;
    for (int c = 0; c < 7; c++) m_counts[c] = 0;
    for (int c = 0; c < 4; c++) begin
      m_loss[c] = 0;
      report_sum[c] = 0;
    end
  endfunction

  function automatic void m_count(int cause);
    m_counts[cause]++;
    if (cause <= C_STALE_LATE) m_loss[cause]++;
  endfunction

  function automatic void m_raise(time_t term);
    if (time_before(m_h, term)) m_h = term;
  endfunction

  function automatic void m_tag_term(longint accept_at, time_t term);
    m_term_edge.push_back(accept_at);
    m_term_value.push_back(term);
  endfunction

  // tag of a single accepted at an edge
  function automatic logic m_tag(longint accept_at, time_t stamp);
    while (m_term_edge.size() > 0 && m_term_edge[0] <= accept_at - TAG_CLOCKS) begin
      if (time_before(m_tag_h, m_term_value[0])) m_tag_h = m_term_value[0];
      void'(m_term_edge.pop_front());
      void'(m_term_value.pop_front());
    end
    if (!pending) m_passed = 0;
    else if (time_before(commit_time + WM_MARGIN, m_tag_h)) m_passed = 1;
    return (pending && (m_passed || time_at_or_before(commit_time, stamp))) ? !cur_tag : cur_tag;
  endfunction

  function automatic int m_oldest(bit after_horizon = 0);
    int best = -1;
    for (int i = 0; i < m_sorter.size(); i++) begin
      if (after_horizon && !time_before(m_h, m_sorter[i].s.stamp)) continue;
      if (best < 0 || time_before(
              m_sorter[i].s.stamp, m_sorter[best].s.stamp
          ) || (m_sorter[i].s.stamp == m_sorter[best].s.stamp &&
                m_sorter[i].seq < m_sorter[best].seq))
        best = i;
    end
    return best;
  endfunction

  function automatic void m_beat(beat_t b, time_t lt);
    logic tag;
    tm_settings_t s;
    time_t ahead, distance, x, term;
    cal_t cal;
    logic [23:0] product;
    energy_t e;
    int n_after, head;
    single_t single_in;
    if (b.kind == BEAT_RSVD2 || b.kind == BEAT_RSVD3) begin
      m_count(C_INVALID);
      return;
    end
    if (b.kind == BEAT_IDLE) begin
      m_raise(b.stamp - WM_MARGIN);
      m_tag_term(edge_n, b.stamp - WM_MARGIN);
      return;
    end
    if (b.crystal >= N_CRYSTALS) begin
      m_count(C_INVALID);
      return;
    end
    tag = m_tag(edge_n, b.stamp);
    s = settings[tag];
    ahead = b.stamp - lt;
    distance = ahead[47] ? lt - b.stamp : ahead;
    if (distance > {4'd0, s.ts_range, 12'd0}) begin
      m_count(C_RANGE);
      return;
    end
    if (!m_seen_valid || time_before(m_seen, b.stamp)) m_seen = b.stamp;
    m_seen_valid = 1;
    term = b.stamp - DIS_MARGIN;
    m_tag_term(edge_n, term);
    x = b.stamp;
    e = b.energy;
    if (s.cal_enable) begin
      cal = m_table[s.bank_select][b.crystal];
      product = b.energy * cal.gain;
      e = (product >> 11) > 4095 ? 12'd4095 : 12'(product >> 11);
      x = b.stamp + {{36{cal.offset[11]}}, cal.offset};
    end
    if (e < s.energy_low || e > s.energy_high) begin
      m_count(C_FILTERED);
      m_raise(term);
      return;
    end
    if (time_at_or_before(x, m_h)) begin
      if (m_rejoined && time_at_or_before(x, m_rejoin_time)) m_count(C_STALE_LATE);
      else m_count(C_LATE);
      m_raise(term);
      return;
    end
    m_raise(term);
    n_after = 0;
    foreach (m_sorter[i]) if (time_before(m_h, m_sorter[i].s.stamp)) n_after++;
    if (n_after >= SORTER_DEPTH) begin
      // entries at or before the horizon leave before the single reaches the sorter
      head = m_oldest(1);
      m_count(C_FORCED);
      m_h = m_sorter[head].s.stamp;
      if (time_at_or_before(x, m_h)) begin
        m_count(C_LATE);
        return;
      end
    end
    single_in.stamp = x;
    single_in.energy = e;
    single_in.crystal = {4'(SECTOR), b.crystal[10:0]};
    single_in.tag = tag;
    m_sorter.push_back('{s: single_in, seq: m_seq});
    m_seq++;
    m_count(C_SINGLES);
  endfunction

  // ---------------------------------------------------------------------------
  // stimulus settings
  // ---------------------------------------------------------------------------
  string       test_name;
  beat_t       beat_q                    [$];
  int unsigned gap_q                     [$];
  bit          rel_q                     [$];
  time_t       jump_pending = '0;
  longint      first_accept_edge = -1;
  longint      accept_edge               [longint];
  bit          gen_random = 0;
  int unsigned gen_valid_bp = 5000;
  time_t       gen_disorder = DB;
  int unsigned gen_beyond_pct = 0;
  time_t       gen_beyond = 3 * DB;
  int unsigned gen_idle_pct = 0;
  int unsigned gen_invalid_pct = 0;
  int unsigned gen_range_pct = 0;
  int unsigned gen_crystals = N_CRYSTALS;
  int unsigned ready_pct = 100;
  int unsigned report_pct = 0;
  int unsigned host_pct = 0;
  bit          frontier_follow = 1;
  time_t       time_step = STEP;
  longint      n_accepted;
  longint      n_gen_left;
  int unsigned gap_left;

  // monitor state
  longint      edge_n = -1;
  int          hold_cycles;
  int          host_wait;
  bit          host_busy;
  bit          report_prev;
  bit          pending_prev;
  bit          expect_late_commit;
  bit          rejoin_expected;
  time_t       rejoin_frontier;
  time_t       horizon_prev;
  bit          stale_prev;
  bit          busy_prev;
  longint      silence;
  longint      n_held_stale;
  longint      n_held_rejoin;
  longint      n_stale_rises;
  longint      n_rejoins;
  longint      n_late_commits;
  longint      n_host_reads;
  longint      n_host_writes;
  longint      n_forced_window;
  int          max_host_wait;
  bit          check_stale_exact = 1;
  bit          force_report = 0;
  single_t     released_log              [$];

  function automatic beat_t make_single(time_t stamp, int unsigned crystal, int unsigned energy);
    beat_t b = '0;
    b.kind = BEAT_SINGLE;
    b.crystal = 16'(crystal);
    b.energy = 12'(energy);
    b.stamp = stamp;
    b.reserved_high = {$urandom(), 14'($urandom())};
    b.reserved_low = 4'($urandom());
    return b;
  endfunction

  function automatic beat_t make_idle(time_t w);
    beat_t b = '0;
    b.kind = BEAT_IDLE;
    b.stamp = w;
    b.crystal = 16'($urandom());
    b.energy = 12'($urandom());
    return b;
  endfunction

  function automatic time_t rand_time(time_t span);
    longint unsigned r = {$urandom(), $urandom()};
    return (span == 0) ? '0 : time_t'(r % (span + 1));
  endfunction

  function automatic beat_t gen_beat();
    int unsigned pick = $urandom_range(0, 99);
    time_t stamp;
    if (pick < gen_idle_pct) return make_idle(local_time - DB - 1);
    pick = $urandom_range(0, 99);
    if (pick < gen_invalid_pct) begin
      beat_t b = make_single(
          local_time, $urandom_range(N_CRYSTALS, 65535), $urandom_range(0, 4095)
      );
      if ($urandom_range(0, 1)) b.kind = beat_kind_e'($urandom_range(2, 3));
      if ($urandom_range(0, 2) == 0) b.crystal = 16'($urandom_range(0, N_CRYSTALS - 1));
      if (b.crystal < N_CRYSTALS) b.kind = beat_kind_e'($urandom_range(2, 3));
      return b;
    end
    stamp = local_time - rand_time(gen_disorder);
    if ($urandom_range(0, 99) < gen_beyond_pct) stamp = stamp - rand_time(gen_beyond);
    if ($urandom_range(0, 99) < gen_range_pct) begin
      stamp = local_time + (($urandom_range(0, 1) ? 1 : -1) * (48'd1 << $urandom_range(30, 46)));
    end
    return make_single(stamp, $urandom_range(0, gen_crystals - 1), $urandom_range(0, 4095));
  endfunction

  // ---------------------------------------------------------------------------
  // monitor, model step and drivers, once per clock
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    bit accepted;
    int idx;

    // a host write lands in the held clock, in reset too
    if (host_valid && table_hold && !table_read && host_write)
      m_table[host_bank][host_addr] = host_wdata;

    if (!rst_n) begin
      check(!tready, "TREADY high in reset");
      first_accept_edge = -1;
      m_reset();
      edge_n = -1;
      silence = 0;
      stale_prev = 0;
      busy_prev = 0;
      horizon_prev = '1;
      report_prev = 0;
      pending_prev = 0;
      expect_late_commit = 0;
      rejoin_expected = 0;
      host_busy = 0;
      host_valid <= 1'b0;
    end else begin
      edge_n++;

      // link handshake rules
      if (edge_n == 0) check(!tready, "TREADY high in the first cycle after reset");
      if (edge_n >= 1 && !tready)
        check(table_hold || (single_valid && !single_ready) || (stale && marker_busy), $sformatf(
              "TREADY low without cause at edge %0d", edge_n));

      // offered single against the horizon
      if (single_valid)
        check(stale || time_at_or_before(single.stamp, horizon),
              "single offered after the horizon");

      // horizon: forward only, never ahead of the model
      if (rejoin_expected) begin
        check(rejoin, "o_rejoin missing after a rejoin");
        check(horizon == rejoin_frontier, $sformatf(
              "horizon %h at rejoin, frontier %h", horizon, rejoin_frontier));
        rejoin_expected = 0;
      end else begin
        check(!rejoin, "o_rejoin without a rejoin");
        if (edge_n >= 1)
          check(time_at_or_before(horizon_prev, horizon), $sformatf(
                "horizon moved back %h -> %h", horizon_prev, horizon));
      end
      check(time_at_or_before(horizon, m_h) || stale, $sformatf(
            "horizon %h ahead of the model %h", horizon, m_h));
      horizon_prev = horizon;

      // late commit pulse, one clock after the request
      check(late_commit == expect_late_commit, $sformatf(
            "o_late_commit %b, model %b", late_commit, expect_late_commit));
      if (late_commit) n_late_commits++;
      expect_late_commit = pending && !pending_prev && m_seen_valid &&
          time_at_or_before(commit_time, m_seen);
      pending_prev = pending;
      if (!pending) m_passed = 0;

      // loss reports, one clock after i_report
      if (report_prev) for (int c = 0; c < 4; c++) report_sum[c] += loss_report[c];
      report_prev = report;

      // stale timing
      if (stale && !stale_prev) begin
        n_stale_rises++;
        check(!busy_prev, "stale declared while the marker was busy");
        check(silence >= settings[cur_tag].stale_timeout, $sformatf(
              "stale after %0d silent clocks", silence));
        if (check_stale_exact)
          check(
              silence == settings[cur_tag].stale_timeout, $sformatf(
              "stale after %0d silent clocks, timeout %0d", silence, settings[cur_tag].stale_timeout
              ));
        m_seen_valid = 0;
      end
      if (!stale && stale_prev) check(0, "stale dropped without a rejoin");
      stale_prev = stale;
      if (!stale && marker_busy && silence >= settings[cur_tag].stale_timeout) n_held_stale++;
      silence   = tvalid ? 0 : silence + 1;
      busy_prev = marker_busy;

      // rejoin on the first offer of a stale sector, held while the marker is busy
      if (stale && tvalid && marker_busy) n_held_rejoin++;
      if (stale && tvalid && !marker_busy) begin
        m_h = frontier;
        m_tag_h = frontier;
        m_term_edge.delete();
        m_term_value.delete();
        if (pending && time_before(commit_time + WM_MARGIN, frontier)) m_passed = 1;
        m_rejoined = 1;
        m_rejoin_time = frontier;
        rejoin_expected = 1;
        rejoin_frontier = frontier;
        n_rejoins++;
        stale_prev = 0;
      end

      if (host_busy) begin
        host_wait++;
        if (host_done) begin
          if (!host_write) begin
            check(host_rdata == m_table[host_bank][host_addr], $sformatf(
                  "table read bank %0d crystal %0d: %h, model %h",
                  host_bank,
                  host_addr,
                  host_rdata,
                  m_table[host_bank][host_addr]
                  ));
            n_host_reads++;
          end else n_host_writes++;
          check(host_wait <= 4, $sformatf("host access took %0d clocks", host_wait));
          if (host_wait > max_host_wait) max_host_wait = host_wait;
          host_busy = 0;
          host_valid <= 1'b0;
        end
      end else check(!host_done, "o_host_done without a request");

      // released single against the model
      if (single_valid && single_ready) begin
        idx = m_oldest();
        if (idx < 0) check(0, "single released, model empty");
        else begin
          check(single == m_sorter[idx].s, $sformatf(
                "released %h %0d %h %b, model %h %0d %h %b",
                single.stamp,
                single.energy,
                single.crystal,
                single.tag,
                m_sorter[idx].s.stamp,
                m_sorter[idx].s.energy,
                m_sorter[idx].s.crystal,
                m_sorter[idx].s.tag
                ));
          m_sorter.delete(idx);
        end
        released_log.push_back(single);
        n_released++;
      end

      // accepted beat into the model
      accepted = tvalid && tready;
      if (accepted) begin
        accept_edge[n_accepted] = edge_n;
        m_beat(tdata, local_time);
        n_accepted++;
        if (first_accept_edge < 0) first_accept_edge = edge_n;
      end

      // drive the link
      if (!tvalid || accepted) begin
        if (gap_left > 0) begin
          gap_left--;
          tvalid <= 1'b0;
        end else if (beat_q.size() > 0) begin
          beat_t b;
          b = beat_q.pop_front();
          gap_left = gap_q.pop_front();
          // a relative stamp counts from the local time of the cycle that presents it
          if (rel_q.pop_front()) b.stamp = b.stamp + local_time + time_step + jump_pending;
          tvalid <= 1'b1;
          tdata  <= b;
        end else if (gen_random && n_gen_left > 0 && $urandom_range(0, 9999) < gen_valid_bp) begin
          tvalid <= 1'b1;
          tdata  <= gen_beat();
          n_gen_left--;
        end else begin
          tvalid <= 1'b0;
        end
      end

      // drive the merge side and the host port
      single_ready <= ($urandom_range(0, 99) < ready_pct);
      report <= force_report || ($urandom_range(0, 99) < report_pct);
      if (!host_busy && host_pct > 0 && $urandom_range(0, 99) < host_pct) begin
        host_busy = 1;
        host_wait = 0;
        host_valid <= 1'b1;
        host_write <= $urandom_range(0, 1);
        host_addr  <= LOCAL_ID_W'($urandom_range(0, N_CRYSTALS - 1));
        host_bank  <= $urandom_range(0, 1);
        host_wdata <= cal_t'({12'($urandom_range(1024, 4095)), 12'($urandom())});
      end
    end

    local_time <= local_time + time_step + jump_pending;
    if (frontier_follow) frontier <= local_time + jump_pending - 2 * DB;
    jump_pending = '0;
  end

  // watchdog
  longint cycles = 0;
  always @(posedge clk) begin
    cycles++;
    if (cycles > MAX_CYCLES) begin
      $display("TEST FAILED: watchdog, %0d cycles", cycles);
      $error("watchdog expired");
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // scenario helpers
  // ---------------------------------------------------------------------------
  task automatic clocks(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic send(beat_t b, int unsigned gap = 0, bit relative = 0);
    beat_q.push_back(b);
    gap_q.push_back(gap);
    rel_q.push_back(relative);
  endtask

  task automatic wait_sent();
    while (beat_q.size() > 0 || tvalid) @(posedge clk);
  endtask

  task automatic wait_random_done();
    while (n_gen_left > 0 || beat_q.size() > 0 || tvalid) @(posedge clk);
  endtask

  task automatic do_reset(int n = 4);
    rst_n <= 1'b0;
    host_valid <= 1'b0;
    clocks(n);
    rst_n <= 1'b1;
  endtask

  // table contents by host writes, one access at a time
  task automatic host_access(bit write, int unsigned addr, bit bank, cal_t wdata);
    while (host_busy) @(posedge clk);
    host_busy = 1;
    host_wait = 0;
    host_valid <= 1'b1;
    host_write <= write;
    host_addr  <= LOCAL_ID_W'(addr);
    host_bank  <= bank;
    host_wdata <= wdata;
    @(posedge clk);
    while (host_busy) @(posedge clk);
  endtask

  task automatic fill_table(bit unity);
    for (int c = 0; c < N_CRYSTALS; c++) begin
      for (int b = 0; b < 2; b++) begin
        cal_t v;
        v.gain   = unity ? 12'd2048 : 12'($urandom_range(1024, 4095));
        v.offset = unity ? 12'd0 : 12'($urandom());
        host_access(1, c, b, v);
      end
    end
  endtask

  function automatic tm_settings_t default_settings();
    tm_settings_t s = '0;
    s.window = 11'd1000;
    s.delay = 16'd25000;
    s.policy = POLICY_ALL;
    s.energy_low = 12'd0;
    s.energy_high = 12'd4095;
    s.stale_timeout = 32'd65536;
    s.ts_range = 32'hFFFF_FFFF;
    s.cal_enable = 1'b0;
    s.bank_select = 1'b0;
    return s;
  endfunction

  // drain: stop the link until the sector is stale and the sorter is empty
  task automatic drain();
    wait_random_done();
    wait_sent();
    ready_pct = 100;
    // a sector already silent past the new timeout goes stale at once
    if (silence >= 64) check_stale_exact = 0;
    if (!stale) begin
      tm_settings_t s0 = settings[0];
      tm_settings_t s1 = settings[1];
      s0.stale_timeout = 32'd64;
      s1.stale_timeout = 32'd64;
      settings[0] <= s0;
      settings[1] <= s1;
    end
    while (m_sorter.size() > 0 || !stale) @(posedge clk);
    clocks(4);
  endtask

  // end checks: counters and the sum of the loss reports against the model
  task automatic final_checks(longint min_released);
    report_pct = 0;
    clocks(2);
    force_report = 1;
    @(posedge clk);
    force_report = 0;
    clocks(4);
    for (int c = 0; c < 7; c++)
      check(counts[c] == 32'(m_counts[c]), $sformatf(
            "counter %0d: %0d, model %0d", c, counts[c], m_counts[c]));
    for (int c = 0; c < 4; c++)
      check(report_sum[c] == m_loss[c], $sformatf(
            "loss reports %0d: %0d, model %0d", c, report_sum[c], m_loss[c]));
    check(m_sorter.size() == 0, $sformatf("%0d singles never released", m_sorter.size()));
    $display("accepted %0d beats, released %0d singles, counts %p", n_accepted, n_released,
             m_counts);
    $display("stale %0d, rejoins %0d, late commits %0d, host reads %0d writes %0d (max %0d clocks)",
             n_stale_rises, n_rejoins, n_late_commits, n_host_reads, n_host_writes, max_host_wait);
    check(n_released >= min_released, $sformatf(
          "only %0d singles released, at least %0d expected", n_released, min_released));
  endtask

  task automatic start();
    settings[0] = default_settings();
    settings[1] = default_settings();
    rst_n <= 1'b0;
    clocks(4);
    rst_n <= 1'b1;
    clocks(1);
  endtask

  task automatic random_traffic(longint n);
    n_gen_left = n;
    gen_random = 1;
  endtask

  // ---------------------------------------------------------------------------
  // scenarios
  // ---------------------------------------------------------------------------
  `include "tb_pcp_ingress_tests.svh"

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "ingress_random_disorder";
    $display("test %s", test_name);
    run_test(test_name);
  end

endmodule
