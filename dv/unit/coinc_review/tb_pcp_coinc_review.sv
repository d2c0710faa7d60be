module tb_pcp_coinc_review;

  import pcp_pkg::*;
  import pcp_tb_pkg::*;
  import pcp_coinc_model_pkg::*;

  parameter int unsigned MAX_CYCLES = 400000;
  parameter int unsigned QUEUE_DEPTH = 32;
  parameter int unsigned SLOT_DEPTH = 32;

  // clocks with the output ready and nothing moving on either side
  parameter int unsigned STUCK_LIMIT = 4000;

  logic clk;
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
      .o_rst_n(rst_n)
  );

  pcp_coinc #(
      .SLOT_DEPTH (SLOT_DEPTH),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) dut (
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

  // options
  string scenario;
  int window;
  int delay;
  int policy;
  int ready_pct;
  int stall_every;
  int stall_len;
  int pair_stall;
  int min_wait_singles;
  int pair_pct;
  int token_pct;
  int min_coinc;
  int count;
  int gap_max;

  // stream with its beat plan
  coinc_model model;
  item_t stream[$];
  bit joined[$];
  int pause[$];
  time_t next_mark;
  time_t commit_time;
  bit commit;
  time_t last_time;

  // arrivals per clock when set, num / den
  bit flow;
  int flow_num;
  int flow_den;

  // driver and monitor state
  bit driving;
  int sent;
  int waited;
  longint cycle;
  longint flow_clock;
  longint first_offer_cycle;
  longint last_take_cycle;
  longint singles_taken;
  longint taken_at[];
  longint stall_until;
  bit stall_after[int];
  longint blocked_at[$];
  item_t got[$];
  longint got_cycle[$];
  int retires;
  int stuck;
  int flow_backlog_max;

  // scenario records for the checks on the model
  int check_single[$];
  int check_opener[$];
  int check_kind[$];
  int check_last[$];
  int rate_singles;

  function automatic int urand(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  // exponential gap for uniform randoms of the given mean
  function automatic int exp_gap(real mean);
    real u;
    u = (real'($urandom % 1000000) + 0.5) / 1000000.0;
    return int'(-mean * $ln(u));
  endfunction

  // stream construction

  function automatic void push_item(item_t it);
    stream.push_back(it);
    joined.push_back(urand(0, 99) < pair_pct);
    pause.push_back(0);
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
    push_item(it);
  endfunction

  // a single after the time marks it passes; returns its stream position
  function automatic int add_single(time_t stamp, int sector, int local_id, int energy, bit tag);
    item_t it;
    int position;
    while (at_or_after(
        stamp, next_mark
    )) begin
      item_t mark;
      mark = '0;
      mark.kind = ITEM_TIME_MARK;
      mark.stamp = next_mark;
      mark.flag = commit && (next_mark == commit_time);
      push_item(mark);
      next_mark = next_mark + TIME_MARK_PERIOD;
    end
    it = '0;
    it.kind = ITEM_SINGLE;
    it.stamp = stamp;
    it.sector = sector_t'(sector);
    it.crystal_a = crystal_t'(sector * 2048 + local_id);
    it.energy = energy_t'(energy);
    it.tag = tag;
    push_item(it);
    position  = stream.size() - 1;
    last_time = stamp;
    if (urand(0, 999) < token_pct) add_token(item_kind_e'(urand(4, 6)), stamp, urand(0, 15));
    return position;
  endfunction

  function automatic int any_single(time_t stamp, bit tag = 0);
    return add_single(stamp, urand(0, 15), urand(0, 2047), urand(0, 4095), tag);
  endfunction

  // the item at p shares its beat with p + 1, and the one before ends its own
  function automatic void beat_of_two(int p);
    if (p > 0) joined[p-1] = 0;
    joined[p]   = 1;
    joined[p+1] = 0;
  endfunction

  function automatic void beat_of_one(int p);
    if (p > 0) joined[p-1] = 0;
    joined[p] = 0;
  endfunction

  function automatic void start_at(time_t stamp);
    longint unsigned k;
    k = longint'(stamp) / longint'(TIME_MARK_PERIOD) + 1;
    next_mark = time_t'((k * longint'(TIME_MARK_PERIOD)) % TIME_MOD);
    last_time = stamp;
  endfunction

  // a single past the next time mark brings out the loss reports, and a far
  // one closes every window
  function automatic void finish_stream();
    void'(any_single(next_mark + 48'd1000, commit));
    void'(any_single(last_time + 48'd300000, commit));
  endfunction

  function automatic tm_settings_t make_settings(int w, int d, int pol, int low_sector);
    tm_settings_t s;
    s = '0;
    s.window = WINDOW_W'(w);
    s.delay = DELAY_W'(d);
    s.policy = policy_e'(pol);
    for (int i = 0; i < MAX_SECTORS; i++) begin
      for (int j = 0; j < MAX_SECTORS; j++) s.fov_mask[i][j] = (j >= i) && (i >= low_sector);
    end
    return s;
  endfunction

  // slot reuse: pairs waiting behind a stalled output while partnerless singles enter
  function automatic void build_slot_reuse();
    time_t now;
    start_at(48'd2_000_000);
    now = last_time;
    for (int e = 0; e < count; e++) begin
      int a, b, last, kind;

      // emitted pairs to fill the output
      for (int i = 0; i < 12; i++) begin
        now = now + time_t'(urand(window + 1, 2 * window));
        void'(any_single(now));
        now = now + time_t'(urand(0, window));
        void'(any_single(now));
      end

      // the pair under test
      kind = urand(0, 2);
      now  = now + time_t'(urand(window + 1, 2 * window));
      a    = any_single(now);
      now  = now + time_t'(urand(1, window / 2));
      b    = any_single(now);
      last = b;
      if (kind == 1) begin
        // a third single in a's window: m(a) = 2
        now  = stream[a].stamp + time_t'(urand(window / 2, window));
        last = any_single(now);
      end else if (kind == 2) begin
        // a third single in b's window only: m(a) = 1, m(b) = 2
        now  = stream[a].stamp + time_t'(window) + time_t'(urand(1, int'(now - stream[a].stamp)));
        last = any_single(now);
      end
      check_single.push_back(b);
      check_opener.push_back(a);
      check_kind.push_back(kind);
      check_last.push_back(last);
      stall_after[last] = 1;

      // partnerless singles, now and then a pair
      for (int i = urand(100, 400); i > 0; i--) begin
        now = now + time_t'(urand(window + 1, 3 * window));
        void'(any_single(now));
        if (urand(0, 99) < 10) begin
          now = now + time_t'(urand(0, window));
          void'(any_single(now));
        end
      end
    end
    finish_stream();
  endfunction

  // bursts of up to 9 singles in 1000 LSBs, 3000 LSBs apart, each burst live
  // in the delayed windows of the burst 3 (old delay) or 4 (new delay) earlier
  localparam int BURST_GAP = 3000;
  localparam int BURST_STEP = 125;

  int burst_singles[$];

  function automatic void burst(time_t base, int size, int sector_lo, bit tag);
    burst_singles.delete();
    for (int i = 0; i < size; i++) begin
      int sector;
      int position;
      sector = urand(sector_lo, sector_lo + 7);
      position =
          add_single(base + time_t'(i * BURST_STEP), sector, urand(0, 2047), urand(0, 4095), tag);
      burst_singles.push_back(position);
    end
  endfunction

  function automatic int burst_size();
    int r;
    r = urand(0, 99);
    return (r < 70) ? 8 : (r < 80) ? 9 : urand(3, 7);
  endfunction

  function automatic void build_queue_deadlock();
    time_t base;
    commit = 1;
    commit_time = 48'd250_000_000 * 4;
    start_at(commit_time - 48'd2_000_000);
    base = last_time;

    // one epoch
    for (int k = 0; k < count; k++) begin
      if (urand(0, 99) >= 5) burst(base, burst_size(), urand(0, 8), 0);
      base = base + time_t'(BURST_GAP);
    end

    // old bursts up to T, then new ones; the first new ones sit in sectors
    // that the new mask rejects, so the hold stays empty until the old epoch
    // is complete
    base = commit_time - time_t'(12 * BURST_GAP);
    for (int k = 0; k < 12; k++) begin
      burst(base, burst_size(), urand(0, 8), 0);
      base = base + time_t'(BURST_GAP);
    end
    for (int k = 0; k < 20; k++) begin
      burst(base, burst_size(), 0, 1);
      base = base + time_t'(BURST_GAP);
    end
    for (int k = 0; k < count / 2; k++) begin
      burst(base, burst_size(), 8, 1);
      base = base + time_t'(BURST_GAP);
    end
    finish_stream();
  endfunction

  // a commit that shortens D from 11000 to 8000 LSBs: the 4 singles of one
  // burst each lie in 8 old-epoch and 8 new-epoch delayed windows. Under the
  // new mask only pairs across the sector halves pass, so the new epoch's
  // prompts stay out of the hold and only those 32 delayeds reach it.
  function automatic void build_two_epoch();
    time_t base;
    commit = 1;
    commit_time = 48'd250_000_000 * 4;
    start_at(commit_time - 48'd200_000);
    base = commit_time - time_t'(12 * BURST_GAP);
    for (int k = 0; k < 12; k++) begin
      burst(base, 8, urand(0, 8), 0);
      base = base + time_t'(BURST_GAP);
    end
    foreach (burst_singles[i]) check_opener.push_back(burst_singles[i]);
    for (int k = 0; k < 3; k++) begin
      burst(base, 8, 0, 1);
      if (k == 0) foreach (burst_singles[i]) check_opener.push_back(burst_singles[i]);
      base = base + time_t'(BURST_GAP);
    end
    burst(base, 4, 8, 1);
    check_single = burst_singles;
    base = base + time_t'(BURST_GAP);
    for (int k = 0; k < 7; k++) begin
      burst(base, 8, 0, 1);
      base = base + time_t'(BURST_GAP);
    end
    finish_stream();
  endfunction

  // final state: the single that completes a multiplicity arrives in one beat
  // with a far single that makes the pair decidable
  function automatic void build_final_state();
    time_t base;
    start_at(48'd3_000_000);
    base = last_time;
    for (int r = 0; r < count; r++) begin
      int v, a, c, c2, x, u1, u2, gap;
      time_t t_c2;
      v   = urand(0, 3);
      gap = urand(0, gap_max);
      u1  = urand(0, window - 1);
      u2  = urand(u1 + 1, window);
      a   = any_single(base);
      beat_of_one(a);
      pause[a] = urand(0, 4);
      if (v == 3) begin
        // prompt: b and b' in a's window, b' with x
        c = any_single(base + time_t'(u1));
        t_c2 = base + time_t'(u2);
      end else begin
        c = any_single(base + time_t'(delay + u1));
        // v 1: c' just past a's delayed window, so a keeps one partner
        t_c2 = (v == 1) ? base + time_t'(delay + window + urand(1, 300)) :
            base + time_t'(delay + u2);
      end
      c2 = any_single(t_c2);
      x  = any_single(t_c2 + time_t'(12000));
      if (v == 2) begin
        beat_of_two(c);
        beat_of_one(x);
        pause[x] = gap;
      end else begin
        beat_of_one(c);
        beat_of_two(c2);
        pause[c2] = gap;
      end
      check_opener.push_back(a);
      check_single.push_back(c);
      check_kind.push_back(v);
      check_last.push_back(c2);
      base = stream[x].stamp + time_t'(20000);
    end
    finish_stream();
  endfunction

  // uniform randoms at 96 Mcps (2604 LSBs apart on average)
  function automatic void build_randoms(int n);
    time_t now;
    start_at(48'd11_000_000);
    now = last_time;
    for (int i = 0; i < n; i++) begin
      now = now + time_t'(exp_gap(2604.17));
      void'(any_single(now));
    end
    rate_singles = n;
    void'(any_single(last_time + 48'd300000));
  endfunction

  // shared credits: openers 1000 LSBs apart with D = 64000 and W = 2000, so 66
  // earlier windows are open when each arrives
  function automatic void build_shared_credits();
    time_t base;
    commit = 1;
    commit_time = 48'd250_000_000 * 4;
    start_at(48'd800_000_000);
    base = last_time;
    for (int i = 0; i < 100; i++) begin
      int p;
      p = any_single(base + time_t'(i * 1000));
      if (i <= 64) check_single.push_back(p);
    end

    // 50 old openers before T and 20 new ones after it
    for (int i = 0; i < 50; i++) begin
      check_opener.push_back(any_single(commit_time - 48'd50000 + time_t'(i * 1000), 0));
    end
    for (int i = 0; i < 20; i++) begin
      check_opener.push_back(any_single(commit_time + time_t'(i * 1000), 1));
    end
    base = commit_time + 48'd70000;
    for (int i = 0; i < 20; i++) void'(any_single(base + time_t'(i * 5000), 1));
    finish_stream();
  endfunction

  function automatic void build();
    stream.delete();
    joined.delete();
    pause.delete();
    check_single.delete();
    check_opener.delete();
    check_kind.delete();
    check_last.delete();
    stall_after.delete();
    commit = 0;
    case (scenario)
      "slot_reuse": build_slot_reuse();
      "queue_deadlock": build_queue_deadlock();
      "final_state": build_final_state();
      "delay_rate", "rate": build_randoms(count);
      "shared_credits": build_shared_credits();
      "two_epoch": build_two_epoch();
      default: $fatal(1, "no scenario %s", scenario);
    endcase
  endfunction

  // first single at or after stream position p, as a horizon
  function automatic time_t horizon_at(int p);
    for (int k = p; k < stream.size(); k++) begin
      if (stream[k].kind == ITEM_SINGLE) return stream[k].stamp - 1'b1;
    end
    return last_time + 48'd400000;
  endfunction

  // input: each beat is held until taken
  always @(posedge clk) begin
    if (!rst_n || !driving) begin
      in_valid <= '0;
      horizon  <= horizon_at(driving ? sent : 0);
      waited = 0;
      flow_clock = 0;
    end else begin
      int take;
      int next;
      take = 0;
      if (in_ready) take = in_valid[1] ? 2 : in_valid[0] ? 1 : 0;
      if (in_valid[0] && !in_ready) blocked_at.push_back(cycle);
      for (int i = 0; i < take; i++) begin
        taken_at[sent+i] = cycle;
        if (pair_stall != 0 && stall_after.exists(sent + i)) stall_until = cycle + pair_stall;
        if (in_items[i].kind == ITEM_SINGLE) begin
          singles_taken++;
          last_take_cycle = cycle;
        end
      end
      next = sent + take;
      sent <= next;
      if (take != 0) waited = 0;
      if (take != 0 || in_valid == '0) begin
        in_valid <= '0;
        if (next < stream.size()) begin
          if (flow) begin
            longint arrived;
            arrived = ((flow_clock + 1) * flow_num) / flow_den;
            if (arrived > stream.size()) arrived = stream.size();
            if (int'(arrived - next) > flow_backlog_max) flow_backlog_max = int'(arrived - next);
            if (arrived > next) begin
              in_items[0] <= stream[next];
              in_valid[0] <= 1'b1;
              if (arrived > next + 1) begin
                in_items[1] <= stream[next+1];
                in_valid[1] <= 1'b1;
              end
            end
          end else if (waited < pause[next]) begin
            waited++;
          end else begin
            in_items[0] <= stream[next];
            in_valid[0] <= 1'b1;
            if (joined[next] && next + 1 < stream.size()) begin
              in_items[1] <= stream[next+1];
              in_valid[1] <= 1'b1;
            end
          end
          if (first_offer_cycle < 0) first_offer_cycle = cycle;
        end
      end
      flow_clock++;
      horizon <= horizon_at(next);
    end
  end

  function automatic bit ready_now();
    if (stall_every != 0 && (cycle % stall_every) < stall_len) return 0;
    if (cycle < stall_until) return 0;
    return urand(0, 99) < ready_pct;
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // output, commit side and progress watchdog
  always @(posedge clk) begin
    if (!rst_n) begin
      out_ready <= 1'b0;
    end else begin
      bit moved;
      moved = in_ready && in_valid[0] && driving;
      for (int i = 0; i < LANES; i++) begin
        if (out_valid[i] && out_ready) begin
          got.push_back(out_items[i]);
          got_cycle.push_back(cycle);
          moved = 1;
        end
      end
      if (moved) stuck = 0;
      else if (out_ready && driving) stuck++;
      out_ready <= ready_now();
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
    stuck = 0;
    taken_at = new[stream.size()];
    blocked_at.delete();
    stall_until = 0;
    got.delete();
    got_cycle.delete();
    driving = 1;
    quiet   = 0;
    while (sent < stream.size() || quiet < 3000) begin
      @(posedge clk);
      if (sent >= stream.size()) quiet++;
      if (got.size() >= model.expected.size() && sent >= stream.size() && quiet > 400) break;
      if (stuck >= STUCK_LIMIT) break;
    end
    check(sent >= stream.size(), $sformatf(
          "input stopped: no transfer in %0d clocks with the output ready, at cycle %0d with %0d of %0d items taken and %0d of %0d out",
          stuck,
          cycle,
          sent,
          stream.size(),
          got.size(),
          model.expected.size()
          ));
    repeat (200) @(posedge clk);
    driving = 0;
  endtask

  task automatic compare_exact();
    int coinc;
    int shown;
    coinc = 0;
    shown = 0;
    check(got.size() == model.expected.size(), $sformatf(
          "output length %0d, expected %0d", got.size(), model.expected.size()));
    for (int i = 0; i < model.expected.size(); i++) begin
      bit same;
      same = i < got.size() && got[i] == model.expected[i];
      if (model.expected[i].kind inside {ITEM_PROMPT, ITEM_DELAYED}) coinc++;
      if (!same && shown < 8) begin
        if (i < got.size())
          $display("item %0d at cycle %0d: got      %s", i, got_cycle[i], show(got[i]));
        else $display("item %0d: got nothing", i);
        $display("item %0d: expected %s", i, show(model.expected[i]));
        shown++;
      end
      check(same, $sformatf("item %0d", i));
    end
    check(counts[pcp_reg_pkg::COINC_COUNT_WINDOW_FULL] == 32'(model.window_full_total), $sformatf(
          "WINDOW_FULL %0d, expected %0d",
          counts[pcp_reg_pkg::COINC_COUNT_WINDOW_FULL],
          model.window_full_total
          ));
    check(counts[pcp_reg_pkg::COINC_COUNT_DELAY_FULL] == 32'(model.delay_full_total), $sformatf(
          "DELAY_FULL %0d, expected %0d",
          counts[pcp_reg_pkg::COINC_COUNT_DELAY_FULL],
          model.delay_full_total
          ));
    check(counts[pcp_reg_pkg::COINC_COUNT_HOLD_CLOSED] == 0, $sformatf(
          "HOLD_CLOSED %0d, the stream keeps the hold below its depth",
          counts[pcp_reg_pkg::COINC_COUNT_HOLD_CLOSED]
          ));
    check(counts[pcp_reg_pkg::COINC_COUNT_PROMPTS] == 32'(model.n_prompts[0] + model.n_prompts[1]),
          "PROMPTS count");
    check(
        counts[pcp_reg_pkg::COINC_COUNT_DELAYEDS] == 32'(model.n_delayeds[0] + model.n_delayeds[1]),
        "DELAYEDS count");
    $display(
        "%0d items out by cycle %0d, %0d coincidences (prompts %0d + %0d, delayeds %0d + %0d by tag), window full %0d, delay full %0d",
        got.size(), got_cycle.size() != 0 ? got_cycle[got_cycle.size()-1] : 0, coinc,
        model.n_prompts[0], model.n_prompts[1], model.n_delayeds[0], model.n_delayeds[1],
        model.window_full_total, model.delay_full_total);
    check(coinc >= min_coinc, $sformatf("only %0d coincidences", coinc));
    show_credits();
  endtask

  // openers that the two-place rule alone refused
  function automatic void show_credits();
    int held;
    int first;
    held  = 0;
    first = -1;
    foreach (model.credit_held_at[c]) begin
      held += model.credit_held_at[c];
      if (first < 0 && model.credit_held_at[c]) first = c;
    end
    $display("credit rule: %0d openers refused on held entries%s", held, first < 0 ? "" : $sformatf
             (" (first: single %0d at %0d)", first, model.t(first)));
  endfunction

  // delayeds anchored at the burst that lies in both epochs' windows
  function automatic bit in_transition(item_t it);
    return it.kind == ITEM_DELAYED && time_at_or_before(stream[check_single[0]].stamp, it.stamp) &&
        time_at_or_before(it.stamp, stream[check_single[check_single.size()-1]].stamp);
  endfunction

  // The specification leaves open whether OPEN_MAX applies to both epochs'
  // windows together (the model) or to each epoch's own, so the burst's
  // delayeds are checked by conservation and everything else word for word.
  task automatic compare_two_epoch();
    item_t got_rest[$];
    item_t expected_rest[$];
    longint rest_cycle[$];
    bit candidate[string];
    bit seen[string];
    int old_n, new_n, model_n, full, full_words, shown, lives, openers;
    longint first_at;
    first_at = -1;
    old_n = 0;
    new_n = 0;
    model_n = 0;
    full_words = 0;
    shown = 0;
    lives = check_single.size();
    openers = check_opener.size();
    foreach (check_opener[i]) begin
      foreach (check_single[j]) begin
        candidate[show(model.pair_item(1, model.pos_single[check_opener[i]],
                                       model.pos_single[check_single[j]]))] = 1;
      end
    end
    foreach (got[i]) begin
      if (in_transition(got[i])) begin
        string key;
        key = show(got[i]);
        check(candidate.exists(key) && !seen.exists(key), {"stray or repeated delayed: ", key});
        seen[key] = 1;
        if (first_at < 0) first_at = got_cycle[i];
        if (got[i].tag) new_n++;
        else old_n++;
      end else if (got[i].kind == ITEM_LOSS && got[i].code == LOSS_DELAY_FULL) begin
        full_words += int'(got[i].value);
      end else begin
        got_rest.push_back(got[i]);
        rest_cycle.push_back(got_cycle[i]);
      end
    end
    foreach (model.expected[i]) begin
      if (in_transition(model.expected[i])) model_n++;
      else if (!(model.expected[i].kind == ITEM_LOSS && model.expected[i].code == LOSS_DELAY_FULL))
        expected_rest.push_back(model.expected[i]);
    end

    check(got_rest.size() == expected_rest.size(), $sformatf(
          "output length %0d, expected %0d, besides the burst's delayeds",
          got_rest.size(),
          expected_rest.size()
          ));
    foreach (expected_rest[i]) begin
      bit same;
      same = i < got_rest.size() && got_rest[i] == expected_rest[i];
      if (!same && shown < 8) begin
        if (i < got_rest.size())
          $display("item %0d at cycle %0d: got      %s", i, rest_cycle[i], show(got_rest[i]));
        else $display("item %0d: got nothing", i);
        $display("item %0d: expected %s", i, show(expected_rest[i]));
        shown++;
      end
      check(same, $sformatf("item %0d besides the burst's delayeds", i));
    end

    full = int'(counts[pcp_reg_pkg::COINC_COUNT_DELAY_FULL]);
    $display("burst of %0d singles at %0d to %0d, each in %0d windows, out from cycle %0d", lives,
             stream[check_single[0]].stamp, stream[check_single[lives-1]].stamp, openers, first_at);
    $display(
        "burst: %0d old and %0d new delayeds, DELAY_FULL %0d (model: %0d delayeds, DELAY_FULL %0d)",
        old_n, new_n, full, model_n, model.delay_full_total);
    check(full_words == full, $sformatf(
          "DELAY_FULL loss words carry %0d, counter %0d", full_words, full));
    check(old_n + new_n + lives * full == lives * openers, $sformatf(
          "each window is paired or counted: %0d delayeds + %0d x DELAY_FULL %0d, expected %0d",
          old_n + new_n,
          lives,
          full,
          lives * openers
          ));
    check(
        (full == 0 && old_n == lives * openers / 2 && new_n == old_n) ||
          (full == openers - OPEN_MAX && old_n + new_n == lives * OPEN_MAX),
        "OPEN_MAX over both epochs' windows or over each epoch's own");
    check(counts[pcp_reg_pkg::COINC_COUNT_WINDOW_FULL] == 32'(model.window_full_total),
          "WINDOW_FULL count");
    check(counts[pcp_reg_pkg::COINC_COUNT_HOLD_CLOSED] == 0, "HOLD_CLOSED count");
    check(counts[pcp_reg_pkg::COINC_COUNT_PROMPTS] == 32'(model.n_prompts[0] + model.n_prompts[1]),
          "PROMPTS count");
    check(
        counts[pcp_reg_pkg::COINC_COUNT_DELAYEDS] ==
          32'(model.n_delayeds[0] + model.n_delayeds[1] - model_n + old_n + new_n),
        "DELAYEDS count");
    check(got_rest.size() >= min_coinc, "enough items");
  endtask

  // coincidences in the model's output anchored at single s with opener o
  function automatic int emitted(item_kind_e kind, int o, int s);
    int n;
    crystal_t lo, hi;
    lo = stream[o].crystal_a <= stream[s].crystal_a ? stream[o].crystal_a : stream[s].crystal_a;
    hi = stream[o].crystal_a <= stream[s].crystal_a ? stream[s].crystal_a : stream[o].crystal_a;
    n  = 0;
    foreach (model.expected[i]) begin
      if (model.expected[i].kind == kind && model.expected[i].stamp == stream[s].stamp &&
          model.expected[i].crystal_a == lo && model.expected[i].crystal_b == hi)
        n++;
    end
    return n;
  endfunction

  // Candidate records, before the mask and the policy, anchored at singles
  // from t_b to t_b + W for each anchor b. A record anchored at b is decided
  // only once a single past t_b + W is matched, so this many records are
  // enumerated ahead of that single.
  function automatic int records_ahead();
    int singles [$];
    int anchored[$];
    int most;
    foreach (stream[i]) if (stream[i].kind == ITEM_SINGLE) singles.push_back(i);
    foreach (singles[k]) begin
      time_t anchor;
      int n;
      anchor = stream[singles[k]].stamp;
      n = 0;
      for (int j = k - 1; j >= 0; j--) begin
        item_t opener;
        tm_settings_t s;
        time_t start;
        opener = stream[singles[j]];
        s = settings[opener.tag];
        start = opener.stamp + time_t'(s.delay);
        if (anchor - opener.stamp > time_t'(DELAY_MAX + WINDOW_MAX)) break;
        if (anchor - opener.stamp <= time_t'(s.window)) n++;
        if (!time_before(anchor, start) && anchor - start <= time_t'(s.window)) n++;
      end
      anchored.push_back(n);
    end
    most = 0;
    foreach (singles[k]) begin
      int n;
      n = 0;
      for (int j = k; j < singles.size(); j++) begin
        if (stream[singles[j]].stamp - stream[singles[k]].stamp > time_t'(WINDOW_MAX)) break;
        n += anchored[j];
      end
      if (n > most) most = n;
    end
    return most;
  endfunction

  // the model against the cases the stream was built for
  task automatic check_model();
    case (scenario)
      "slot_reuse": begin
        int n[3];
        int kept_n[3];
        n = '{0, 0, 0};
        kept_n = '{0, 0, 0};
        foreach (check_kind[i]) begin
          int e;
          e = emitted(ITEM_PROMPT, check_opener[i], check_single[i]);
          n[check_kind[i]]++;
          kept_n[check_kind[i]] += e;
        end
        $display("pairs under test: %0d lone (%0d emitted), %0d with m(a) = 2, %0d with m(b) = 2",
                 n[0], kept_n[0], n[1], n[2]);
        check(kept_n[0] == n[0] && kept_n[1] == 0 && kept_n[2] == 0,
              "model emits the lone pairs and discards the others");
      end
      "final_state": begin
        int n[4];
        int e[4];
        n = '{0, 0, 0, 0};
        e = '{0, 0, 0, 0};
        foreach (check_kind[i]) begin
          n[check_kind[i]]++;
          e[check_kind[i]] += emitted(
              check_kind[i] == 3 ? ITEM_PROMPT : ITEM_DELAYED, check_opener[i], check_single[i]
          );
        end
        $display("cases: %0d with c' beside x, %0d control, %0d with c' beside c, %0d prompt",
                 n[0], n[1], n[2], n[3]);
        check(e[0] == 0 && e[2] == 0 && e[3] == 0, "model discards (a, c) when m(a) = 2");
        check(e[1] == n[1], "model emits (a, c) when c' is outside a's window");
      end
      "queue_deadlock": begin
        int ahead;
        ahead = records_ahead();
        $display("candidate records enumerated ahead of a decidable head: up to %0d, queue of %0d",
                 ahead, QUEUE_DEPTH);
        check(ahead > 2 * int'(QUEUE_DEPTH), "the bursts overfill the candidate queue");
      end
      "shared_credits": begin
        int full;
        // the 65th opener in a row finds 64 credits taken
        foreach (check_single[i]) begin
          full = model.delay_full_at[model.pos_single[check_single[i]]];
          check(full == (i == 64), $sformatf("model: opener %0d of 100 DELAY_FULL %0d", i + 1, full
                ));
        end
        // Across T, new openers 15 to 17 find the line full. Openers 18 and 19 each pass an old
        // window, but its entry waits for the sixth single after them, so they and opener 20
        // are full too.
        foreach (check_opener[i]) begin
          full = model.delay_full_at[model.pos_single[check_opener[i]]];
          check(full == (i >= 64 && i <= 69), $sformatf(
                "model: opener %0d of 70 around the commit DELAY_FULL %0d", i + 1, full));
        end
      end
      default: ;
    endcase
  endtask

  // singles taken after each group under test while its pairs were still
  // inside the unit, up to the output of the first coincidence anchored later
  task automatic report_exposure();
    int most;
    int fewest;
    int past_ring;
    longint total;
    most = 0;
    fewest = -1;
    past_ring = 0;
    total = 0;
    foreach (check_last[i]) begin
      time_t t_last;
      longint out_at;
      int n;
      t_last = stream[check_last[i]].stamp;
      out_at = -1;
      foreach (model.expected[j]) begin
        if (model.expected[j].kind inside {ITEM_PROMPT, ITEM_DELAYED} && time_before(
                t_last, model.expected[j].stamp
            )) begin
          if (j < got_cycle.size()) out_at = got_cycle[j];
          break;
        end
      end
      n = 0;
      for (int k = check_last[i] + 1; k < stream.size() && out_at >= 0; k++) begin
        if (stream[k].kind == ITEM_SINGLE && taken_at[k] <= out_at) n++;
      end
      if (n > most) most = n;
      if (fewest < 0 || n < fewest) fewest = n;
      if (n > int'(SLOT_DEPTH)) past_ring++;
      total += n;
    end
    $display(
        "singles taken while a pair under test was still inside the unit: largest %0d, mean %0.1f",
        most, real'(total) / real'(check_last.size()));
    $display("fewest %0d, more than the %0d slots for %0d of %0d groups", fewest, SLOT_DEPTH,
             past_ring, check_last.size());
  endtask

  // Singles that enter between the arrival of a lone pair under test (its later
  // single taken) and its departure (the pair out). The interface lets the unit
  // hold its input while its output is stalled, so a wait with fewer singles
  // passes only when the input was held during it.
  task automatic report_pair_wait();
    int most;
    int fewest;
    int past_ring;
    int reached;
    int held;
    int lone;
    most = 0;
    fewest = -1;
    past_ring = 0;
    reached = 0;
    held = 0;
    lone = 0;
    foreach (check_kind[i]) begin
      int a;
      int b;
      int n;
      longint arrival;
      longint departure;
      bit input_held;
      crystal_t low;
      crystal_t high;
      if (check_kind[i] != 0) continue;
      a = check_opener[i];
      b = check_single[i];
      low = stream[a].crystal_a <= stream[b].crystal_a ? stream[a].crystal_a : stream[b].crystal_a;
      high = stream[a].crystal_a <= stream[b].crystal_a ? stream[b].crystal_a : stream[a].crystal_a;
      departure = -1;
      foreach (got[j]) begin
        if (got[j].kind == ITEM_PROMPT && got[j].stamp == stream[b].stamp &&
            got[j].crystal_a == low && got[j].crystal_b == high) begin
          departure = got_cycle[j];
          break;
        end
      end
      check(departure >= 0, $sformatf("lone pair under test %0d left the unit", i));
      if (departure < 0) continue;
      arrival = taken_at[b];
      n = 0;
      for (int k = b + 1; k < stream.size(); k++) begin
        if (stream[k].kind == ITEM_SINGLE && taken_at[k] > arrival && taken_at[k] <= departure) n++;
      end
      input_held = 0;
      foreach (blocked_at[j])
      if (blocked_at[j] > arrival && blocked_at[j] < departure) input_held = 1;
      lone++;
      if (n > most) most = n;
      if (fewest < 0 || n < fewest) fewest = n;
      if (n > int'(SLOT_DEPTH)) past_ring++;
      if (n >= min_wait_singles) reached++;
      if (input_held) held++;
      check(n >= min_wait_singles || input_held, $sformatf(
            "lone pair %0d: %0d singles entered while it waited, the input was never held", i, n));
    end
    $display("singles entered between a lone pair's arrival and its departure: largest %0d", most);
    $display("fewest %0d, more than the %0d slots for %0d of %0d lone pairs", fewest, SLOT_DEPTH,
             past_ring, lone);
    $display(
        "lone pairs under test: %0d, %0d with at least %0d singles during the wait, %0d with the input held during the wait",
        lone, reached, min_wait_singles, held);
  endtask

  // clocks from c taken to the beat of c' and x taken, in the cases with c' beside x
  task automatic report_final_gap();
    longint most;
    longint least;
    longint total;
    int n;
    most  = 0;
    least = -1;
    total = 0;
    n     = 0;
    foreach (check_kind[i]) begin
      longint gap;
      if (check_kind[i] != 0) continue;
      gap = taken_at[check_last[i]] - taken_at[check_single[i]];
      if (gap > most) most = gap;
      if (least < 0 || gap < least) least = gap;
      total += gap;
      n++;
    end
    $display("c' and x taken %0d to %0d clocks after c, mean %0.1f, over %0d cases", least, most,
             real'(total) / real'(n), n);
  endtask

  initial begin
    int new_delay;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "slot_reuse";
    if (!$value$plusargs("window=%d", window)) window = 1000;
    if (!$value$plusargs("delay=%d", delay)) delay = 25000;
    if (!$value$plusargs("new_delay=%d", new_delay)) new_delay = delay;
    if (!$value$plusargs("policy=%d", policy)) policy = 1;
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 100;
    if (!$value$plusargs("stall_every=%d", stall_every)) stall_every = 0;
    if (!$value$plusargs("stall_len=%d", stall_len)) stall_len = 0;
    if (!$value$plusargs("pair_stall=%d", pair_stall)) pair_stall = 0;
    if (!$value$plusargs("min_wait=%d", min_wait_singles)) min_wait_singles = 64;
    if (!$value$plusargs("pair=%d", pair_pct)) pair_pct = 50;
    if (!$value$plusargs("token=%d", token_pct)) token_pct = 0;
    if (!$value$plusargs("min_coinc=%d", min_coinc)) min_coinc = 100;
    if (!$value$plusargs("count=%d", count)) count = 100;
    if (!$value$plusargs("gap_max=%d", gap_max)) gap_max = 12;
    flow = 0;
    flow_num = 1;
    flow_den = 1;
    if ($value$plusargs("flow=%d", flow_num)) begin
      flow = 1;
      if (!$value$plusargs("flow_den=%d", flow_den)) flow_den = 1;
    end

    driving = 0;
    in_valid = '0;
    horizon = '1;
    cur_tag = 1'b0;
    pending = 1'b0;
    retires = 0;
    cycle = 0;
    singles_taken = 0;
    first_offer_cycle = -1;
    last_take_cycle = 0;
    flow_backlog_max = 0;
    model = new();

    settings[0] = make_settings(window, delay, policy, 0);
    settings[1] = settings[0];
    if (scenario == "queue_deadlock") settings[1] = make_settings(window, new_delay, policy, 8);
    if (scenario == "two_epoch") begin
      settings[1] = make_settings(window, new_delay, policy, 0);
      for (int i = 0; i < MAX_SECTORS; i++) begin
        for (int j = 0; j < MAX_SECTORS; j++) settings[1].fov_mask[i][j] = (i < 8) && (j >= 8);
      end
    end
    if (scenario == "shared_credits") settings[1] = make_settings(window, new_delay, policy, 0);

    build();
    model.settings = settings;
    model.old_tag = 0;
    model.stream = stream;
    model.has_commit = commit;
    model.run();
    check_model();

    @(posedge rst_n);
    repeat (3) @(posedge clk);
    pending = commit;
    run_stream();
    if (scenario == "two_epoch") compare_two_epoch();
    else compare_exact();
    if (scenario == "final_state") report_final_gap();
    if (scenario == "slot_reuse") begin
      report_exposure();
      report_pair_wait();
    end
    if (commit)
      check(retires == 1, $sformatf("o_epoch_retire pulsed %0d times, expected once", retires));

    if (flow) begin
      real in_rate;
      real min_rate;
      longint span;
      if (!$value$plusargs("min_rate=%f", min_rate)) min_rate = 0.0;
      if (scenario == "delay_rate") begin
        // from the first offer to the last single taken, which an input that
        // keeps up takes in the clock after its arrival
        span = last_take_cycle - first_offer_cycle;
        in_rate = real'(singles_taken) / real'(span);
        $display("offered %0d singles at %0.3f a clock, largest backlog %0d singles",
                 stream.size(), real'(flow_num) / real'(flow_den), flow_backlog_max);
        $display(
            "input rate %0.4f singles a clock over %0d clocks; %0d of %0d singles opened a delayed window",
            in_rate, span, rate_singles - model.delay_full_total, rate_singles);
        check(model.delay_full_total * 100 <= rate_singles,
              "nearly every single opens a delayed window");
        check(in_rate >= min_rate, $sformatf(
              "input rate %0.4f below %0.4f singles a clock", in_rate, min_rate));
      end else begin
        // the output side while the input has singles waiting
        longint first_out;
        longint busy_items;
        real out_rate;
        first_out  = got_cycle.size() != 0 ? got_cycle[0] : 0;
        busy_items = 0;
        foreach (got_cycle[i]) if (got_cycle[i] <= last_take_cycle) busy_items++;
        span = last_take_cycle - first_out + 1;
        out_rate = real'(busy_items) / real'(span);
        in_rate = real'(singles_taken) / real'(last_take_cycle - first_offer_cycle);
        $display(
            "input rate %0.3f singles a clock, output %0.3f items a clock over %0d busy clocks",
            in_rate, out_rate, span);
        $display(
            "model: %0.3f items out per single, so two items a clock out allow %0.3f singles a clock",
            real'(model.expected.size()) / real'(stream.size()),
            2.0 * real'(stream.size()) / real'(model.expected.size()));
        check(out_rate >= min_rate, $sformatf(
              "output %0.3f items a clock, below %0.3f", out_rate, min_rate));
      end
    end
    finish(1);
  end

endmodule
