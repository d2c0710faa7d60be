// stray beats and link silences of the stale-order test
int stray_mean_gap = 125;
longint stray_range_lsb;

// a reserved kind, a crystal out of range, a single past the timestamp range or a late one
task automatic push_stray(int sector, longint now);
  case ($urandom_range(3))
    0: traffic.push_beat(sector, now, {2'(2 + $urandom_range(1)), 126'(now)}, 0);
    1:
    traffic.push_beat(sector, now, single_beat(N_CRYSTALS + int'($urandom_range(1000)), 1500, now),
                      1);
    // The range is checked against local time when the link delivers the single, after a
    // silence or a queue of singles, so the stamp lies 2^31 LSBs or more past the range. A
    // stamp ahead of local time also keeps every watermark of the link.
    2:
    traffic.push_beat(sector, now, single_beat(int'($urandom_range(N_CRYSTALS - 1)), 1500,
                                               now + stray_range_lsb + uniform(64'd1 << 31, 64'd1 << 33)),
                      0);
    default:
    traffic.push_beat(sector, now, single_beat(int'($urandom_range(N_CRYSTALS - 1)), 1500,
                                               now - 5_000_000), 1);
  endcase
endtask

// every link goes silent for 124 to 264 clocks after 100 to 600 clocks of traffic, the last
// link after 30 to 150
task automatic strays_and_silences(longint traffic_clocks);
  longint next_stray[N_SECTORS];
  longint next_silence[N_SECTORS];
  for (int s = 0; s < N_SECTORS; s++) begin
    next_stray[s]   = edge_now() + uniform(1, 2 * stray_mean_gap - 1);
    next_silence[s] = edge_now() + uniform(100, 600);
  end
  repeat (traffic_clocks) begin
    longint edge_n;
    @(posedge clk);
    edge_n = edge_now();
    for (int s = 0; s < N_SECTORS; s++) begin
      if (edge_n >= next_silence[s]) begin
        links.silence_from[s] = edge_n + 1;
        links.silence_until[s] = edge_n + 1 + uniform(124, 264);
        next_silence[s] = links.silence_until[s] +
            (s == N_SECTORS - 1 ? uniform(30, 150) : uniform(100, 600));
      end
      if (edge_n >= next_stray[s]) begin
        push_stray(s, local_now());
        next_stray[s] += uniform(1, 2 * stray_mean_gap - 1);
      end
    end
  end
endtask

// STALE frontiers in order, and every coincidence after a STALE word keyed after its
// frontier; a flagged mark ends the second check, because new-epoch coincidences anchored
// before the mark follow it
task automatic check_stale_order(int least_markers);
  int stale_words;
  int recover_words;
  int backward;
  int keyed;
  int early;
  int compared;
  bit has_frontier;
  bit keys_bound;
  logic [47:0] frontier;
  stale_words = 0;
  recover_words = 0;
  backward = 0;
  keyed = 0;
  early = 0;
  compared = 0;
  has_frontier = 0;
  keys_bound = 0;
  frontier = '0;
  foreach (ring_words[k]) begin
    logic [63:0] word;
    word = ring_words[k];
    if (word[63:60] == WORD_STALE) begin
      stale_words++;
      if (has_frontier && sext48(word[47:0] - frontier) < 0) begin
        backward++;
        if (backward <= 3) begin
          $display("stale order: ring word %0d, STALE sector %0d frontier %0d after frontier %0d",
                   k, word[59:56], word[47:0], frontier);
          show_context("ring", ring_words, k);
        end
      end else begin
        frontier = word[47:0];
      end
      has_frontier = 1;
      keys_bound = 1;
    end
    if (word[63:60] == WORD_RECOVER) recover_words++;
    if (!pcp_model::compared_word(word)) continue;
    if (word[63:60] == WORD_TIME_MARK && word[48]) keys_bound = 0;

    // keys come from the model's word, where the list-mode agrees with it
    if (keys_bound && is_coincidence_word(word) && compared < model.expected.size() &&
        word == model.expected[compared]) begin
      keyed++;
      if (sext48(model.expected_key[compared][47:0] - frontier) <= 0) begin
        early++;
        if (early <= 3)
          $display("stale order: ring word %0d keyed %0d, not after the frontier %0d", k,
                   model.expected_key[compared][47:0], frontier);
      end
    end
    compared++;
  end
  $display("stale order: %0d STALE and %0d RECOVER words checked, %0d backward frontiers",
           stale_words, recover_words, backward);
  $display("stale order: %0d coincidences after a STALE word, %0d keyed at or before its frontier",
           keyed, early);
  check(backward == 0, $sformatf("%0d STALE frontiers before an earlier one", backward));
  check(early == 0, $sformatf("%0d coincidences keyed at or before an earlier STALE frontier",
                              early));
  check(stale_words >= least_markers && recover_words >= least_markers, $sformatf(
        "%0d STALE and %0d RECOVER words, at least %0d of each wanted", stale_words, recover_words,
        least_markers));
  check(keyed > 0, "coincidences checked against a STALE frontier");
endtask

// Every link goes stale every few hundred clocks under about 0.8 singles a clock, while
// strays on every link bring dozens of loss reports after each mark. The reports hold the
// output, so stale and recovery markers wait behind them.
task automatic test_stale_order();
  longint losses;
  longint mark;
  int least_markers;
  bring_up(32'h0004_0000);
  set_time_step(32'hF424_0000);
  reg_write(REG_STALE_TIMEOUT, 64);
  reg_write(REG_TS_RANGE, 32'h0040_0000);
  stray_range_lsb = 64'h0040_0000 * 4096;
  commit(2'b01);
  start_links();
  wait_commit_idle(2'b01, 4000);
  links.stale_timeout = 64;
  random_mix(1.0);
  traffic.start(local_now());
  strays_and_silences(traffic_clocks_arg(20000));
  drain(flush_timeout * 4);
  finish_and_check();

  // loss words between each mark and the next
  losses = -1;
  foreach (ring_words[k]) begin
    if (ring_words[k][63:60] == WORD_TIME_MARK) begin
      if (losses >= 0) $display("loss words after mark %0d: %0d", mark, losses);
      mark = ring_words[k][47:0];
      losses = 0;
    end
    if (ring_words[k][63:60] == WORD_LOSS && losses >= 0) losses++;
  end
  if (losses >= 0) $display("loss words after mark %0d: %0d", mark, losses);
  if (!$value$plusargs("least_markers=%d", least_markers)) least_markers = 100;
  check_stale_order(least_markers);
endtask

initial begin : run_stale_order
  wait (test_started);
  if (test_name == "top_stale_order") begin
    test_found = 1;
    test_stale_order();
    test_done = 1;
  end
end

// beat records placed ahead of a coincidence keyed before their start
function automatic longint ring_find(logic [63:0] mask, logic [63:0] value, int from);
  for (int k = from; k < ring_words.size(); k++) if ((ring_words[k] & mask) == value) return k;
  return -1;
endfunction

function automatic logic [63:0] prompt_of(int sector_a, int crystal_a, int sector_b,
                                          int crystal_b);
  return {WORD_PROMPT, 15'(sector_a * 2048 + crystal_a), 15'(sector_b * 2048 + crystal_b), 30'd0};
endfunction

// the model's word of a prompt, by its crystals
function automatic logic [63:0] expected_prompt(logic [63:0] pair);
  foreach (model.expected[k])
    if ((model.expected[k] & 64'hFFFF_FFFF_C000_0000) == pair) return model.expected[k];
  return '0;
endfunction

// sector 0 goes silent and is declared stale
task automatic silence_sector_zero();
  links.silence_from[0]  = edge_now() + 1;
  links.silence_until[0] = NEVER;
  clocks(150);
  check(links.stale[0], "sector 0 stale");
endtask

// a watermark on sector 1 past the records, then sector 0 rejoins at that bound
task automatic rejoin_sector_zero(longint watermark);
  traffic.push_beat(1, local_now(), idle_beat(watermark), 0);
  clocks(30);
  links.silence_until[0] = edge_now() + 1;
  clocks(30);
  check(!links.stale[0], "sector 0 rejoined");
endtask

task automatic rwave_at(longint edge_n, output longint trigger_edge, output longint t_r);
  while (edge_now() < edge_n - 1) @(posedge clk);
  rwave_pulse(trigger_edge);
  t_r = model.local_time(trigger_edge + 2);
endtask

// Each part ends with a rejoin keyed past the starts of the queued records, which must not
// move them. In the first part the R-waves all start their beats at X_1 and the pair lies
// before X_1, in no beat, so the records follow the pair. In the second the pair lies inside
// a beat, whose record goes ahead of it, and two later beats start past it.
task automatic test_records_ahead(int ahead);
  longint trigger_edge;
  longint t_r[$];
  longint first_start;
  longint starts[$];
  longint pair_key;
  longint inside_key;
  longint inside_beat;
  longint recover_at;
  longint pair_at;
  longint place;
  logic [63:0] pair_word;
  logic [63:0] inside_word;
  longint gate;
  bring_up(32'h0004_0000);
  set_time_step(32'hFFFF_FFFF);
  traffic_off();
  traffic.disorder = 0;
  reg_write(REG_STALE_TIMEOUT, 64);
  reg_write(REG_TRIGGER_LATENCY, 0);
  reg_write(REG_GATE_DELAY, 3000);
  reg_write(REG_GATE_COUNT, 16);
  reg_write(REG_RR_NOMINAL, RR_NOMINAL_MIN);
  reg_write(REG_RR_LOW, 1000);
  reg_write(REG_RR_HIGH, 2400);
  reg_write(REG_MISSED_LIMIT, 3200);
  reg_write(REG_DETECT_LATENCY, 100);
  reg_write(REG_REFRACTORY, 300);
  commit(2'b11);
  start_links();
  wait_commit_idle(2'b11, 4000);
  links.stale_timeout = 64;

  // no beat before the pair, all starts at X_1
  silence_sector_zero();
  begin
    longint t;
    rwave_at(edge_now() + 8, trigger_edge, t);
    t_r.push_back(t);
  end
  first_start = t_r[0] + 3000 * 65536;
  pair_key = first_start - 900;
  traffic.push_single(2, 10, 1600, first_start - 1000);
  traffic.push_single(3, 20, 1600, pair_key);
  reg_write(REG_GATE_DELAY, 100);
  commit(2'b10);
  for (int n = 1; n < ahead; n++) begin
    longint t;
    rwave_at(trigger_edge + 600, trigger_edge, t);
    t_r.push_back(t);
  end
  rejoin_sector_zero(first_start + 5_000_000);
  $display("part 1: %0d R-waves, X_1 %0d, pair keyed %0d", ahead, first_start, pair_key);

  // a pair inside beat ahead + 1, and the starts of the next two beats past it
  reg_write(REG_GATE_DELAY, 3000);
  commit(2'b10);
  for (int n = 0; n < 3; n++) begin
    longint t;
    rwave_at(n == 0 ? trigger_edge + 2000 : trigger_edge + 600, trigger_edge, t);
    t_r.push_back(t);
    starts.push_back(t + 3000 * 65536);
    if (n == 1) begin
      inside_key = starts[1] - 20 * 65536;
      traffic.push_single(2, 30, 1600, inside_key - 100);
      traffic.push_single(3, 40, 1600, inside_key);
    end
    if (n == 1) silence_sector_zero();
  end
  rejoin_sector_zero(starts[2] + 5_000_000);
  inside_beat = ahead + 1;
  $display("part 2: beat %0d starts at %0d, pair keyed %0d, beats %0d and %0d start at %0d, %0d",
           inside_beat, starts[0], inside_key, inside_beat + 1, inside_beat + 2, starts[1],
           starts[2]);

  // past the miss decision of the last beat, so that its close is queued before the end
  while (local_now() < t_r[ahead+2] + 3500 * 65536) clocks(100);
  drain(flush_timeout * 4);
  finish_and_check();

  // the model's tags, from the beat rules alone
  pair_word = expected_prompt(prompt_of(2, 10, 3, 20));
  check(pair_word[63:60] == WORD_PROMPT && pair_word[16:11] == GATE_NONE && pair_word[10:0] == 0,
        $sformatf("model: pair before X_1 is %s, gate 63 beat 0 wanted", word_text(pair_word)));
  gate = (((inside_key - starts[0]) >>> 16) * ((64'd16 << GATE_RECIP_SHIFT) / RR_NOMINAL_MIN)) >>>
      GATE_RECIP_SHIFT;
  inside_word = expected_prompt(prompt_of(2, 30, 3, 40));
  check(inside_word[63:60] == WORD_PROMPT && inside_word[16:11] == 6'(gate) &&
          inside_word[10:0] == 11'(inside_beat), $sformatf(
        "model: pair inside beat %0d is %s, gate %0d wanted", inside_beat, word_text(inside_word),
        gate));
  check(model.beat_count[BEAT_COUNT_NOBEAT_PROMPTS] == 1, $sformatf(
        "model: %0d no-beat prompts", model.beat_count[BEAT_COUNT_NOBEAT_PROMPTS]));
  check(model.gate_total[gate][GATE_COUNT_REJ_PROMPTS] == 1, $sformatf(
        "model: %0d rejected prompts in gate %0d", model.gate_total[gate][GATE_COUNT_REJ_PROMPTS],
        gate));

  // part 1: the RECOVER word, the pair, then every record
  recover_at = ring_find(64'hFF00_0000_0000_0000, {WORD_RECOVER, 4'd0, 56'd0}, 0);
  pair_at = ring_find(64'hFFFF_FFFF_C000_0000, prompt_of(2, 10, 3, 20), 0);
  $display("part 1: RECOVER and the pair at ring words %0d, %0d", recover_at, pair_at);
  check(recover_at >= 0 && pair_at > recover_at, "part 1: RECOVER, then the pair");
  place = pair_at;
  for (int n = 0; n < ahead; n++) begin
    longint found;
    found = ring_find(64'hF000_FFFF_FFFF_FFFF, {WORD_RWAVE, 12'd0, 48'(t_r[n])}, 0);
    check(found > place, $sformatf("part 1: RWAVE word of R-wave %0d at ring word %0d, after %0d",
                                   n + 1, found, place));
    if (found > place) place = found;
  end

  // part 2: the next RECOVER word, the record of the pair's beat, the pair, then the two
  // later records
  if (recover_at >= 0)
    recover_at = ring_find(64'hFF00_0000_0000_0000, {WORD_RECOVER, 4'd0, 56'd0}, int'(recover_at + 1));
  pair_at = ring_find(64'hFFFF_FFFF_C000_0000, prompt_of(2, 30, 3, 40), 0);
  place = ring_find(64'hF000_FFFF_FFFF_FFFF, {WORD_RWAVE, 12'd0, 48'(t_r[ahead])}, 0);
  $display("part 2: RECOVER, RWAVE of beat %0d and the pair at ring words %0d, %0d, %0d",
           inside_beat, recover_at, place, pair_at);
  check(recover_at >= 0 && place > recover_at && pair_at > place,
        "part 2: RECOVER, the record of the pair's beat, then the pair");
  for (int n = ahead + 1; n < ahead + 3; n++) begin
    longint found;
    found = ring_find(64'hF000_FFFF_FFFF_FFFF, {WORD_RWAVE, 12'd0, 48'(t_r[n])}, 0);
    check(found > pair_at && found > place, $sformatf(
          "part 2: RWAVE word of R-wave %0d at ring word %0d, after the pair and the one before",
          n + 1, found));
    if (found > place) place = found;
  end

  // the tags that the design wrote
  place = ring_find(64'hFFFF_FFFF_C000_0000, prompt_of(2, 10, 3, 20), 0);
  check(place >= 0 && ring_words[place] == pair_word, "part 1: pair written with gate 63 and beat 0");
  check(pair_at >= 0 && ring_words[pair_at] == inside_word, $sformatf(
        "part 2: pair written as %s wanted", word_text(inside_word)));
endtask

initial begin : run_records_ahead
  wait (test_started);
  if (test_name == "top_records_ahead") begin
    test_found = 1;
    test_records_ahead(2);
    test_done = 1;
  end
end

initial begin : run_records_ahead_three
  wait (test_started);
  if (test_name == "top_records_ahead_three") begin
    test_found = 1;
    test_records_ahead(3);
    test_done = 1;
  end
end

// rejoins while a live sector holds the frontier
localparam longint COARSE = 64'd65536;
localparam int REJOIN_GATE_DELAY = 100;

// the trigger is first sampled high at the given edge
task automatic rise_at(longint edge_n, output longint trigger_edge, output longint t_r);
  while (edge_now() < edge_n - 2) @(posedge clk);
  rwave_pulse(trigger_edge);
  t_r = model.local_time(trigger_edge + 2);
endtask

// An entry that is never sent keeps traffic.watermark() of the sector at the given value.
task automatic hold_watermark(int sector, longint watermark);
  tb_pending_t entry;
  entry.send = NEVER;
  entry.stamp = watermark + 1;
  entry.data = idle_beat(watermark);
  entry.single = 1;
  traffic.pending[sector].push_back(entry);
endtask

task automatic release_watermark(int sector);
  for (int i = traffic.pending[sector].size() - 1; i >= 0; i--)
  if (traffic.pending[sector][i].send == NEVER) traffic.pending[sector].delete(i);
endtask

task automatic setup_rejoin_case(int gates, int rr_low = 100, int rr_high = 100_000,
                                 int missed_limit = 100_000);
  bring_up(32'h0004_0000);
  set_time_step(32'hFFFF_FFFF);
  traffic_off();
  traffic.disorder = 0;
  traffic.follow_margin = 30 * COARSE;
  links.idle_percent = 100;
  reg_write(REG_STALE_TIMEOUT, 64);
  reg_write(REG_BEAT_SOURCE, 0);
  reg_write(REG_TRIGGER_LATENCY, 0);
  reg_write(REG_GATE_DELAY, REJOIN_GATE_DELAY);
  reg_write(REG_DETECT_LATENCY, 100);
  reg_write(REG_REFRACTORY, 100);
  reg_write(REG_MISSED_LIMIT, missed_limit);
  reg_write(REG_RR_LOW, rr_low);
  reg_write(REG_RR_HIGH, rr_high);
  reg_write(REG_BAND_MODE, 0);
  reg_write(REG_RR_NOMINAL, RR_NOMINAL_MIN);
  reg_write(REG_GATE_COUNT, gates);
  commit(2'b11);
  start_links();
  wait_commit_idle(2'b11, 4000);
  links.stale_timeout = 64;
endtask

function automatic longint gate_at(longint offset, int gates);
  return ((offset >>> 16) * ((longint'(gates) << GATE_RECIP_SHIFT) / RR_NOMINAL_MIN)) >>>
      GATE_RECIP_SHIFT;
endfunction

// Sector 1 holds the frontier before X_1 while twelve R-waves arrive and sector 0 rejoins
// twice, each RECOVER keyed past the starts of the records queued by then. A pair inside
// beat 1 waits behind sector 1. The queue keeps seven records and drops the other five.
task automatic test_records_rejoins(int gates);
  longint trigger_edge;
  longint first_edge;
  longint t_r[$];
  longint starts[$];
  longint pair_key;
  longint gate;
  longint watermark;
  longint recover_at[$];
  longint pair_at;
  longint value;
  int queued;
  setup_rejoin_case(gates);
  silence_sector_zero();
  watermark = local_now() - 30 * COARSE;
  hold_watermark(1, watermark);
  clocks(50);

  for (int n = 1; n <= 12; n++) begin
    longint t;
    if (n == 1) rise_at(edge_now() + 8, trigger_edge, t);
    else rise_at(first_edge + 4200 + 600 * (n - 2), trigger_edge, t);
    if (n == 1) first_edge = trigger_edge;
    t_r.push_back(t);
    starts.push_back(t + REJOIN_GATE_DELAY * COARSE);
    if (n == 1) begin
      pair_key = starts[0] + 334 * COARSE;
      traffic.push_single(2, 10, 1600, pair_key - 100);
      traffic.push_single(3, 20, 1600, pair_key);
    end

    // a rejoin 300 clocks after the seventh and the twelfth rise
    if (n == 7 || n == 12) begin
      while (edge_now() < trigger_edge + 300) @(posedge clk);
      links.silence_until[0] = edge_now() + 1;
      clocks(30);
      check(!links.stale[0], $sformatf("sector 0 rejoined after R-wave %0d", n));
      if (n == 7) silence_sector_zero();
    end
  end
  $display("watermark %0d, X_1 %0d, pair keyed %0d, X_12 %0d", watermark, starts[0], pair_key,
           starts[11]);

  // nothing leaves the merge past the watermark, so the queue keeps records 1 to 7
  queued = 7;
  for (int n = queued + 1; n <= 12; n++) model.add_dropped_rwave(n);
  rwave_dropped_expected = 12 - queued;
  clocks(100);
  release_watermark(1);
  drain(flush_timeout * 4);
  finish_and_check();

  // the RECOVER words are keyed past the records queued before them
  foreach (ring_words[k]) if (ring_words[k][63:60] == WORD_RECOVER) recover_at.push_back(k);
  check(recover_at.size() == 2, $sformatf("%0d RECOVER words", recover_at.size()));
  if (recover_at.size() == 2) begin
    check(longint'(ring_words[recover_at[0]][47:0]) > starts[6] &&
            longint'(ring_words[recover_at[1]][47:0]) > starts[11], $sformatf(
          "RECOVER words keyed %0d and %0d, after X_7 %0d and X_12 %0d",
          ring_words[recover_at[0]][47:0], ring_words[recover_at[1]][47:0], starts[6], starts[11]));
  end

  // the pair in beat 1, behind both RECOVER words and no record that starts after it
  gate = gate_at(pair_key - starts[0], gates);
  pair_at = ring_find(64'hFFFF_FFFF_C000_0000, prompt_of(2, 10, 3, 20), 0);
  check(pair_at >= 0, "pair written");
  if (pair_at >= 0) begin
    check(ring_words[pair_at][16:11] == 6'(gate) && ring_words[pair_at][10:0] == 11'd1,
          $sformatf("pair written as %s, gate %0d beat 1 wanted", word_text(ring_words[pair_at]),
                    gate));
    check(recover_at.size() == 2 && pair_at > recover_at[1], "pair after both RECOVER words");
    if (recover_at.size() > 0)
      for (int k = int'(recover_at[0]); k < pair_at; k++) begin
        if (ring_words[k][63:60] != WORD_RWAVE) continue;
        check(longint'(ring_words[k][47:0]) + REJOIN_GATE_DELAY * COARSE <= pair_key, $sformatf(
              "ring word %0d between the RECOVER words and the pair: %s starts after the pair",
              k, word_text(ring_words[k])));
      end
  end

  // counts from the queue and the verdicts of beats 1 to 6
  check(count_words(WORD_RWAVE) == queued, $sformatf(
        "%0d RWAVE words, %0d wanted", count_words(WORD_RWAVE), queued));
  read_counter(REG_BEAT_COUNT_BASE + 4 * BEAT_COUNT_RWAVE_DROPPED, value);
  check(value == 12 - queued, $sformatf("RWAVE_DROPPED %0d, %0d wanted", value, 12 - queued));
  read_counter(REG_BEAT_COUNT_BASE + 4 * BEAT_COUNT_BEATS, value);
  check(value == queued, $sformatf("BEATS %0d, %0d wanted", value, queued));
  read_counter(REG_BEAT_COUNT_BASE + 4 * BEAT_COUNT_ACCEPTED, value);
  check(value == queued - 1, $sformatf("ACCEPTED %0d, %0d wanted", value, queued - 1));
  read_counter(REG_BEAT_COUNT_BASE + 4 * BEAT_COUNT_NOBEAT_PROMPTS, value);
  check(value == 0, $sformatf("NOBEAT_PROMPTS %0d", value));
  read_counter(REG_GATE_COUNT_BASE + 18'(GATE_COUNT_STRIDE * gate + 4 * GATE_COUNT_ACC_PROMPTS),
               value);
  check(value == 1, $sformatf("accepted prompts of gate %0d: %0d, 1 wanted", gate, value));
endtask

// One rejoin while sector 3's watermark leads the frontier past every beat start, so the
// RECOVER word is keyed after all of them. The R-waves after it are not late, and a pair in
// beat 2 keeps its beat.
task automatic test_records_rejoin_late(int gates);
  longint trigger_edge;
  longint first_edge;
  longint t_r[$];
  longint starts[$];
  longint pair_key;
  longint lead;
  longint gate;
  longint late_before;
  longint value;
  longint recover_at;
  longint pair_at;
  setup_rejoin_case(gates);
  silence_sector_zero();
  hold_watermark(1, local_now() - 30 * COARSE);
  clocks(50);

  for (int n = 1; n <= 6; n++) begin
    longint t;
    if (n == 1) rise_at(edge_now() + 8, trigger_edge, t);
    else rise_at(first_edge + 600 * (n - 1), trigger_edge, t);
    if (n == 1) first_edge = trigger_edge;
    t_r.push_back(t);
    starts.push_back(t + REJOIN_GATE_DELAY * COARSE);
    if (n == 2) begin
      pair_key = starts[1] + 334 * COARSE;
      traffic.push_single(2, 10, 1600, pair_key - 100);
      traffic.push_single(3, 20, 1600, pair_key);
    end

    // the pair is sent, then sector 3 promises past every start and sector 0 rejoins
    if (n == 3) begin
      while (local_now() < pair_key + 50 * COARSE) @(posedge clk);
      lead = local_now() + 4000 * COARSE;
      traffic.push_beat(3, local_now(), idle_beat(lead), 0);
      while (edge_now() < trigger_edge + 300) @(posedge clk);
      read_counter(REG_BEAT_COUNT_BASE + 4 * BEAT_COUNT_LATE_RWAVE, late_before);
      links.silence_until[0] = edge_now() + 1;
      clocks(30);
      check(!links.stale[0], "sector 0 rejoined");
    end
  end
  $display("X_1 %0d, pair keyed %0d, X_6 %0d, sector 3 watermark %0d", starts[0], pair_key,
           starts[5], lead);
  clocks(300);
  release_watermark(1);
  drain(flush_timeout * 4);
  finish_and_check();

  recover_at = ring_find(64'hF000_0000_0000_0000, {WORD_RECOVER, 60'd0}, 0);
  check(recover_at >= 0 && longint'(ring_words[recover_at][47:0]) > starts[5], $sformatf(
        "RECOVER word keyed after X_6 %0d", starts[5]));

  // the R-waves after the rejoin are on time
  read_counter(REG_BEAT_COUNT_BASE + 4 * BEAT_COUNT_LATE_RWAVE, value);
  check(value == late_before, $sformatf("LATE_RWAVE %0d, %0d before the rejoin", value,
                                        late_before));
  for (int n = 3; n < 6; n++) begin
    longint found;
    found = ring_find(64'hF000_FFFF_FFFF_FFFF, {WORD_RWAVE, 12'd0, 48'(t_r[n])}, 0);
    check(found >= 0 && ring_words[found][59] == 1'b0, $sformatf(
          "RWAVE word of R-wave %0d written without the late bit", n + 1));
  end

  // the pair in beat 2
  gate = gate_at(pair_key - starts[1], gates);
  pair_at = ring_find(64'hFFFF_FFFF_C000_0000, prompt_of(2, 10, 3, 20), 0);
  check(pair_at >= 0 && ring_words[pair_at][16:11] == 6'(gate) && ring_words[pair_at][10:0] == 11'd2,
        $sformatf("pair written with gate %0d beat 2", gate));
  read_counter(REG_GATE_COUNT_BASE + 18'(GATE_COUNT_STRIDE * gate + 4 * GATE_COUNT_ACC_PROMPTS),
               value);
  check(value == 1, $sformatf("accepted prompts of gate %0d: %0d, 1 wanted", gate, value));
endtask

initial begin : run_records_rejoins
  wait (test_started);
  if (test_name == "top_records_rejoins") begin
    test_found = 1;
    test_records_rejoins(16);
    test_done = 1;
  end
end

initial begin : run_records_rejoin_late
  wait (test_started);
  if (test_name == "top_records_rejoin_late") begin
    test_found = 1;
    test_records_rejoin_late(16);
    test_done = 1;
  end
end

// pairs of top_records_dropped and the tags and totals that the beat rules give them
localparam int TALLY_NONE = 0;
localparam int TALLY_ACCEPTED = 1;
localparam int TALLY_REJECTED = 2;

longint dropped_pair_key[$];
longint dropped_pair_start[$];
int dropped_pair_beat[$];
int dropped_pair_tally[$];

// A pair keyed at the given offset after X, tagged from the start of its region and counted
// with the verdict that reaches the totals for that region. Beat 0 stands for no region.
task automatic pair_after(longint x, longint offset, longint region_start, int region_beat,
                          int tally);
  int index;
  index = dropped_pair_key.size();
  dropped_pair_key.push_back(x + offset * COARSE);
  dropped_pair_start.push_back(region_start);
  dropped_pair_beat.push_back(region_beat);
  dropped_pair_tally.push_back(tally);
  traffic.push_single(2, 40 + index, 1600, x + offset * COARSE - 100);
  traffic.push_single(3, 60 + index, 1600, x + offset * COARSE);
endtask

// Two holds of the frontier by sector 1. In the first, R-waves 1 to 7 fill the queue and
// 8 to 10 are dropped, so beat 7 runs on to X_11 and its counts take the rejected verdict
// of beat 10 that record 11 carries, not the accepted verdict of beat 7 that went with
// record 8. In the second, beat 18 is missed and its close is the seventh record queued,
// so the beats of R-waves 19 and 20 are dropped with no region before them.
task automatic test_records_dropped(int gates);
  localparam int RR = 1200;
  longint trigger_edge;
  longint rise[$];
  longint t_r[$];
  longint starts[$];
  longint miss_close;
  longint value;
  longint accepted[MAX_GATES];
  longint rejected[MAX_GATES];
  int overtime;
  int nobeat;
  setup_rejoin_case(gates, 1000, 2000, 2200);
  dropped_pair_key.delete();
  dropped_pair_start.delete();
  dropped_pair_beat.delete();
  dropped_pair_tally.delete();

  // rises of the R-trigger, in clocks
  rise.push_back(0);
  for (int n = 2; n <= 10; n++) rise.push_back(rise[n-2] + RR);
  rise.push_back(rise[9] + 700);
  for (int n = 12; n <= 18; n++) rise.push_back(rise[n-2] + RR);
  rise.push_back(rise[17] + 2600);
  for (int n = 20; n <= 21; n++) rise.push_back(rise[n-2] + RR);

  // first hold
  hold_watermark(1, local_now() - 30 * COARSE);
  clocks(50);
  for (int n = 1; n <= 12; n++) begin
    longint t;
    if (n == 1) begin
      rise_at(edge_now() + 8, trigger_edge, t);
      foreach (rise[k]) rise[k] += trigger_edge;
    end else begin
      rise_at(rise[n-1], trigger_edge, t);
    end
    t_r.push_back(t);
    starts.push_back(t + REJOIN_GATE_DELAY * COARSE);
    case (n)
      6: pair_after(starts[5], 100, starts[5], 6, TALLY_ACCEPTED);
      7: pair_after(starts[6], 300, starts[6], 7, TALLY_REJECTED);
      8, 9: pair_after(starts[n-1], 300, starts[6], 7, TALLY_REJECTED);
      10: begin
        pair_after(starts[9], 300, starts[6], 7, TALLY_REJECTED);
        pair_after(starts[9], 600, starts[6], 7, TALLY_REJECTED);
        clocks(100);
        release_watermark(1);
      end
      11: pair_after(starts[10], 600, starts[10], 11, TALLY_ACCEPTED);
      12: pair_after(starts[11], 300, starts[11], 12, TALLY_ACCEPTED);
      default: ;
    endcase
  end

  // second hold, once the pair of beat 12 has placed record 12
  while (local_now() < starts[11] + 500 * COARSE) @(posedge clk);
  hold_watermark(1, local_now() - 30 * COARSE);
  for (int n = 13; n <= 21; n++) begin
    longint t;
    rise_at(rise[n-1], trigger_edge, t);
    t_r.push_back(t);
    starts.push_back(t + REJOIN_GATE_DELAY * COARSE);
    case (n)
      18: pair_after(starts[17], 1800, starts[17], 18, TALLY_REJECTED);
      19: pair_after(starts[18], 300, 0, 0, TALLY_NONE);
      20: begin
        pair_after(starts[19], 300, 0, 0, TALLY_NONE);
        clocks(100);
        release_watermark(1);
      end
      21: pair_after(starts[20], 300, starts[20], 21, TALLY_NONE);
      default: ;
    endcase
  end
  miss_close = starts[17] + 2200 * COARSE;
  $display("X_7 %0d, X_11 %0d, X_18 %0d, close of beat 18 %0d, X_19 %0d, X_21 %0d", starts[6],
           starts[10], starts[17], miss_close, starts[18], starts[20]);

  // the queue keeps records 1 to 7, then 13 to 18 and the close of beat 18
  foreach (model.rtrig[k]) if (k + 1 inside {8, 9, 10, 19, 20}) model.add_dropped_rwave(k + 1);
  rwave_dropped_expected = 5;
  while (local_now() < starts[20] + 500 * COARSE) @(posedge clk);
  drain(flush_timeout * 4);
  finish_and_check();

  // tags of the pairs from the region before each dropped record
  foreach (accepted[g]) begin
    accepted[g] = 0;
    rejected[g] = 0;
  end
  overtime = 0;
  nobeat = 0;
  foreach (dropped_pair_key[i]) begin
    longint at;
    longint gate;
    longint beat;
    beat = dropped_pair_beat[i];
    gate = beat == 0 ? GATE_NONE : gate_at(dropped_pair_key[i] - dropped_pair_start[i], gates);
    if (beat != 0 && gate >= gates) gate = GATE_OVERTIME;
    if (gate == GATE_NONE) nobeat++;
    else if (gate == GATE_OVERTIME) overtime++;
    else if (dropped_pair_tally[i] == TALLY_ACCEPTED) accepted[gate]++;
    else if (dropped_pair_tally[i] == TALLY_REJECTED) rejected[gate]++;
    at = ring_find(64'hFFFF_FFFF_C000_0000, prompt_of(2, 40 + i, 3, 60 + i), 0);
    check(at >= 0 && ring_words[at][16:11] == 6'(gate) && ring_words[at][10:0] == 11'(beat),
          $sformatf("pair %0d keyed %0d written as %s, gate %0d beat %0d wanted", i,
                    dropped_pair_key[i], at >= 0 ? word_text(ring_words[at]) : "nothing", gate,
                    beat));
  end
  check(overtime == 1 && nobeat == 2, $sformatf("%0d overtime and %0d no-beat pairs planned",
                                                 overtime, nobeat));

  // beat and gate counters
  read_counter(REG_BEAT_COUNT_BASE + 4 * BEAT_COUNT_RWAVE_DROPPED, value);
  check(value == 5, $sformatf("RWAVE_DROPPED %0d, 5 wanted", value));
  read_counter(REG_BEAT_COUNT_BASE + 4 * BEAT_COUNT_BEATS, value);
  check(value == 16, $sformatf("BEATS %0d, 16 wanted", value));
  read_counter(REG_BEAT_COUNT_BASE + 4 * BEAT_COUNT_ACCEPTED, value);
  check(value == 14, $sformatf("ACCEPTED %0d, 14 wanted", value));
  read_counter(REG_BEAT_COUNT_BASE + 4 * BEAT_COUNT_REJECTED, value);
  check(value == 1, $sformatf("REJECTED %0d, 1 wanted", value));
  read_counter(REG_BEAT_COUNT_BASE + 4 * BEAT_COUNT_MISSED, value);
  check(value == 1, $sformatf("MISSED %0d, 1 wanted", value));
  read_counter(REG_BEAT_COUNT_BASE + 4 * BEAT_COUNT_OVERTIME_PROMPTS, value);
  check(value == overtime, $sformatf("OVERTIME_PROMPTS %0d, %0d wanted", value, overtime));
  read_counter(REG_BEAT_COUNT_BASE + 4 * BEAT_COUNT_NOBEAT_PROMPTS, value);
  check(value == nobeat, $sformatf("NOBEAT_PROMPTS %0d, %0d wanted", value, nobeat));
  for (int g = 0; g < MAX_GATES; g++) begin
    read_counter(REG_GATE_COUNT_BASE + 18'(GATE_COUNT_STRIDE * g + 4 * GATE_COUNT_ACC_PROMPTS),
                 value);
    check(value == accepted[g], $sformatf("accepted prompts of gate %0d: %0d, %0d wanted", g,
                                          value, accepted[g]));
    read_counter(REG_GATE_COUNT_BASE + 18'(GATE_COUNT_STRIDE * g + 4 * GATE_COUNT_REJ_PROMPTS),
                 value);
    check(value == rejected[g], $sformatf("rejected prompts of gate %0d: %0d, %0d wanted", g,
                                          value, rejected[g]));
  end
endtask

initial begin : run_records_dropped
  wait (test_started);
  if (test_name == "top_records_dropped") begin
    test_found = 1;
    test_records_dropped(16);
    test_done = 1;
  end
end
