// shared helpers
function automatic longint commit_mark(longint edge_n);
  longint target;
  target = model.local_time(edge_n) + longint'(COMMIT_GUARD_RESET);
  return ((target + MARK_PERIOD - 1) / MARK_PERIOD) * MARK_PERIOD;
endfunction

// the last edge whose local time is at or before a time not yet reached
function automatic longint edge_at_or_before(longint stamp);
  longint low;
  longint high;
  longint span;
  low  = edge_now();
  span = 1;
  while (model.local_time(low + span) <= stamp) span *= 2;
  high = low + span;
  while (high - low > 1) begin
    longint middle;
    middle = (low + high) / 2;
    if (model.local_time(middle) <= stamp) low = middle;
    else high = middle;
  end
  return low;
endfunction

function automatic logic [5:0] gate_in_beat(longint key, longint start, int gates,
                                            longint expected_rr);
  longint d;
  longint g;
  d = (key - start) >>> 16;
  if (d > 64'hFF_FFFF) return GATE_OVERTIME;
  g = (d * ((longint'(gates) << GATE_RECIP_SHIFT) / expected_rr)) >>> GATE_RECIP_SHIFT;
  return g >= gates ? GATE_OVERTIME : 6'(g);
endfunction

function automatic logic [63:0] prompt_word(int sector_a, int crystal_a, longint time_a,
                                            int sector_b, int crystal_b, longint time_b,
                                            logic [5:0] gate, longint beat);
  int id_a;
  int id_b;
  longint tof;
  id_a = sector_a * 2048 + crystal_a;
  id_b = sector_b * 2048 + crystal_b;
  if (id_b < id_a) begin
    tof = time_a - time_b;
    return {WORD_PROMPT, 15'(id_b), 15'(id_a), 13'(tof), gate, 11'(beat)};
  end
  tof = time_b - time_a;
  return {WORD_PROMPT, 15'(id_a), 15'(id_b), 13'(tof), gate, 11'(beat)};
endfunction

function automatic logic [63:0] rwave_word(longint beat, longint t_r);
  return {WORD_RWAVE, 1'b0, 11'(beat), 48'(t_r)};
endfunction

function automatic logic [63:0] flagged_mark_word(longint mark);
  return {WORD_TIME_MARK, 11'd0, 1'b1, 48'(mark)};
endfunction

function automatic logic [63:0] epoch_word(logic [1:0] epoch_class, int epoch);
  return {WORD_EPOCH, epoch_class, 26'd0, 32'(epoch)};
endfunction

// the list-mode words that the model compares, in ring order
function automatic void compared_ring(output logic [63:0] words[$]);
  words.delete();
  foreach (ring_words[k]) if (pcp_model::compared_word(ring_words[k])) words.push_back(ring_words[k]);
endfunction

function automatic int word_index(logic [63:0] words[$], logic [63:0] mask, logic [63:0] value);
  foreach (words[k]) if ((words[k] & mask) == value) return k;
  return -1;
endfunction

// one word at a place of the compared list
task automatic expect_word(logic [63:0] words[$], int at, logic [63:0] expected,
                       string what);
  if (at >= 0 && at < words.size() && words[at] == expected) begin
    check(1, what);
    return;
  end
  check(0, $sformatf("%s: compared word %0d is %s, expected %s", what, at,
                     (at >= 0 && at < words.size()) ? word_text(words[at]) : "missing",
                     word_text(expected)));
  if (at >= 0 && at < words.size()) show_context("word", words, at);
endtask

localparam int EARLY_OFFSET = -2048;
localparam int BOUND_TRIGGER_LATENCY = 50;
localparam int BOUND_GATES = 8;
localparam int BOUND_RR_NOMINAL = 8000;
localparam int BOUND_MISSED_LIMIT = 9000;
localparam int BOUND_DETECT_LATENCY = 100;

// crystals 10 to 15 of sectors 1 and 3 read 2048 LSBs early, 20 to 23 of sectors 0 and 2
// are not moved; the entries go to the shadow bank
task automatic write_bound_tables();
  for (int c = 10; c < 16; c++) begin
    reg_write(REG_TABLE_BASE + 18'(TABLE_SECTOR_STRIDE * 1 + 4 * c), {8'd0, 12'd2048,
                                                                        12'(EARLY_OFFSET)});
    reg_write(REG_TABLE_BASE + 18'(TABLE_SECTOR_STRIDE * 3 + 4 * c), {8'd0, 12'd2048,
                                                                        12'(EARLY_OFFSET)});
  end
  for (int c = 20; c < 24; c++) begin
    reg_write(REG_TABLE_BASE + 18'(4 * c), {8'd0, 12'd2048, 12'd0});
    reg_write(REG_TABLE_BASE + 18'(TABLE_SECTOR_STRIDE * 2 + 4 * c), {8'd0, 12'd2048, 12'd0});
  end
endtask

// a time-mark commit requested in the mark period before its mark, with calibration from
// the given bank
task automatic commit_at_mark(longint mark, logic bank);
  logic [31:0] low;
  logic [31:0] high;
  while (local_now() < mark - MARK_PERIOD) clocks(1);
  reg_write(REG_CAL_CTRL, {30'd0, bank, 1'b1});
  commit(2'b01);
  check(commit_mark(apb.last_edge) == mark, $sformatf(
        "commit requested at edge %0d reaches the mark at %0d", apb.last_edge, mark));
  reg_read(REG_COMMIT_TIME_LO, low);
  reg_read(REG_COMMIT_TIME_HI, high);
  check({high[15:0], low} == mark[47:0], $sformatf(
        "COMMIT_TIME %0d, expected %0d", {high[15:0], low}, mark));
endtask

// the trigger first sampled high at the given edge
task automatic trigger_at(longint trigger_edge, string what);
  longint edge_seen;
  longint t_r;
  check(edge_now() < trigger_edge - 2, $sformatf(
        "%s: trigger edge %0d still ahead at edge %0d", what, trigger_edge, edge_now()));
  rwave_at(trigger_edge - 1, edge_seen, t_r);
  check(edge_seen == trigger_edge, $sformatf(
        "%s: R-trigger first sampled high at edge %0d, wanted %0d", what, edge_seen, trigger_edge));
endtask

// Two time-mark commits, each with calibration offsets of -2048 on the crystals of the
// new-epoch prompts raw at or after the mark. At T1 beat A starts before T1 - 2048, so
// the flagged mark still bounds it. At T2 beat B starts between T2 - 2048 and T2, so its
// record waits for the flagged mark and then follows the prompt keyed T2 - 2008.
task automatic test_flagged_bound();
  longint mark_first;
  longint mark_second;
  longint lead;
  int gate_delay;
  longint edge_a;
  longint edge_b;
  longint start_a;
  longint start_b;
  longint t_ra;
  longint t_rb;
  longint rr;
  logic [63:0] words[$];
  logic [63:0] old_first;
  logic [63:0] old_second;
  logic [63:0] prompt_first;
  logic [63:0] prompt_early;
  logic [63:0] prompt_late;
  logic [63:0] prompt_after;
  int at;
  bring_up(32'h0004_0000);
  set_time_step(32'hF424_0000);
  traffic_off();
  traffic.disorder = 0;
  start_links();
  write_bound_tables();
  reg_write(REG_TRIGGER_LATENCY, BOUND_TRIGGER_LATENCY);
  reg_write(REG_GATE_COUNT, BOUND_GATES);
  reg_write(REG_RR_NOMINAL, BOUND_RR_NOMINAL);
  reg_write(REG_RR_LOW, 6000);
  reg_write(REG_RR_HIGH, 9000);
  reg_write(REG_MISSED_LIMIT, BOUND_MISSED_LIMIT);
  reg_write(REG_DETECT_LATENCY, BOUND_DETECT_LATENCY);
  reg_write(REG_REFRACTORY, 1000);

  // a gate delay that puts the start of beat B 100 to 1900 LSBs before T2
  mark_first = commit_mark(edge_now()) + 2 * MARK_PERIOD;
  mark_second = mark_first + 2 * MARK_PERIOD;
  gate_delay = 0;
  for (int candidate = 1200; candidate < 3000 && gate_delay == 0; candidate++) begin
    longint x;
    lead = longint'(candidate - BOUND_TRIGGER_LATENCY) * 65536;
    edge_b = edge_at_or_before(mark_second - 100 - lead);
    x = model.local_time(edge_b) + lead;
    if (x >= mark_second - 1900) gate_delay = candidate;
  end
  check(gate_delay > 0, "a gate delay places beat B just before T2");
  start_b = model.local_time(edge_b) + lead;
  edge_a = edge_at_or_before(mark_first - OFFSET_SPAN - 1 - lead);
  start_a = model.local_time(edge_a) + lead;
  t_ra = start_a - longint'(gate_delay) * 65536;
  t_rb = start_b - longint'(gate_delay) * 65536;
  $display("T1 %0d, T2 %0d, gate delay %0d: X_A = T1 - %0d at edge %0d, X_B = T2 - %0d at edge %0d",
           mark_first, mark_second, gate_delay, mark_first - start_a, edge_a, mark_second - start_b,
           edge_b);
  reg_write(REG_GATE_DELAY, gate_delay);
  commit(2'b10);
  wait_commit_idle(2'b10, 4000);

  // first commit and beat A
  commit_at_mark(mark_first, 1'b1);
  traffic.push_single(0, 20, 1600, mark_first - 20_000_000);
  traffic.push_single(2, 21, 1600, mark_first - 20_000_000 + 200);
  traffic.push_single(1, 10, 1600, mark_first);
  traffic.push_single(3, 11, 1600, mark_first + 40);
  trigger_at(edge_a - 2, "R-wave A");
  wait_commit_idle(2'b01, 4000);

  // second commit and beat B
  write_bound_tables();
  commit_at_mark(mark_second, 1'b0);
  traffic.push_single(0, 20, 1600, mark_second - 20_000_000);
  traffic.push_single(2, 21, 1600, mark_second - 20_000_000 + 200);
  traffic.push_single(1, 12, 1600, mark_second);
  traffic.push_single(3, 13, 1600, mark_second + 40);
  traffic.push_single(1, 14, 1600, mark_second + 1900);
  traffic.push_single(3, 15, 1600, mark_second + 1998);
  traffic.push_single(0, 22, 1600, mark_second + 300_000);
  traffic.push_single(2, 23, 1600, mark_second + 300_300);
  trigger_at(edge_b - 2, "R-wave B");
  wait_commit_idle(2'b01, 4000);

  // past the miss decision of beat B
  while (local_now() < t_rb + longint'(BOUND_MISSED_LIMIT + BOUND_DETECT_LATENCY + 50) * 65536)
    clocks(100);
  drain(flush_timeout * 4);
  finish_and_check();

  // words of the specification
  rr = (t_rb - t_ra) >>> 16;
  old_first = prompt_word(0, 20, mark_first - 20_000_000, 2, 21, mark_first - 20_000_000 + 200,
                          GATE_NONE, 0);
  prompt_first = prompt_word(1, 10, mark_first - 2048, 3, 11, mark_first - 2008, gate_in_beat(
                             mark_first - 2008, start_a, BOUND_GATES, BOUND_RR_NOMINAL), 1);
  old_second = prompt_word(0, 20, mark_second - 20_000_000, 2, 21, mark_second - 20_000_000 + 200,
                           gate_in_beat(mark_second - 20_000_000 + 200, start_a, BOUND_GATES,
                                        BOUND_RR_NOMINAL), 1);
  prompt_early = prompt_word(1, 12, mark_second - 2048, 3, 13, mark_second - 2008, gate_in_beat(
                             mark_second - 2008, start_a, BOUND_GATES, BOUND_RR_NOMINAL), 1);
  prompt_late = prompt_word(1, 14, mark_second - 148, 3, 15, mark_second - 50, gate_in_beat(
                            mark_second - 50, start_b, BOUND_GATES, BOUND_RR_NOMINAL), 2);
  prompt_after = prompt_word(0, 22, mark_second + 300_000, 2, 23, mark_second + 300_300,
                             gate_in_beat(mark_second + 300_300, start_b, BOUND_GATES,
                                          BOUND_RR_NOMINAL), 2);
  check(rr >= 6000 && rr <= 9000, $sformatf("RR %0d inside the band", rr));
  compared_ring(words);

  // beat A starts before T1 - 2048: its record goes ahead of the flagged mark
  at = word_index(words, '1, flagged_mark_word(mark_first));
  check(at >= 0, $sformatf("flagged mark T1 %0d written", mark_first));
  if (at >= 0) begin
    expect_word(words, at - 2, old_first, "old-epoch prompt before beat A, in no beat");
    expect_word(words, at - 1, rwave_word(1, t_ra), "RWAVE of beat A right before the flagged mark");
    expect_word(words, at + 1, epoch_word(EPOCH_CLASS_TIME_MARK, 2), "EPOCH of the first commit");
    check(at + 2 < words.size() && words[at+2][63:60] == WORD_EPOCH_COUNTS,
          "EPOCH_COUNTS after the first commit's EPOCH");
    expect_word(words, at + 3, prompt_first, "new-epoch prompt keyed T1 - 2008 in beat A");
  end

  // beat B starts after the key of the early prompt and waits for the mark: it follows
  // that prompt
  at = word_index(words, '1, flagged_mark_word(mark_second));
  check(at >= 0, $sformatf("flagged mark T2 %0d written", mark_second));
  if (at >= 0) begin
    expect_word(words, at - 1, old_second, "old-epoch prompt in beat A right before the flagged mark");
    expect_word(words, at + 1, epoch_word(EPOCH_CLASS_TIME_MARK, 3), "EPOCH of the second commit");
    check(at + 2 < words.size() && words[at+2][63:60] == WORD_EPOCH_COUNTS,
          "EPOCH_COUNTS after the second commit's EPOCH");
    expect_word(words, at + 3, prompt_early, "new-epoch prompt keyed T2 - 2008 in beat A");
    expect_word(words, at + 4, rwave_word(2, t_rb), "RWAVE of beat B after that prompt");
    expect_word(words, at + 5, {WORD_VERDICT, VERDICT_ACCEPTED, 24'(rr), 2'b00, 32'd1},
                "verdict of beat A");
    expect_word(words, at + 6, prompt_late, "new-epoch prompt keyed T2 - 50 in beat B");
    expect_word(words, at + 7, prompt_after, "prompt keyed after T2 in beat B");
  end
  check(word_index(words, 64'hF000_FFFF_FFFF_FFFF, rwave_word(0, t_rb) & 64'hF000_FFFF_FFFF_FFFF) >
          word_index(words, '1, flagged_mark_word(mark_second)),
        "RWAVE of beat B after the flagged mark T2");
endtask

initial begin : run_flagged_bound
  wait (test_started);
  if (test_name == "top_flagged_bound") begin
    test_found = 1;
    test_flagged_bound();
    test_done = 1;
  end
end

// live sectors hold their watermarks at a fixed time, so the frontier stays there
task automatic hold_frontier(longint watermark);
  traffic.cap = watermark;
  clocks(40);
endtask

function automatic int ring_index(logic [63:0] mask, logic [63:0] value);
  foreach (ring_words[k]) if ((ring_words[k] & mask) == value) return k;
  return -1;
endfunction

// An R-wave class commit with no beat open applies at mark T. The frontier is held below
// T while local time passes it, and sector 0 rejoins at a rejoin time after T, so its
// RECOVER word leaves the merge ahead of the mark.
task automatic test_mark_commit_recover();
  longint mark;
  longint recover_time;
  int recover_at;
  int mark_at;
  logic [63:0] words[$];
  int at;
  bring_up(32'h0004_0000);
  set_time_step(32'hF424_0000);
  traffic_off();
  traffic.disorder = 0;
  reg_write(REG_STALE_TIMEOUT, 64);
  commit(2'b01);
  start_links();
  wait_commit_idle(2'b01, 4000);
  links.stale_timeout = 64;
  silence_sector_zero();

  // requested early in a mark period, so that T is the next mark
  reg_write(REG_GATE_DELAY, 2000);
  reg_write(REG_GATE_COUNT, 12);
  while (local_now() % MARK_PERIOD < 5_000_000 || local_now() % MARK_PERIOD > 50_000_000) clocks(1);
  commit(2'b10);
  mark = commit_mark(apb.last_edge);
  $display("R-wave class commit at edge %0d, applied at the mark %0d", apb.last_edge, mark);
  traffic.push_single(2, 30, 1600, mark - 30_000_000);
  traffic.push_single(3, 31, 1600, mark - 30_000_000 + 300);
  hold_frontier(mark - 2_000_000);
  wait_commit_idle(2'b10, 4000);
  check(local_now() > mark, "local time past the mark of the R-wave class commit");

  rejoin_sector_zero(mark + 30_000_000);
  wait_ring_word({WORD_RECOVER, 4'd0}, 0, 4000, recover_at);
  check(recover_at >= 0, "RECOVER of sector 0 written while the frontier is held");
  check(ring_index('1, {WORD_TIME_MARK, 12'd0, 48'(mark)}) < 0,
        "mark T not written while the frontier is held");
  clocks(200);
  traffic.cap = NEVER;
  traffic.push_single(2, 32, 1600, local_now() + 60_000_000);
  traffic.push_single(3, 33, 1600, local_now() + 60_000_000 + 300);
  clocks(3000);
  drain(flush_timeout * 4);
  finish_and_check();

  recover_at = ring_index(64'hFF00_0000_0000_0000, {WORD_RECOVER, 4'd0, 56'd0});
  mark_at = ring_index('1, {WORD_TIME_MARK, 12'd0, 48'(mark)});
  check(recover_at >= 0 && mark_at > recover_at, $sformatf(
        "RECOVER at ring word %0d ahead of mark T at ring word %0d", recover_at, mark_at));
  if (recover_at >= 0) begin
    recover_time = sext48(ring_words[recover_at][47:0] - mark[47:0]);
    check(recover_time > 0, $sformatf("rejoin time %0d after mark T %0d",
                                      ring_words[recover_at][47:0], mark));
  end

  compared_ring(words);
  at = word_index(words, '1, {WORD_TIME_MARK, 12'd0, 48'(mark)});
  check(at >= 0, "mark T written");
  check(word_index(words, 64'hFC00_0000_0000_0000, {WORD_EPOCH, EPOCH_CLASS_RWAVE, 58'd0}) == at + 1,
        "the only R-wave class EPOCH follows mark T");
  expect_word(words, at + 1, epoch_word(EPOCH_CLASS_RWAVE, 2), "R-wave class EPOCH after mark T");
  expect_word(words, at + 2, {WORD_EPOCH_COUNTS, 30'd1, 30'd0}, "its EPOCH_COUNTS");
  if (mark_at >= 0) show_context("ring", ring_words, mark_at);
endtask

initial begin : run_mark_commit_recover
  wait (test_started);
  if (test_name == "top_mark_commit_recover") begin
    test_found = 1;
    test_mark_commit_recover();
    test_done = 1;
  end
end

// Beat 2 starts before the rejoin time of a RECOVER word that has already left. No
// coincidence keyed at or after the start and no mark after it has passed, so the
// R-wave is in time.
task automatic test_recover_late_flag();
  longint trigger_edge;
  longint t_first;
  longint t_second;
  longint start_second;
  longint hold;
  longint rejoin;
  longint value;
  int recover_at;
  int rwave_at_ring;
  int before_at;
  int after_at;
  bring_up(32'h0004_0000);
  set_time_step(32'hF424_0000);
  traffic_off();
  traffic.disorder = 0;
  reg_write(REG_STALE_TIMEOUT, 64);
  reg_write(REG_TRIGGER_LATENCY, 0);
  reg_write(REG_GATE_DELAY, 200);
  reg_write(REG_GATE_COUNT, 8);
  reg_write(REG_RR_NOMINAL, RR_NOMINAL_MIN);
  reg_write(REG_RR_LOW, 100);
  reg_write(REG_RR_HIGH, 20000);
  reg_write(REG_MISSED_LIMIT, 30000);
  reg_write(REG_DETECT_LATENCY, 100);
  reg_write(REG_REFRACTORY, 300);
  commit(2'b11);
  start_links();
  wait_commit_idle(2'b11, 4000);
  links.stale_timeout = 64;

  rwave_at(edge_now() + 8, trigger_edge, t_first);
  traffic.push_single(2, 40, 1600, t_first + 200 * 65536 + 2_000_000);
  traffic.push_single(3, 41, 1600, t_first + 200 * 65536 + 2_000_300);
  clocks(600);
  silence_sector_zero();

  hold = local_now();
  hold_frontier(hold);
  rejoin_sector_zero(hold + 100_000_000);
  wait_ring_word({WORD_RECOVER, 4'd0}, 0, 4000, recover_at);
  check(recover_at >= 0, "RECOVER of sector 0 written while the frontier is held");
  rejoin = recover_at >= 0 ? unwrap(ring_words[recover_at][47:0], hold) : hold;

  rwave_pulse(trigger_edge);
  t_second = model.local_time(trigger_edge + 2);
  start_second = t_second + 200 * 65536;
  $display("hold %0d, beat 2 starts at %0d, rejoin time %0d", hold, start_second, rejoin);
  check(start_second > hold && start_second < rejoin, $sformatf(
        "beat 2 starts at %0d, between the held frontier %0d and the rejoin time %0d",
        start_second, hold, rejoin));
  traffic.push_single(2, 42, 1600, start_second - 2_000_000);
  traffic.push_single(3, 43, 1600, start_second - 2_000_000 + 300);
  traffic.push_single(2, 44, 1600, start_second + 2_000_000);
  traffic.push_single(3, 45, 1600, start_second + 2_000_300);
  clocks(100);
  traffic.cap = NEVER;
  clocks(3000);
  drain(flush_timeout * 4);
  finish_and_check();

  recover_at = ring_index(64'hFF00_0000_0000_0000, {WORD_RECOVER, 4'd0, 56'd0});
  rwave_at_ring = ring_index(64'hF000_FFFF_FFFF_FFFF, {WORD_RWAVE, 12'd0, 48'(t_second)});
  before_at = ring_index(64'hFFFF_FFFF_C000_0000, prompt_of(2, 42, 3, 43));
  after_at = ring_index(64'hFFFF_FFFF_C000_0000, prompt_of(2, 44, 3, 45));
  check(rwave_at_ring >= 0, "RWAVE of beat 2 written");
  if (rwave_at_ring >= 0)
    check(ring_words[rwave_at_ring] == rwave_word(2, t_second), $sformatf(
          "RWAVE of beat 2 is %s, not late", word_text(ring_words[rwave_at_ring])));
  check(recover_at >= 0 && rwave_at_ring > recover_at, $sformatf(
        "RECOVER at ring word %0d ahead of the RWAVE at %0d", recover_at, rwave_at_ring));
  check(before_at >= 0 && before_at < rwave_at_ring && after_at > rwave_at_ring, $sformatf(
        "prompts keyed around the start at ring words %0d and %0d, RWAVE at %0d", before_at,
        after_at, rwave_at_ring));
  if (after_at >= 0)
    check(ring_words[after_at][16:11] == gate_in_beat(start_second + 2_000_300, start_second, 8,
                                                        RR_NOMINAL_MIN) &&
            ring_words[after_at][10:0] == 2, $sformatf(
          "prompt after the start is %s, beat 2 wanted", word_text(ring_words[after_at])));
  read_counter(REG_BEAT_COUNT_BASE + 4 * BEAT_COUNT_LATE_RWAVE, value);
  check(value == 0, $sformatf("LATE_RWAVE %0d", value));
  read_counter(REG_BEAT_COUNT_BASE + 4 * BEAT_COUNT_BEATS, value);
  check(value == 2, $sformatf("BEATS %0d, 2 expected", value));
endtask

initial begin : run_recover_late_flag
  wait (test_started);
  if (test_name == "top_recover_late_flag") begin
    test_found = 1;
    test_recover_late_flag();
    test_done = 1;
  end
end
