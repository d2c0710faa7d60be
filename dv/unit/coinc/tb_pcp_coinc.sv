module tb_pcp_coinc;

  import pcp_pkg::*;
  import pcp_tb_pkg::*;
  import pcp_coinc_model_pkg::*;

  parameter int unsigned MAX_CYCLES = 400000;

  logic clk;
  logic clk_rst_n;
  logic mid_rst_n;
  logic rst_n;

  item_t in_items[LANES];
  logic [LANES-1:0] in_valid;
  logic in_ready;
  time_t horizon;
  tm_settings_t settings[2];
  logic cur_tag;
  logic pending;
  item_t out_items[LANES];
  logic [LANES-1:0] out_valid;
  logic out_ready;
  logic retire;
  logic [4:0][31:0] counts;

  pcp_tb_clk #(
      .MAX_CYCLES(MAX_CYCLES)
  ) u_clk (
      .o_clk  (clk),
      .o_rst_n(clk_rst_n)
  );

  assign rst_n = clk_rst_n && mid_rst_n;

  pcp_coinc dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_items       (in_items),
      .i_valid       (in_valid),
      .o_ready       (in_ready),
      .i_horizon     (horizon),
      .i_tm_settings (settings),
      .i_tm_cur_tag  (cur_tag),
      .i_tm_pending  (pending),
      .o_items       (out_items),
      .o_valid       (out_valid),
      .i_ready       (out_ready),
      .o_epoch_retire(retire),
      .o_counts      (counts)
  );

  // scenario
  string scenario;
  int seed;
  int window;
  int delay;
  int policy;
  int lag;
  int offer_pct;
  int ready_pct;
  int min_coinc;
  bit random_mask;

  // the last single waits until the horizon alone has released the output
  bit hold_last;
  bit last_released;
  int release_clocks;

  coinc_model model;
  item_t stream[$];
  time_t next_mark;
  time_t commit_time;
  bit commit;
  time_t last_time;

  // driver and monitor state
  bit driving;
  int sent;
  item_t got[$];
  int retires;
  longint drive_cycles;
  longint singles_taken;
  longint prompts_seen;
  longint delayeds_seen;
  // clock of each output item and of the last single taken, for the output rate
  longint got_cycle[$];
  longint last_take_cycle;

  bit coarse_energy;
  bit narrow_delayed;
  int n_tokens;
  bit end_mark;
  int old_windows;

  // delay-line credits: stream positions of the closer and of the singles five and six places
  // after it, and the lane and clock offset that each must be taken in
  string credit_case;
  bit no_tokens;
  int credit_keys[$];
  int credit_lanes[$];
  int credit_clocks[$];
  longint taken_cycle[int];
  int taken_lane[int];

  // stream positions of the closers of the delayed-match runs
  int closers[$];
  bit dm_token;
  int openers;
  int burst;
  // every item must be taken within this many clocks of the first offer, if set
  int take_within;

  function automatic int urand(int lo, int hi);
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  // coarse energies make equal energy sums common
  function automatic int pick_energy();
    return coarse_energy ? 1000 * urand(1, 3) : urand(0, 4095);
  endfunction

  function automatic item_t make_single(time_t stamp, int sector, int local_id, int energy,
                                        bit tag);
    item_t it;
    it = '0;
    it.kind = ITEM_SINGLE;
    it.stamp = stamp;
    it.sector = sector_t'(sector);
    it.crystal_a = crystal_t'(sector * 2048 + local_id);
    it.energy = energy_t'(energy);
    it.tag = tag;
    return it;
  endfunction

  function automatic void add_token(item_kind_e kind, time_t stamp, int sector);
    item_t it;
    it = '0;
    it.kind = kind;
    it.stamp = stamp;
    it.sector = sector_t'(sector);
    if (kind == ITEM_LOSS) begin
      it.code  = 4'(urand(0, 3));
      it.value = 32'(urand(1, 9));
    end
    stream.push_back(it);
  endfunction

  // a single, after the time marks it passes
  function automatic void add_single(time_t stamp, int sector, int local_id, int energy,
                                     int force_tag = -1);
    bit tag;
    tag = 0;
    while (at_or_after(
        stamp, next_mark
    )) begin
      item_t mark;
      mark = '0;
      mark.kind = ITEM_TIME_MARK;
      mark.stamp = next_mark;
      mark.flag = commit && (next_mark == commit_time);
      stream.push_back(mark);
      next_mark = next_mark + TIME_MARK_PERIOD;
    end
    if (commit) begin
      // the raw time decides the tag; the offset moves it up to 2047 LSBs
      time_t raw;
      raw = stamp - time_t'(urand(-2047, 2047));
      tag = at_or_after(raw, commit_time);
      if (force_tag >= 0) tag = force_tag[0];
    end
    stream.push_back(make_single(stamp, sector, local_id, energy, tag));
    last_time = stamp;
    if (!no_tokens && urand(0, 99) < 2) add_token(item_kind_e'(urand(4, 6)), stamp, urand(0, 15));
  endfunction

  function automatic void start_at(time_t stamp);
    longint unsigned k;
    k = longint'(stamp) / longint'(TIME_MARK_PERIOD) + 1;
    next_mark = time_t'((k * longint'(TIME_MARK_PERIOD)) % TIME_MOD);
    last_time = stamp;
  endfunction

  function automatic void random_singles(int count, int gap_lo, int gap_hi, int same_pct);
    time_t now;
    now = last_time;
    for (int i = 0; i < count; i++) begin
      if (urand(0, 99) >= same_pct) now = now + time_t'(urand(gap_lo, gap_hi));
      add_single(now, urand(0, 15), urand(0, 2047), pick_energy());
    end
  endfunction

  // a burst of n singles within span LSBs, some on one crystal
  function automatic void cluster(int n, int span);
    time_t base;
    int crystal;
    base = last_time + time_t'(20000);
    crystal = urand(0, 2047);
    for (int i = 0; i < n; i++) begin
      int sector;
      sector = urand(0, 15);
      add_single(base + time_t'((span * i) / (n > 1 ? n - 1 : 1)), sector,
                 (i % 3 == 0) ? crystal : urand(0, 2047), pick_energy());
    end
  endfunction

  function automatic tm_settings_t make_settings(int w, int d, int pol, bit rnd_mask);
    tm_settings_t s;
    s = '0;
    s.window = WINDOW_W'(w);
    s.delay = DELAY_W'(d);
    s.policy = policy_e'(pol);
    for (int i = 0; i < MAX_SECTORS; i++) begin
      for (int j = 0; j < MAX_SECTORS; j++) begin
        s.fov_mask[i][j] = (j >= i) && (!rnd_mask || urand(0, 99) < 60);
      end
    end
    return s;
  endfunction

  // 64 openers 990 LSBs apart take every delay-line entry (W = 250, D = 64000). The first
  // window stops at base + 64250 and the second starts at base + 64990. A probe in the window
  // of the single six places after the closer and not of the one before shows which opened.
  function automatic void credit_single(time_t stamp, int sector, bit key, int lane, int clock);
    if (key) begin
      credit_keys.push_back(stream.size());
      credit_lanes.push_back(lane);
      credit_clocks.push_back(clock);
    end
    add_single(stamp, sector, stream.size() % 2048, 1000);
  endfunction

  function automatic void credit_openers(time_t base);
    for (int k = 0; k < 64; k++) credit_single(base + time_t'(990 * k), k % 16, 0, 0, 0);
  endfunction

  function automatic void build_credit_return();
    time_t base;
    no_tokens = 1;
    credit_keys.delete();
    credit_lanes.delete();
    credit_clocks.delete();
    start_at(48'd249_800_000);
    base = last_time;
    // a token ahead moves every single one lane on and takes no place
    if (credit_case == "dropped") add_token(ITEM_LOSS, base, 3);
    credit_openers(base);
    case (credit_case)
      "second_lane": begin
        // a live single of the first window in lane 0 puts the closer in lane 1, so places 5
        // and 6 share a clock
        credit_single(base + 48'd64240, 1, 0, 0, 0);
        credit_single(base + 48'd64260, 2, 1, 1, 0);
        for (int k = 1; k <= 7; k++)
        credit_single(base + time_t'(64260 + 100 * k), 2 + k, k >= 5 && k <= 6, k == 6, 3);
        credit_single(base + 48'd128920, 11, 0, 0, 0);
        credit_single(base + 48'd129050, 12, 0, 0, 0);
      end
      "dropped", "dropped_second_lane": begin
        // seven live singles in the first window make places 1 and 3 WINDOW_FULL
        for (int k = 0; k < 7; k++) credit_single(base + time_t'(64200 + 8 * k), k, 0, 0, 0);
        credit_single(base + 48'd64260, 7, 1, credit_case != "dropped", 0);
        credit_single(base + 48'd64262, 8, 0, 0, 0);
        credit_single(base + 48'd64455, 9, 0, 0, 0);
        credit_single(base + 48'd64456, 10, 0, 0, 0);
        credit_single(base + 48'd64720, 11, 0, 0, 0);
        if (credit_case == "dropped") begin
          credit_single(base + 48'd64780, 12, 1, 1, 2);
          credit_single(base + 48'd64840, 13, 1, 0, 3);
        end else begin
          credit_single(base + 48'd64780, 12, 1, 0, 3);
          credit_single(base + 48'd64840, 13, 1, 1, 3);
        end
        credit_single(base + 48'd64900, 14, 0, 0, 0);
        credit_single(base + 48'd128820, 15, 0, 0, 0);
        credit_single(base + 48'd128880, 0, 0, 0, 0);
      end
      default: begin
        credit_single(base + 48'd64260, 1, 1, 0, 0);
        for (int k = 1; k <= 7; k++)
        credit_single(base + time_t'(64260 + 100 * k), 1 + k, k >= 5 && k <= 6, k == 5, 2 + k / 6);
        credit_single(base + 48'd128820, 10, 0, 0, 0);
        credit_single(base + 48'd128890, 11, 0, 0, 0);
      end
    endcase
  endfunction

  // One tag, openers 2 ns apart, then a single 32 ns after the last of them, inside the last
  // three of their delayed windows and past the others. With more openers than a list has
  // slots the windows that cover the single wait in the line behind windows it has passed.
  function automatic void build_openers(int count);
    time_t base;
    no_tokens = 1;
    start_at(48'd30_000_000);
    base = last_time + 48'd20000;
    if (dm_token) add_token(ITEM_LOSS, base, 3);
    for (int k = 0; k < count; k++)
    add_single(base + time_t'(500 * k), k % 16, 10 + k, 1000 + 100 * k);
    add_single(base + time_t'(500 * (count - 1) + 8000), count % 16, 20, 1500);
  endfunction

  // Runs that each start with every delay-line entry taken. A closer passes one window (or
  // two, where the run before it left a gap) and the singles after it come 100 LSBs apart,
  // so each place from 1 to 8 is tried. Two probes per run fall in the window of the single
  // six places after the closer, one also in the window before it and one in the window
  // after it.
  function automatic void dm_run(time_t gap, int places, int token_after, int second_closer);
    time_t stamp;
    closers.push_back(stream.size());
    stamp = gap + 48'd10;
    add_single(stamp, 1, stream.size() % 2048, 1000);
    for (int k = 1; k <= places; k++) begin
      if (k == second_closer) stamp = gap + 48'd1000;
      else stamp = stamp + 48'd100;
      add_single(stamp, (1 + k) % 16, stream.size() % 2048, 1000 + 10 * k);
      if (k == token_after) add_token(ITEM_STALE, stamp, 4);
    end
  endfunction

  function automatic void build_delay_places();
    time_t base;
    time_t gap[10];
    time_t sixth[$];
    no_tokens = 1;
    closers.delete();
    start_at(48'd20_000_000);
    base = last_time + 48'd20000;
    credit_openers(base);
    for (int k = 0; k < 10; k++) gap[k] = base + time_t'(64250 + 990 * k);
    dm_run(gap[0], 7, 0, 0);
    dm_run(gap[1], 8, 0, 0);
    dm_run(gap[2], 7, 0, 0);
    // nothing passes window 3, so the closer in gap 4 gives back two entries
    dm_run(gap[4], 8, 0, 0);
    // the single at place 3 passes window 6 and gives back an entry of its own
    dm_run(gap[5], 9, 0, 3);
    dm_run(gap[7], 7, 2, 0);
    dm_run(gap[8], 7, 5, 0);
    dm_run(gap[9], 8, 0, 0);
    // probes, 64000 on
    foreach (closers[r]) begin
      int p;
      int n;
      p = closers[r];
      n = 0;
      while (n < 6) begin
        p++;
        if (stream[p].kind == ITEM_SINGLE) n++;
      end
      sixth.push_back(stream[p].stamp);
    end
    foreach (sixth[r]) begin
      add_single(sixth[r] + 48'd64030, 2, 100 + r, 1200);
      add_single(sixth[r] + 48'd64160, 3, 200 + r, 1300);
    end
  endfunction

  // Three openers whose delayed windows the last single of a burst falls in, at the end of
  // the first, inside the second and at the start of the third. The far last single is held
  // back, so the horizon passes the three windows right behind the burst.
  function automatic void build_burst_close();
    time_t t0;
    no_tokens = 1;
    start_at(48'd40_000_000);
    t0 = last_time + 48'd20000;
    add_single(t0, 1, 11, 2000);
    add_single(t0 + 48'd400, 2, 12, 2100);
    add_single(t0 + 48'd1000, 3, 13, 2200);
    for (int k = burst - 1; k >= 0; k--)
    add_single(t0 + 48'd9000 - time_t'(50 * k), 4 + k, 20 + k, 1000 + 50 * k);
  endfunction

  // Old-epoch window j ends at e_j = C + 1000 (j + 1) and holds one live single, the
  // new-epoch single at e_j - 100, which also passes window j - 1. Every single after
  // the flagged mark therefore passes an old window, so a full hold finds one in its
  // clock whichever single waits there. The new singles pair among themselves in
  // prompt and delayed windows and fill the hold long before the last old window ends.
  function automatic void build_hold_pass();
    commit = 1;
    no_tokens = 1;
    commit_time = 48'd250_000_000 * 4;
    start_at(commit_time - 48'd70000);
    for (int j = 0; j < old_windows; j++) begin
      add_single(commit_time - 48'd63250 + time_t'(1000 * j), j % 16, urand(0, 2047), pick_energy(), 0);
    end
    for (int j = 0; j < old_windows + 20; j++) begin
      add_single(commit_time + 48'd900 + time_t'(1000 * j), urand(0, 15), urand(0, 2047), pick_energy(), 1);
    end
  endfunction

  // An old-tag single at the flagged mark with W = 8 ns, then new-tag singles 42 LSBs apart
  // with W = 1 ns across its span, about 47 of them, so the old window fills after 8. The
  // old singles ahead keep their prompt and delayed windows clear of the new singles.
  // With +narrow_delayed the new singles lie 240 LSBs apart in the old delayed window
  // instead, one prompt pair each, so the hold cannot fill while that window is open.
  function automatic void build_narrow_w();
    commit = 1;
    commit_time = 48'd250_000_000 * 4;
    start_at(commit_time - 48'd24000);
    random_singles(8, 1500, 2500, 0);
    add_single(commit_time, 1, 100, pick_energy(), 0);
    if (narrow_delayed) begin
      for (int k = 0; 240 * k <= window; k++)
        add_single(commit_time + time_t'(delay + 240 * k), urand(0, 15), urand(0, 2047),
                   pick_energy(), 1);
    end else begin
      for (int k = 1; 42 * k <= window; k++)
        add_single(commit_time + time_t'(42 * k), urand(0, 15), urand(0, 2047), pick_energy(), 1);
    end
  endfunction

  // The hand-worked case of the model self-test, with W = 8 ns and D = 64 ns before the
  // mark and W = 1 ns and D = 32 ns after it: openers 1 to 8 at T + 9000 to 9070, then
  // +rank_fill live singles 125 LSBs apart from T + 16000 in the old delayed window, then
  // one at T + 17250 inside all nine windows. With 8 the old window is full and is left
  // out, with 7 it starts earliest and the window of opener 8 is left out instead.
  function automatic void build_narrow_rank();
    int fill;
    if (!$value$plusargs("rank_fill=%d", fill)) fill = 8;
    commit = 1;
    no_tokens = 1;
    commit_time = 48'd250_000_000 * 4;
    start_at(commit_time - 48'd2000);
    add_single(commit_time, 1, 100, pick_energy(), 0);
    for (int k = 0; k < 8; k++)
      add_single(commit_time + 48'd9000 + time_t'(10 * k), k + 2, urand(0, 2047), pick_energy(), 1);
    for (int k = 0; k < fill; k++)
      add_single(commit_time + 48'd16000 + time_t'(125 * k), urand(0, 15), urand(0, 2047),
                 pick_energy(), 1);
    add_single(commit_time + 48'd17250, 12, 1200, pick_energy(), 1);
  endfunction

  typedef struct {
    time_t stamp;
    bit    tag;
  } planned_t;

  function automatic void plan_burst(ref planned_t plan[$], input time_t from, input int count,
                                     input int gap);
    time_t at;
    at = from;
    for (int k = 0; k < count; k++) begin
      at = at + time_t'(urand(0, gap));
      plan.push_back('{at, 1'b1});
    end
  endfunction

  // Four old-tag singles within 3.2 ns of the flagged mark, W = 8 ns, among sparse new-tag
  // singles and bursts of 8 to 12 inside 1 ns, the first right after the mark, which fills
  // the old prompt windows. Each burst has an echo D later. With a short old D a burst lies
  // in the old delayed windows as well, which fills them, and two singles lie in those and
  // in the delayed windows of eight new openers. With a long one the old delayed windows
  // start past the last new single, so a full hold closes none that holds a pair.
  function automatic void build_narrow_random();
    planned_t plan[$];
    time_t now;
    commit = 1;
    commit_time = 48'd250_000_000 * 4;
    start_at(commit_time - 48'd3000);
    for (int k = 0; k < 4; k++)
      plan.push_back('{commit_time - 48'd800 + time_t'(urand(0, 1600)), 1'b0});
    plan_burst(plan, commit_time + 48'd200, 10, 20);
    if (settings[0].delay < 30000) begin
      plan_burst(plan, commit_time + time_t'(settings[0].delay) + 48'd900, 10, 20);
      // eight openers past the old prompt windows, and two singles in all their delayed
      // windows and in the old ones
      plan_burst(plan, commit_time + 48'd3000, 8, 12);
      plan.push_back('{commit_time + 48'd3150 + time_t'(settings[1].delay), 1'b1});
      plan.push_back('{commit_time + 48'd3220 + time_t'(settings[1].delay), 1'b1});
    end
    now = commit_time + 48'd400;
    while (at_or_after(commit_time + 48'd40000, now)) begin
      now = now + time_t'(urand(0, 900));
      plan.push_back('{now, 1'b1});
      if (urand(0, 99) < 3) begin
        plan_burst(plan, now, urand(8, 12), 25);
        plan_burst(plan, now + time_t'(settings[1].delay) + time_t'(urand(0, 100)), urand(9, 12),
                   20);
      end
    end
    plan.sort() with (item.stamp);
    foreach (plan[k])
      add_single(plan[k].stamp, urand(0, 15), urand(0, 2047), pick_energy(), plan[k].tag);
  endfunction

  function automatic void build();
    stream.delete();
    commit = 0;
    case (scenario)
      "sliding": begin
        start_at(48'd1_000_000);
        // 0, 3 and 5 ns with a 4 ns window: (0,3) and (3,5)
        add_single(last_time + 48'd20000, 1, 10, 500);
        add_single(last_time + 48'd750, 2, 20, 500);
        add_single(last_time + 48'd500, 3, 30, 500);
        for (int n = 1; n <= 9; n++) cluster(n, 0);
        for (int n = 1; n <= 9; n++) cluster(n, window / 2);
        for (int n = 2; n <= 9; n++) cluster(n, window);
        for (int n = 2; n <= 9; n++) cluster(n, window + 1);
        random_singles(3000, 0, 2 * window, 10);
      end
      "policy": begin
        start_at(48'd5_000_000);
        for (int n = 2; n <= 9; n++) cluster(n, window / 2);
        for (int r = 0; r < 40; r++) cluster(urand(2, 5), urand(0, window));
        random_singles(3000, 0, 2 * window, 10);
      end
      "delayed": begin
        start_at(48'd7_000_000);
        for (int r = 0; r < 60; r++) begin
          time_t opener;
          opener = last_time + time_t'(urand(3 * delay, 4 * delay));
          add_single(opener, urand(0, 15), urand(0, 2047), pick_energy());
          // live singles in its delayed window, one of them a prompt pair
          add_single(opener + time_t'(delay), urand(0, 15), urand(0, 2047), urand(0, 4095));
          add_single(opener + time_t'(delay + window / 3), urand(0, 15), urand(0, 2047), urand(
                     0, 4095));
          add_single(opener + time_t'(delay + window / 2), urand(0, 15), urand(0, 2047), urand(
                     0, 4095));
          add_single(opener + time_t'(delay + window), urand(0, 15), urand(0, 2047), urand(0, 4095
                     ));
          add_single(opener + time_t'(delay + window + 1), urand(0, 15), urand(0, 2047), urand(
                     0, 4095));
        end
        random_singles(3000, 0, 3 * window, 10);
      end
      "wrap": begin
        // prompt and delayed windows open across the wrap of scanner time
        start_at(48'hFFFF_FFFF_FFFF - time_t'(delay) - 48'd20000);
        random_singles(1500, 0, window, 10);
      end
      "commit", "hold": begin
        commit = 1;
        commit_time = 48'd250_000_000 * 4;
        start_at(commit_time - 48'd150_000);
        if (scenario == "hold") begin
          // sparse old windows, then new prompts dense enough to fill the hold
          // while the delay line stays below its limit
          random_singles(100, 1200, 2000, 0);
          random_singles(400, 300, 500, 0);
        end else begin
          while (at_or_after(commit_time - 48'd4500, last_time)) random_singles(1, 0, 600, 10);
          // an isolated new-epoch pair anchored before the flagged mark
          add_single(commit_time - 48'd1800, 3, 100, 4000, 1);
          add_single(commit_time - 48'd1700, 9, 200, 4000, 1);
          // an old-epoch pair anchored after it
          add_single(commit_time + 48'd1100, 4, 300, 4000, 0);
          add_single(commit_time + 48'd1300, 10, 400, 4000, 1);
          last_time = commit_time + 48'd4000;
          random_singles(500, 0, 600, 10);
        end
      end
      "hold_pass": build_hold_pass();
      "narrow_w": build_narrow_w();
      "narrow_random": build_narrow_random();
      "narrow_rank": build_narrow_rank();
      "token_stall": begin
        // Tokens take entries of the enumeration's buffer but no slots of the ring,
        // so with the output rarely ready the buffer fills before the ring does.
        start_at(48'd17_000_000);
        no_tokens = 1;
        for (int r = 0; r < 40; r++) begin
          time_t pair;
          pair = last_time + 48'd5000;
          add_single(pair, urand(0, 15), urand(0, 2047), pick_energy());
          add_single(pair + 48'd100, urand(0, 15), urand(0, 2047), pick_energy());
          for (int k = 0; k < 3; k++) add_token(item_kind_e'(urand(4, 6)), pair + 48'd100, urand(0, 15));
        end
      end
      "commit_close": begin
        // The last old-epoch single comes after the flagged mark and before a gap,
        // so the horizon closes its windows while the old epoch is otherwise
        // complete.
        commit = 1;
        commit_time = 48'd250_000_000 * 4;
        start_at(commit_time - 48'd150_000);
        while (at_or_after(commit_time - 48'd40000, last_time)) random_singles(1, 0, 600, 10);
        // At most 7 windows may cover that single, and the tokens in front of it
        // let the flagged mark reach the epoch order first.
        for (int i = 1; i <= 6; i++) begin
          add_single(commit_time + time_t'(100 * i), urand(0, 15), urand(0, 2047), pick_energy(), 1);
        end
        for (int i = 0; i < n_tokens; i++) add_token(ITEM_STALE, commit_time + 48'd1400, urand(0, 15));
        add_single(commit_time + 48'd1500, 5, 55, 1000, 0);
      end
      "delay_full": begin
        start_at(48'd9_000_000);
        random_singles(3000, 500, 900, 0);
      end
      "gaps": begin
        // bursts whose delayed windows see live singles, then gaps of every size up
        // to 2^21 LSBs, around the span past which all delayed windows have passed
        start_at(48'd15_000_000);
        for (int r = 0; r < 400; r++) begin
          time_t burst;
          cluster(urand(1, 6), urand(0, window));
          burst = last_time + time_t'(delay);
          for (int n = urand(0, 3); n > 0; n--) begin
            burst = burst + time_t'(urand(0, window / 2));
            add_single(burst, urand(0, 15), urand(0, 2047), pick_energy());
          end
          last_time = last_time + time_t'(urand(0, 1 << urand(8, 21)));
        end
      end
      "rate": begin
        start_at(48'd11_000_000);
        random_singles(6000, 0, 5208, 0);
      end
      "credit_return": build_credit_return();
      "nine_openers": build_openers(9);
      "openers": build_openers(openers);
      "delay_places": build_delay_places();
      "burst_close": build_burst_close();
      default: begin
        start_at(48'd13_000_000);
        for (int r = 0; r < 30; r++) cluster(urand(1, 9), urand(0, window));
        random_singles(3000, 0, 2 * window, 10);
      end
    endcase
    // a triple and a lone pair last, whose windows only the horizon closes
    // while the far single is held back
    if (hold_last && !(scenario inside {"commit_close", "burst_close"})) begin
      add_single(last_time + time_t'(2 * window + 1), 7, 70, 1000);
      add_single(last_time + time_t'(window / 3), 8, 80, 2000);
      add_single(last_time + time_t'(window / 3), 9, 90, 3000);
      add_single(last_time + time_t'(2 * window + 1), 5, 50, 1000);
      add_single(last_time + time_t'(window / 2), 6, 60, 1000);
    end

    // the end of the stream, past the next time mark when its loss reports are checked
    if (end_mark) add_single(next_mark + 48'd1000, 0, 0, 0);
    else add_single(last_time + 48'd300000, 0, 0, 0);
  endfunction

  // first single at or after stream position p, as a horizon
  function automatic time_t horizon_at(int p);
    for (int k = p; k < stream.size(); k++) begin
      if (stream[k].kind == ITEM_SINGLE) return stream[k].stamp - 1'b1 - time_t'(lag);
    end
    return last_time + 48'd400000;
  endfunction

  function automatic bit may_offer(int p);
    return last_released || p + 1 < stream.size();
  endfunction

  // input lanes: held until taken
  always @(posedge clk) begin
    if (!rst_n || !driving) begin
      in_valid <= '0;
      horizon  <= driving ? horizon_at(sent) : last_time - 48'd1000000;
    end else begin
      int take;
      int next;
      take = 0;
      if (in_ready) take = (in_valid == 2'b11) ? 2 : (in_valid == 2'b01) ? 1 : 0;
      for (int i = 0; i < take; i++) begin
        if (in_items[i].kind == ITEM_SINGLE) singles_taken++;
        taken_cycle[sent+i] = drive_cycles;
        taken_lane[sent+i]  = i;
      end
      if (take != 0) last_take_cycle = drive_cycles;
      next = sent + take;
      sent <= next;
      drive_cycles++;
      if (take != 0 || in_valid == '0) begin
        in_valid <= '0;
        if (next < stream.size() && may_offer(next) && urand(0, 99) < offer_pct) begin
          in_items[0] <= stream[next];
          in_valid[0] <= 1'b1;
          if (next + 1 < stream.size() && may_offer(next + 1) && urand(0, 99) < offer_pct) begin
            in_items[1] <= stream[next+1];
            in_valid[1] <= 1'b1;
          end
        end
      end
      horizon <= horizon_at(next);
    end
  end

  // output lanes and the configuration side of the commit
  always @(posedge clk) begin
    if (!rst_n) begin
      out_ready <= 1'b0;
    end else begin
      for (int i = 0; i < LANES; i++) begin
        if (out_valid[i] && out_ready) begin
          got.push_back(out_items[i]);
          got_cycle.push_back(drive_cycles);
          if (out_items[i].kind == ITEM_PROMPT) prompts_seen++;
          if (out_items[i].kind == ITEM_DELAYED) delayeds_seen++;
        end
      end
      out_ready <= urand(0, 99) < ready_pct;
      if (retire) begin
        retires++;
        cur_tag <= !cur_tag;
        pending <= 1'b0;
      end
    end
  end

  function automatic string show(item_t it);
    return $sformatf(
        "kind %0d tag %0d stamp %0d a %0d b %0d tof %0d flag %0d code %0d value %0d",
        it.kind,
        it.tag,
        it.stamp,
        it.crystal_a,
        it.crystal_b,
        $signed(
            it.tof
        ),
        it.flag,
        it.code,
        it.value
    );
  endfunction

  task automatic run_stream();
    int quiet;
    sent = 0;
    got.delete();
    got_cycle.delete();
    last_take_cycle = 0;
    driving = 1;
    quiet = 0;
    last_released = !hold_last;
    while (sent < stream.size() || quiet < 3000) begin
      if (!last_released && sent + 1 >= stream.size()) check_front();
      @(posedge clk);
      if (sent >= stream.size()) quiet++;
      if (got.size() >= model.expected.size() && sent >= stream.size() && quiet > 400) break;
      if (take_within > 0 && sent < stream.size() && drive_cycles > take_within) begin
        check(0, $sformatf(
              "%0d of %0d items taken in %0d clocks", sent, stream.size(), take_within));
        break;
      end
      // a unit that stops taking its input fails here rather than at the time limit
      if (sent < stream.size() && drive_cycles - last_take_cycle > 20000) begin
        check(0, $sformatf(
              "input stopped: nothing taken in 20000 clocks, %0d of %0d items sent, next at %0d",
              sent,
              stream.size(),
              stream[sent].stamp
              ));
        break;
      end
    end
    repeat (200) @(posedge clk);
    driving = 0;
  endtask

  // Everything but the far last single is in, and the horizon lies just before
  // it. The output must then equal the model's for the stream without that
  // single, with no further input.
  task automatic check_front();
    coinc_model front;
    int clocks;
    int shown;
    front = new();
    front.settings = model.settings;
    front.old_tag = model.old_tag;
    front.has_commit = commit;
    front.stream = stream[0:stream.size()-2];
    front.run();
    check(model.expected.size() == front.expected.size(),
          "the far last single adds nothing to the model's output");
    clocks = 0;
    while (got.size() < front.expected.size() && clocks < release_clocks) begin
      @(posedge clk);
      clocks++;
    end
    repeat (20) @(posedge clk);
    $display(
        "before the last single: %0d of %0d items out %0d clocks after the input emptied, horizon %0d",
        got.size(), front.expected.size(), clocks, horizon);
    check(got.size() == front.expected.size(), $sformatf(
          "output length %0d with the horizon past every window, expected %0d",
          got.size(),
          front.expected.size()
          ));
    shown = 0;
    for (int i = 0; i < front.expected.size() && i < got.size(); i++) begin
      if (got[i] != front.expected[i] && shown < 10) begin
        $display("item %0d: got      %s", i, show(got[i]));
        $display("item %0d: expected %s", i, show(front.expected[i]));
        shown++;
      end
      check(got[i] == front.expected[i], $sformatf("item %0d before the last single", i));
    end
    for (int i = got.size(); i < front.expected.size() && shown < 10; i++) begin
      $display("item %0d: missing  %s", i, show(front.expected[i]));
      shown++;
    end
    last_released = 1'b1;
  endtask

  // The new-epoch pairs can fill the hold before the old delayed windows close, which the
  // specification leaves to clock timing. Those windows hold no live single in the model, so
  // closing them loses no pair. Their loss words are taken out here and the rest compared.
  task automatic strip_hold_closed();
    item_t kept_items[$];
    int words;
    int old_windows;
    words = 0;
    foreach (got[i]) begin
      if (got[i].kind == ITEM_LOSS && got[i].code == LOSS_HOLD_CLOSED)
        words += int'(got[i].value);
      else kept_items.push_back(got[i]);
    end
    got = kept_items;
    old_windows = 0;
    foreach (model.opened[a])
      if (model.opened[a] && model.stream[model.single_pos[a]].tag == 0) old_windows++;
    $display("HOLD_CLOSED %0d, %0d old delayed windows opened",
             counts[pcp_reg_pkg::COINC_COUNT_HOLD_CLOSED], old_windows);
    check(words == int'(counts[pcp_reg_pkg::COINC_COUNT_HOLD_CLOSED]), $sformatf(
          "HOLD_CLOSED loss words carry %0d, the count is %0d", words,
          counts[pcp_reg_pkg::COINC_COUNT_HOLD_CLOSED]));
    check(int'(counts[pcp_reg_pkg::COINC_COUNT_HOLD_CLOSED]) <= old_windows,
          "HOLD_CLOSED at most the old delayed windows");
  endtask

  // the stream meets its purpose in the model
  task automatic check_narrow();
    if (scenario == "narrow_random") begin
      int refused;
      refused = 0;
      foreach (model.kept[c]) if (model.kept[c] && !model.opened[c]) refused++;
      $display("openers refused by the delay line: %0d", refused);
      begin
        int largest[2];
        largest = '{0, 0};
        foreach (model.open_mult[a]) begin
          bit tag;
          tag = model.stream[model.single_pos[a]].tag;
          if (model.open_mult[a] > largest[tag]) largest[tag] = model.open_mult[a];
        end
        $display("most live singles in one delayed window: %0d old, %0d new", largest[0],
                 largest[1]);
      end
      begin
        int most;
        most = 0;
        foreach (model.kept[c]) begin
          int over;
          if (!model.kept[c]) continue;
          over = 0;
          for (int a = 0; a < c; a++) begin
            longint unsigned d;
            d = tdiff(model.t(c), model.start_of(a));
            if (model.opened[a] && d < 64'h8000_0000_0000 && d <= longint'(model.set_of(a).window))
              over++;
          end
          if (over > most) most = over;
        end
        $display("most delayed windows over one live single: %0d", most);
        if (settings[0].delay < 30000)
          check(most > OPEN_MAX, "a live single lies in more than OPEN_MAX delayed windows");
      end
      // the credit rule of the delay line is left to the other tests
      check(refused == 0, "the delay line never full");
      check(model.window_full_total > 0, "the model saw full prompt windows");
      if (settings[0].delay < 30000)
        check(model.delay_full_total > 0, "the model saw full delayed windows");
    end
    if (scenario == "narrow_rank") begin
      int c;
      int old_pairs;
      int fill;
      if (!$value$plusargs("rank_fill=%d", fill)) fill = 8;
      c = model.single_pos.size() - 2;
      old_pairs = 0;
      for (int i = 0; i < model.windows[c].size(); i++)
        if (model.stream[model.single_pos[model.windows[c][i]]].tag == 0) old_pairs++;
      $display("the single at T + 17250 pairs with %0d delayed windows, %0d of them old, %0d %s",
               model.windows[c].size(), old_pairs, model.delay_full_at[c], "DELAY_FULL");
      check(model.windows[c].size() == OPEN_MAX && model.delay_full_at[c] == 1 &&
            old_pairs == (fill < OPEN_MAX ? 1 : 0),
            "the model pairs the last single with 8 delayed windows and leaves the right one out");
    end
    if (scenario == "narrow_w") begin
      if (narrow_delayed) check(model.delay_full_total > 0, "the old delayed window filled");
      else check(model.window_full_total > 0, "the old prompt window filled");
    end
  endtask

  task automatic compare_exact();
    int coinc;
    int shown;
    coinc = 0;
    shown = 0;
    check(got.size() == model.expected.size(), $sformatf(
          "output length %0d, expected %0d", got.size(), model.expected.size()));
    for (int i = 0; i < model.expected.size() && i < got.size(); i++) begin
      bit same;
      same = got[i] == model.expected[i];
      if (model.expected[i].kind inside {ITEM_PROMPT, ITEM_DELAYED}) coinc++;
      if (!same && shown < 10) begin
        $display("item %0d: got      %s", i, show(got[i]));
        $display("item %0d: expected %s", i, show(model.expected[i]));
        shown++;
      end
      check(same, $sformatf("item %0d", i));
    end
    check(counts[pcp_reg_pkg::COINC_COUNT_WINDOW_FULL] == 32'(model.window_full_total), $sformatf(
          "WINDOW_FULL %0d, expected %0d", counts[0], model.window_full_total));
    check(counts[pcp_reg_pkg::COINC_COUNT_DELAY_FULL] == 32'(model.delay_full_total), $sformatf(
          "DELAY_FULL %0d, expected %0d", counts[1], model.delay_full_total));
    check(counts[pcp_reg_pkg::COINC_COUNT_PROMPTS] == 32'(model.n_prompts[0] + model.n_prompts[1]),
          "PROMPTS count");
    check(
        counts[pcp_reg_pkg::COINC_COUNT_DELAYEDS] == 32'(model.n_delayeds[0] + model.n_delayeds[1]),
        "DELAYEDS count");
    $display(
        "coincidences checked: %0d (prompts %0d + %0d, delayeds %0d + %0d by tag), window full %0d, delay full %0d",
        coinc, model.n_prompts[0], model.n_prompts[1], model.n_delayeds[0], model.n_delayeds[1],
        model.window_full_total, model.delay_full_total);
    check(coinc >= min_coinc, $sformatf("only %0d coincidences", coinc));
    show_credits();
  endtask

  // Openers that the six-place rule alone refused, and those that opened on an entry given
  // back six places earlier, the earliest a returned entry can be taken again.
  function automatic void show_credits();
    int held;
    int reused;
    int first;
    held   = 0;
    reused = 0;
    first  = -1;
    foreach (model.credit_held_at[c]) begin
      held += model.credit_held_at[c];
      reused += model.credit_reuse_at[c];
      if (first < 0 && model.credit_held_at[c]) first = c;
    end
    $display("credit rule: %0d openers refused on held entries%s, %0d took an entry six places on",
             held, first < 0 ? "" : $sformatf
             (" (first: single %0d at %0d)", first, model.t(first)), reused);
    $display("cover c_credit_six_places hits %0d", reused);
  endfunction

  // with an overflowing hold, old delayeds may be lost and counted
  task automatic compare_hold();
    int expected_index[string];
    int coinc;
    int missing_old_delayed;
    int other_missing;
    int hold_words;
    coinc = 0;
    foreach (model.expected[i]) expected_index[show(model.expected[i])] += 1;
    hold_words = 0;
    foreach (got[i]) begin
      string key;
      key = show(got[i]);
      if (got[i].kind == ITEM_LOSS && got[i].code == LOSS_HOLD_CLOSED) begin
        hold_words += int'(got[i].value);
        continue;
      end
      check(expected_index.exists(key) && expected_index[key] > 0, $sformatf(
            "unexpected item %s", key));
      if (expected_index.exists(key)) expected_index[key] -= 1;
      if (got[i].kind inside {ITEM_PROMPT, ITEM_DELAYED}) coinc++;
    end
    missing_old_delayed = 0;
    other_missing = 0;
    foreach (model.expected[i]) begin
      string key;
      key = show(model.expected[i]);
      if (expected_index[key] > 0) begin
        expected_index[key] -= 1;
        if (model.expected[i].kind == ITEM_DELAYED && model.expected[i].tag == 0)
          missing_old_delayed++;
        else other_missing++;
      end
    end
    check(other_missing == 0, $sformatf(
          "%0d items missing that the hold may not drop", other_missing));
    check(missing_old_delayed > 0, "the closed windows lost delayeds");
    check(counts[pcp_reg_pkg::COINC_COUNT_HOLD_CLOSED] != 0, "HOLD_CLOSED counted");
    if (end_mark)
      check(hold_words == int'(counts[pcp_reg_pkg::COINC_COUNT_HOLD_CLOSED]), $sformatf(
            "HOLD_CLOSED loss words after the next mark carry %0d, the count is %0d", hold_words,
            counts[pcp_reg_pkg::COINC_COUNT_HOLD_CLOSED]));
    check(retires == 1, "flagged mark released once");
    check(model.delay_full_total == 0, "no delay-full loss in the hold scenario");
    $display("coincidences checked: %0d, old delayeds lost to the hold: %0d, HOLD_CLOSED %0d",
             coinc, missing_old_delayed, counts[pcp_reg_pkg::COINC_COUNT_HOLD_CLOSED]);
    check(coinc >= min_coinc, $sformatf("only %0d coincidences", coinc));
  endtask

  // Each old window holds one live single, so it yields one delayed pair unless the hold
  // closes it first. Singles move in stream order, so the pairs that leave are those of
  // the first E windows. The hold closes every window from E on, and window E - 1 too
  // when the single that passes it has not moved by then.
  task automatic check_hold_pass();
    int openers;
    int emitted;
    int first_missing;
    int late;
    int held;
    item_t pairs[$];
    bit seen[string];
    openers = 0;
    foreach (model.opened[a]) begin
      if (!model.opened[a] || model.stream[model.single_pos[a]].tag != 0) continue;
      openers++;
      check(model.open_mult[a] == 1, $sformatf("old window of single %0d holds one live single", a));
    end
    check(openers == old_windows, $sformatf("%0d old windows opened, expected %0d", openers, old_windows));
    foreach (got[i]) if (got[i].kind == ITEM_DELAYED && got[i].tag == 0) seen[show(got[i])] = 1;
    foreach (model.expected[i]) begin
      if (model.expected[i].kind == ITEM_DELAYED && model.expected[i].tag == 0) pairs.push_back(model.expected[i]);
    end
    emitted = 0;
    first_missing = -1;
    late = 0;
    foreach (pairs[i]) begin
      if (!seen.exists(show(pairs[i]))) begin
        if (first_missing < 0) first_missing = i;
      end else if (first_missing >= 0) late++;
      else emitted++;
    end
    check(late == 0, $sformatf("%0d old delayed pairs left after one that the hold lost", late));
    held = int'(counts[pcp_reg_pkg::COINC_COUNT_HOLD_CLOSED]);
    $display("old windows %0d, their pairs out %0d, HOLD_CLOSED %0d", openers, emitted, held);
    check(held >= openers - emitted && held <= openers - emitted + 1, $sformatf(
          "HOLD_CLOSED %0d for %0d old windows with %0d pairs out", held, openers, emitted));
    check(emitted > 0 && emitted < openers, "the hold closed old windows in the middle of the stream");
  endtask

  // outcome of single s in the model
  function automatic string outcome(int s);
    if (!model.kept[s]) return "dropped";
    if (model.opened[s]) return model.credit_reuse_at[s] ? "reuse" : "opens";
    return model.credit_held_at[s] ? "held" : "full";
  endfunction

  // The closer and the five singles after it must find the entry taken or be dropped, and the
  // sixth must take it. The closer and the singles five and six places on must also have come
  // in the lanes and clocks under test.
  task automatic check_credit_return();
    int closer;
    int dropped;
    check(credit_keys.size() == 3, "closer and places 5 and 6 under test");
    closer = model.pos_single[credit_keys[0]];
    foreach (credit_keys[i]) begin
      int p;
      p = credit_keys[i];
      $display("credit %s: single %0d %s, lane %0d clock %0d",
               i == 0 ? "closer" : $sformatf("place %0d", model.pos_single[p] - closer),
               model.pos_single[p], outcome(model.pos_single[p]), taken_lane[p],
               taken_cycle[p] - taken_cycle[credit_keys[0]]);
      check(taken_lane.exists(p) && taken_lane[p] == credit_lanes[i], $sformatf(
            "single %0d of the group taken in lane %0d", i, credit_lanes[i]));
      check(taken_cycle.exists(p
            ) && taken_cycle[p] - taken_cycle[credit_keys[0]] == credit_clocks[i], $sformatf(
            "single %0d of the group taken %0d clocks after the closer", i, credit_clocks[i]));
    end
    check(model.pos_single[credit_keys[1]] == closer + 5, "model: second key five places on");
    check(model.pos_single[credit_keys[2]] == closer + 6, "model: third key six places on");
    check(model.delay_full_at[closer] == 1 && model.credit_held_at[closer],
          "model: the closer finds its own entry taken");
    dropped = 0;
    for (int d = 1; d <= 5; d++) begin
      if (!model.kept[closer+d]) dropped++;
      else
        check(model.delay_full_at[closer+d] == 1 && model.credit_held_at[closer+d], $sformatf(
              "model: the single %0d places after the closer finds the entry taken", d));
    end
    check(model.kept[closer+5] && model.credit_held_at[closer+5],
          "model: the single five places on is refused on the held entry");
    check(model.opened[closer+6] && model.credit_reuse_at[closer+6],
          "model: the single six places on takes the entry given back");
    if (credit_case inside {"dropped", "dropped_second_lane"})
      check(dropped == 2, $sformatf("model: %0d WINDOW_FULL singles among the places, expected 2",
                                    dropped));
    else check(dropped == 0, "model: no WINDOW_FULL single among the places");
  endtask

  // Each run starts with every entry taken, the closer refused and the places tried from 1
  // to 8. The table counts the outcomes at each distance, which must cover the boundary.
  task automatic check_delay_places();
    int held[10];
    int opens[10];
    int full[10];
    held  = '{default: 0};
    opens = '{default: 0};
    full  = '{default: 0};
    foreach (closers[r]) begin
      int c;
      string line;
      c = model.pos_single[closers[r]];
      line = $sformatf("run %0d: closer %0d lane %0d %s |", r, c, taken_lane[closers[r]],
                       outcome(c));
      check(model.delay_full_at[c] == 1, $sformatf("model: closer of run %0d refused", r));
      for (int d = 1; d <= 9 && c + d < model.kept.size(); d++) begin
        if (r + 1 < closers.size() && c + d >= model.pos_single[closers[r+1]]) break;
        line = {line, $sformatf(" %0d:%s", d, outcome(c + d))};
        if (!model.kept[c+d]) continue;
        if (model.opened[c+d]) opens[d]++;
        else if (model.credit_held_at[c+d]) held[d]++;
        else full[d]++;
      end
      $display("%s", line);
    end
    for (int d = 1; d <= 5; d++)
    check(held[d] >= 1 && opens[d] == 0, $sformatf(
          "model: place %0d refused on a held entry in %0d runs and taken in %0d", d, held[d], opens[d]));
    check(opens[6] == closers.size(), $sformatf("model: place 6 opens in %0d of %0d runs", opens[6],
                                                closers.size()));
    check(opens[7] >= 1 && full[7] >= 1, $sformatf(
          "model: place 7 opens in %0d runs and finds the line full in %0d", opens[7], full[7]));
  endtask

  initial begin
    int reset_after;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    if (!$value$plusargs("window=%d", window)) window = 1000;
    if (!$value$plusargs("delay=%d", delay)) delay = 25000;
    if (!$value$plusargs("policy=%d", policy)) policy = 1;
    if (!$value$plusargs("lag=%d", lag)) lag = 0;
    if (!$value$plusargs("offer=%d", offer_pct)) offer_pct = 70;
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 100;
    if (!$value$plusargs("min_coinc=%d", min_coinc)) min_coinc = 200;
    if (!$value$plusargs("reset_after=%d", reset_after)) reset_after = 0;
    random_mask = $test$plusargs("random_mask");
    hold_last   = $test$plusargs("hold_last") || scenario inside {"commit_close", "burst_close"};
    if (!$value$plusargs("release_clocks=%d", release_clocks)) release_clocks = 2000;
    coarse_energy = $test$plusargs("coarse_energy");
    if (!$value$plusargs("tokens=%d", n_tokens)) n_tokens = 40;
    if (!$value$plusargs("credit_case=%s", credit_case)) credit_case = "same_clock";
    if (!$value$plusargs("old_windows=%d", old_windows)) old_windows = 40;
    if (!$value$plusargs("take_within=%d", take_within)) take_within = 0;
    if (!$value$plusargs("burst=%d", burst)) burst = 6;
    if (!$value$plusargs("openers=%d", openers)) openers = 9;
    dm_token = $test$plusargs("dm_token");
    end_mark = $test$plusargs("end_mark");
    narrow_delayed = $test$plusargs("narrow_delayed");
    no_tokens = 0;

    mid_rst_n = 1'b1;
    driving = 0;
    in_valid = '0;
    horizon = '1;
    cur_tag = 1'b0;
    pending = 1'b0;
    retires = 0;
    drive_cycles = 0;
    singles_taken = 0;
    prompts_seen = 0;
    delayeds_seen = 0;
    model = new();

    settings[0] = make_settings(window, delay, policy, random_mask);
    settings[1] = settings[0];
    if (scenario inside {"commit", "commit_close"}) begin
      int new_window, new_delay, new_policy;
      if (!$value$plusargs("new_window=%d", new_window)) new_window = 2000;
      if (!$value$plusargs("new_delay=%d", new_delay)) new_delay = 8000;
      if (!$value$plusargs("new_policy=%d", new_policy)) new_policy = 2;
      settings[1] = make_settings(new_window, new_delay, new_policy, 1);
      settings[1].fov_mask[3][9] = 1'b1;
      settings[0].fov_mask[4][10] = 1'b1;
    end
    if (scenario == "hold") settings[1] = make_settings(2000, 8000, 1, 0);
    if (scenario inside {"narrow_w", "narrow_random", "narrow_rank"}) begin
      int new_window, new_delay;
      if (!$value$plusargs("new_window=%d", new_window)) new_window = WINDOW_MIN;
      if (!$value$plusargs("new_delay=%d", new_delay)) new_delay = delay;
      settings[1] = make_settings(new_window, new_delay, policy, 0);
    end
    if (scenario == "hold_pass") begin
      int new_window, new_delay;
      if (!$value$plusargs("new_window=%d", new_window)) new_window = 2000;
      if (!$value$plusargs("new_delay=%d", new_delay)) new_delay = 8000;
      settings[1] = make_settings(new_window, new_delay, 1, 0);
    end
    model.settings = settings;
    model.old_tag  = 0;

    @(posedge rst_n);
    repeat (3) @(posedge clk);

    if (reset_after != 0) begin
      // traffic that a reset cuts off
      build();
      model.stream = stream;
      model.run();
      fork
        run_stream();
        begin
          repeat (reset_after) @(posedge clk);
          mid_rst_n <= 1'b0;
        end
      join_any
      disable fork;
      driving = 0;
      repeat (3) @(posedge clk);
      mid_rst_n <= 1'b1;
      repeat (3) @(posedge clk);
      $display("reset after %0d clocks with %0d items out", reset_after, got.size());
    end

    build();
    pending = commit;
    cur_tag = 1'b0;
    model.stream = stream;
    model.has_commit = commit;
    model.run();
    drive_cycles  = 0;
    singles_taken = 0;
    prompts_seen  = 0;
    delayeds_seen = 0;
    run_stream();

    if (scenario inside {"narrow_w", "narrow_random", "narrow_rank"}) begin
      strip_hold_closed();
      check_narrow();
    end
    if (scenario inside {"hold", "hold_pass"}) compare_hold();
    else compare_exact();
    if (scenario == "hold_pass") check_hold_pass();
    if (commit && !(scenario inside {"hold", "hold_pass"})) check(retires == 1, "o_epoch_retire pulsed once");
    if (scenario == "commit") begin
      $display(
          "around the flagged mark: %0d old-epoch coincidences anchored after it, %0d new-epoch ones anchored before it",
          model.moved_old, model.moved_new);
      check(model.moved_old > 0 && model.moved_new > 0,
            "both reorderings around the flagged mark exercised");
    end
    if (scenario == "credit_return") check_credit_return();
    if (scenario == "delay_places") check_delay_places();
    if (scenario == "rate") begin
      real input_rate;
      real min_rate;
      input_rate = real'(singles_taken) / real'(drive_cycles);
      if (!$value$plusargs("min_rate=%f", min_rate)) min_rate = 0.0;
      $display("input rate %0.3f singles/clock, output %0.3f prompts/clock, %0.3f delayeds/clock",
               input_rate, real'(prompts_seen) / real'(drive_cycles),
               real'(delayeds_seen) / real'(drive_cycles));
      check(input_rate >= min_rate, $sformatf("input rate below %0.3f singles/clock", min_rate));
      // the output side while the input has singles waiting
      if ($value$plusargs("min_out=%f", min_rate)) begin
        longint busy_items;
        longint span;
        real out_rate;
        busy_items = 0;
        foreach (got_cycle[i]) if (got_cycle[i] <= last_take_cycle) busy_items++;
        span = last_take_cycle - (got_cycle.size() != 0 ? got_cycle[0] : 0) + 1;
        out_rate = real'(busy_items) / real'(span);
        $display("output %0.3f items a clock over %0d busy clocks", out_rate, span);
        check(out_rate >= min_rate, $sformatf(
              "output %0.3f items a clock, below %0.3f", out_rate, min_rate));
      end
    end
    finish(1);
  end

endmodule
