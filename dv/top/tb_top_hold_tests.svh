// beat records that wait for a flagged time mark
localparam longint HOLD_MARK = 250_000_000;
localparam longint HOLD_LEAD = 700_000;
localparam longint HOLD_COMMIT_EDGE = 200;
localparam int HOLD_RR_NOMINAL = 4096;
localparam int HOLD_BAND_ALL = 24'hFF_FFFF;
localparam longint HOLD_DELAY = 25_000;

// beats of the case: rise edges, R times, starts and the verdict whose totals take each beat
longint hold_rise[$];
longint hold_t_r[$];
longint hold_start[$];
int hold_tally[$];
int hold_gates;
int hold_rr_low;
int hold_rr_high;

// planned coincidences and the words that the Gates rule gives them
logic [63:0] hold_word[$];
int hold_beat[$];

task automatic hold_setup(int gates, int gate_delay, int rr_low, int rr_high);
  bring_up(32'h0004_0000);
  traffic_off();
  traffic.disorder = 0;
  traffic.latency = -HOLD_LEAD;
  traffic.follow_margin = -(HOLD_LEAD + 1);
  links.idle_percent = 100;
  links.gap_percent = 0;
  start_links();
  hold_rise.delete();
  hold_t_r.delete();
  hold_start.delete();
  hold_tally.delete();
  hold_word.delete();
  hold_beat.delete();
  hold_gates = gates;
  hold_rr_low = rr_low;
  hold_rr_high = rr_high;

  reg_write(REG_BEAT_SOURCE, 0);
  reg_write(REG_TRIGGER_LATENCY, 0);
  reg_write(REG_DETECT_LATENCY, 1);
  reg_write(REG_REFRACTORY, 1);
  reg_write(REG_MISSED_LIMIT, 1_000_000);
  reg_write(REG_RR_LOW, rr_low);
  reg_write(REG_RR_HIGH, rr_high);
  reg_write(REG_BAND_MODE, 0);
  reg_write(REG_RR_NOMINAL, HOLD_RR_NOMINAL);
  reg_write(REG_GATE_COUNT, gates);
  reg_write(REG_GATE_DELAY, gate_delay);
endtask

// a time-mark commit whose write completes at the given edge, with T at the first mark
// The host poller is held off so that the write lands on that edge.
task automatic hold_mark_commit(longint commit_edge);
  logic [31:0] low;
  logic [31:0] high;
  host_enable = 0;
  while (apb.busy) @(posedge clk);
  @(posedge clk);
  check(edge_now() < commit_edge - 2, $sformatf("edge %0d still ahead of the commit at %0d",
                                                 edge_now(), commit_edge));
  while (edge_now() < commit_edge - 2) @(posedge clk);
  commit(2'b01);
  host_enable = 1;
  check(apb.last_edge == commit_edge, $sformatf("COMMIT completed at edge %0d, wanted %0d",
                                                 apb.last_edge, commit_edge));
  reg_read(REG_COMMIT_TIME_LO, low);
  reg_read(REG_COMMIT_TIME_HI, high);
  check({high[15:0], low} == 48'(HOLD_MARK), $sformatf(
        "COMMIT_TIME %0d, expected %0d", {high[15:0], low}, HOLD_MARK));
endtask

// the start of a beat whose R-trigger rises at the given edge
function automatic longint hold_start_of(longint rise, int gate_delay);
  return model.local_time(rise + 2) + longint'(gate_delay) * COARSE;
endfunction

// the first rise at or after an edge, with its gate delay, that starts a beat in [low, high]
function automatic void plan_start(longint from_edge, longint low, longint high,
                                   output longint rise, output int gate_delay);
  for (rise = from_edge; rise < from_edge + 4000; rise++) begin
    longint t_r;
    longint delay;
    t_r = model.local_time(rise + 2);
    delay = (low - t_r + COARSE - 1) / COARSE;
    if (t_r + delay * COARSE <= high) begin
      gate_delay = int'(delay);
      return;
    end
  end
  gate_delay = 0;
  check(0, $sformatf("no rise from edge %0d starts a beat in [%0d, %0d]", from_edge, low, high));
endfunction

// a planned beat: the rise of its R-trigger and the gate delay that its R-wave applies
function automatic void hold_plan(longint rise, int gate_delay);
  hold_rise.push_back(rise);
  hold_t_r.push_back(model.local_time(rise + 2));
  hold_start.push_back(hold_start_of(rise, gate_delay));
endfunction

// R-wave n + 1 as planned, then the commit of the next beat's gate delay once the class is
// free again
task automatic hold_rise_at(int n, int next_gate_delay);
  trigger_at(hold_rise[n], $sformatf("R-wave %0d", n + 1));
  if (next_gate_delay > 0) begin
    wait_commit_idle(2'b10, 100);
    reg_write(REG_GATE_DELAY, next_gate_delay);
    commit(2'b10);
  end
endtask

function automatic longint hold_rr(int beat);
  return (hold_t_r[beat] - hold_t_r[beat-1]) >>> 16;
endfunction

// beat n is closed by R-wave n + 1 with the verdict of its RR
function automatic void hold_verdicts();
  hold_tally.delete();
  hold_tally.push_back(TALLY_NONE);
  for (int beat = 1; beat <= hold_t_r.size(); beat++) begin
    longint rr;
    if (beat == hold_t_r.size()) begin
      hold_tally.push_back(TALLY_NONE);
      continue;
    end
    rr = hold_rr(beat);
    hold_tally.push_back((rr >= hold_rr_low && rr <= hold_rr_high) ? TALLY_ACCEPTED :
                         TALLY_REJECTED);
  end
endfunction

function automatic logic [63:0] verdict_word(int beat);
  longint rr;
  rr = hold_rr(beat);
  return {WORD_VERDICT, (rr >= hold_rr_low && rr <= hold_rr_high) ? VERDICT_ACCEPTED :
                                                                    VERDICT_REJECTED,
          24'(rr), 2'b00, 32'(beat)};
endfunction

// a pair with its singles on the links and its word by the Gates rule, keyed in the given
// beat; beat 0 stands for no beat
task automatic hold_pair(bit prompt, int sector_a, int crystal_a, longint time_a, int sector_b,
                         int crystal_b, longint time_b, int beat, longint send_edge = -1);
  logic [ 5:0] gate;
  logic [63:0] word;
  if (beat > 0)
    check(time_b >= hold_start[beat-1] && (beat == hold_start.size() || time_b < hold_start[beat]),
          $sformatf("pair keyed M %0d inside beat %0d", time_b - HOLD_MARK, beat));
  gate = beat == 0 ? GATE_NONE : gate_in_beat(time_b, hold_start[beat-1], hold_gates,
                                               HOLD_RR_NOMINAL);
  word = prompt_word(sector_a, crystal_a, time_a + (prompt ? 0 : HOLD_DELAY), sector_b, crystal_b,
                     time_b, gate, beat);
  if (!prompt) word[63:60] = WORD_DELAYED;
  hold_word.push_back(word);
  hold_beat.push_back(beat);
  if (send_edge < 0) begin
    traffic.push_single(sector_a, crystal_a, 1600, time_a);
    traffic.push_single(sector_b, crystal_b, 1600, time_b);
  end else begin
    traffic.push_beat(sector_a, model.local_time(send_edge), single_beat(crystal_a, 1600, time_a), 1);
    traffic.push_beat(sector_b, model.local_time(send_edge), single_beat(crystal_b, 1600, time_b), 1);
  end
endtask

function automatic int hold_pair_index(logic [63:0] word);
  foreach (hold_word[i]) if (hold_word[i] == word) return i;
  return -1;
endfunction

// every planned word written as the Gates rule gives it
task automatic check_hold_words();
  foreach (hold_word[i]) begin
    longint at;
    at = ring_find(64'hFFFF_FFFF_C000_0000, hold_word[i] & 64'hFFFF_FFFF_C000_0000, 0);
    check(at >= 0 && ring_words[at] == hold_word[i], $sformatf(
          "pair %0d written as %s, %s wanted", i, at >= 0 ? word_text(ring_words[at]) : "nothing",
          word_text(hold_word[i])));
  end
endtask

// beat and gate counters from the planned words and the verdicts of their beats
task automatic check_hold_totals();
  longint totals[MAX_GATES][GATE_COUNTS];
  longint nobeat_p;
  longint nobeat_d;
  longint overtime_p;
  longint overtime_d;
  longint value;
  foreach (totals[g, c]) totals[g][c] = 0;
  nobeat_p = 0;
  nobeat_d = 0;
  overtime_p = 0;
  overtime_d = 0;
  foreach (hold_word[i]) begin
    bit prompt;
    logic [5:0] gate;
    int tally;
    prompt = hold_word[i][63:60] == WORD_PROMPT;
    gate = hold_word[i][16:11];
    tally = hold_tally[hold_beat[i]];
    if (gate == GATE_NONE) begin
      if (prompt) nobeat_p++;
      else nobeat_d++;
    end else if (gate == GATE_OVERTIME) begin
      if (prompt) overtime_p++;
      else overtime_d++;
    end else if (tally == TALLY_ACCEPTED) begin
      totals[gate][prompt ? GATE_COUNT_ACC_PROMPTS : GATE_COUNT_ACC_DELAYEDS]++;
    end else if (tally == TALLY_REJECTED) begin
      totals[gate][prompt ? GATE_COUNT_REJ_PROMPTS : GATE_COUNT_REJ_DELAYEDS]++;
    end
  end
  read_counter(REG_BEAT_COUNT_BASE + 4 * BEAT_COUNT_NOBEAT_PROMPTS, value);
  check(value == nobeat_p, $sformatf("NOBEAT_PROMPTS %0d, %0d wanted", value, nobeat_p));
  read_counter(REG_BEAT_COUNT_BASE + 4 * BEAT_COUNT_NOBEAT_DELAYEDS, value);
  check(value == nobeat_d, $sformatf("NOBEAT_DELAYEDS %0d, %0d wanted", value, nobeat_d));
  read_counter(REG_BEAT_COUNT_BASE + 4 * BEAT_COUNT_OVERTIME_PROMPTS, value);
  check(value == overtime_p, $sformatf("OVERTIME_PROMPTS %0d, %0d wanted", value, overtime_p));
  read_counter(REG_BEAT_COUNT_BASE + 4 * BEAT_COUNT_OVERTIME_DELAYEDS, value);
  check(value == overtime_d, $sformatf("OVERTIME_DELAYEDS %0d, %0d wanted", value, overtime_d));
  for (int g = 0; g < MAX_GATES; g++) begin
    for (int c = 0; c < GATE_COUNTS; c++) begin
      read_counter(REG_GATE_COUNT_BASE + 18'(GATE_COUNT_STRIDE * g + 4 * c), value);
      check(value == totals[g][c], $sformatf("gate %0d counter %0d: %0d, %0d wanted", g, c, value,
                                             totals[g][c]));
    end
  end
endtask

task automatic check_beat_counts(longint beats, longint accepted, longint rejected,
                                 longint dropped);
  longint value;
  read_counter(REG_BEAT_COUNT_BASE + 4 * BEAT_COUNT_BEATS, value);
  check(value == beats, $sformatf("BEATS %0d, %0d wanted", value, beats));
  read_counter(REG_BEAT_COUNT_BASE + 4 * BEAT_COUNT_ACCEPTED, value);
  check(value == accepted, $sformatf("ACCEPTED %0d, %0d wanted", value, accepted));
  read_counter(REG_BEAT_COUNT_BASE + 4 * BEAT_COUNT_REJECTED, value);
  check(value == rejected, $sformatf("REJECTED %0d, %0d wanted", value, rejected));
  read_counter(REG_BEAT_COUNT_BASE + 4 * BEAT_COUNT_MISSED, value);
  check(value == 0, $sformatf("MISSED %0d", value));
  read_counter(REG_BEAT_COUNT_BASE + 4 * BEAT_COUNT_LATE_RWAVE, value);
  check(value == 0, $sformatf("LATE_RWAVE %0d", value));
  read_counter(REG_BEAT_COUNT_BASE + 4 * BEAT_COUNT_RWAVE_DROPPED, value);
  check(value == dropped, $sformatf("RWAVE_DROPPED %0d, %0d wanted", value, dropped));
endtask

// the words of a record that applies an R-wave class commit, with the counts of the epoch
// that its marker closes
function automatic void push_record_words(ref logic [63:0] run[$], input int beat, input int epoch,
                                          input int prompts, input int delayeds);
  run.push_back(rwave_word(beat, hold_t_r[beat-1]));
  if (beat > 1) run.push_back(verdict_word(beat - 1));
  run.push_back(epoch_word(EPOCH_CLASS_RWAVE, epoch));
  run.push_back({WORD_EPOCH_COUNTS, 30'(prompts), 30'(delayeds)});
endfunction

// the compared words from a place on against a run of words of the specification
task automatic expect_run(logic [63:0] words[$], int at, logic [63:0] run[$], string what);
  int wrong;
  wrong = 0;
  foreach (run[i]) begin
    if (at + i < words.size() && words[at+i] == run[i]) continue;
    wrong++;
    if (wrong > 3) continue;
    check(0, $sformatf("%s: compared word %0d is %s, expected %s", what, at + i,
                       (at + i < words.size()) ? word_text(words[at+i]) : "missing",
                       word_text(run[i])));
    if (wrong == 1 && at + i < words.size()) show_context("word", words, at + i);
  end
  check(wrong == 0, $sformatf("%s: %0d of %0d words as specified", what, run.size() - wrong,
                              run.size()));
endtask

function automatic logic [63:0] mark_word(longint mark);
  return {WORD_TIME_MARK, 12'd0, 48'(mark)};
endfunction

function automatic int rwave_count(longint t_r);
  int count;
  count = 0;
  foreach (ring_words[k])
    if (ring_words[k][63:60] == WORD_RWAVE && ring_words[k][47:0] == 48'(t_r)) count++;
  return count;
endfunction

// A reset between cases of one run. The bus is idle first, because a transfer cut by the
// reset would end unanswered.
task automatic hold_reset();
  host_enable = 0;
  while (apb.busy) @(posedge clk);
  @(posedge clk);
  test_rst_n <= 1'b0;
  clocks(5);
  model.clear();
  model.mark_taken.delete();
  model.close_queued.delete();
  traffic = new(N_SECTORS);
  traffic.crystal_limit = N_CRYSTALS;
  ring_words.delete();
  ring_edges.delete();
  links.clear_counts();
  compare_done = 0;
  counters_done = 0;
  rwave_dropped_expected = 0;
  test_rst_n <= 1'b1;
endtask

// Ten R-waves while the flagged mark at M waits for old-epoch pair B, whose live single
// sector 2 holds back until edge 63,898. Beats 2 to 10 start after M - 2048, so their
// records wait for the mark. Records 2 to 9 carry commits and fill the queue, so record
// 10 finds no room: it goes without its commit, which stays pending, and is dropped.
// Beat 10 would then start with GATE_DELAY 63, not 7, but no coincidence shows it.
localparam int CROWD_RISES = 10;
localparam longint CROWD_RISE[CROWD_RISES] = '{
    55_716, 56_516, 57_456, 58_346, 59_286, 60_176, 61_116, 62_056, 62_946, 63_886};
localparam int CROWD_DELAY[CROWD_RISES] = '{13, 446, 390, 337, 281, 228, 172, 116, 63, 7};
localparam longint CROWD_OFFSET[CROWD_RISES] = '{
    -31_499_595, 2_493, 4_352, 7_507, 9_366, 12_520, 14_379, 16_238, 19_393, 21_252};
localparam longint CROWD_HELD_EDGE = 63_898;

task automatic test_records_crowded(int gates);
  longint mark;
  longint value;
  logic [31:0] data;
  logic [63:0] words[$];
  logic [63:0] run[$];
  logic [63:0] fresh;
  logic [63:0] late_pair;
  int fresh_index;
  int pair_a;
  int pair_b;
  int at;
  mark = HOLD_MARK;
  $display("crowded flagged mark, %0d gates", gates);
  hold_setup(gates, CROWD_DELAY[0], 1, HOLD_BAND_ALL);
  hold_mark_commit(HOLD_COMMIT_EDGE);
  commit(2'b10);

  // the planned starts
  for (int n = 0; n < CROWD_RISES; n++) begin
    hold_plan(CROWD_RISE[n], CROWD_DELAY[n]);
    check(hold_start[n] - mark == CROWD_OFFSET[n], $sformatf(
          "beat %0d starts at M %0d, wanted M %0d", n + 1, hold_start[n] - mark, CROWD_OFFSET[n]));
  end

  // pairs, with the tags of the held regions
  hold_pair(1, 0, 10, hold_start[0] + 19_900, 1, 11, hold_start[0] + 20_000, 1);
  hold_pair(0, 0, 20, mark - 22_307, 1, 21, mark + 3_193, 2);
  pair_a = hold_word.size() - 1;
  late_pair = prompt_word(0, 30, mark - 1_500 + HOLD_DELAY, 2, 31, mark + 24_000, gate_in_beat(
                          mark + 24_000, hold_start[8], gates, HOLD_RR_NOMINAL), 9);
  late_pair[63:60] = WORD_DELAYED;
  hold_word.push_back(late_pair);
  hold_beat.push_back(9);
  pair_b = hold_word.size() - 1;
  traffic.push_single(0, 30, 1600, mark - 1_500);
  traffic.push_beat(2, model.local_time(CROWD_HELD_EDGE), single_beat(31, 1600, mark + 24_000), 1);
  hold_pair(1, 3, 40, mark + 900, 1, 41, mark + 1_000, 1);
  fresh_index = hold_word.size() - 1;
  fresh = hold_word[fresh_index];

  for (int n = 0; n < CROWD_RISES; n++)
    hold_rise_at(n, n + 1 < CROWD_RISES ? CROWD_DELAY[n+1] : 0);
  while (local_now() < mark + 2_000_000) clocks(100);

  // record 10 is dropped and the region of beat 9 stays open
  model.add_dropped_rwave(10);
  rwave_dropped_expected = 1;
  hold_verdicts();
  hold_tally[9] = TALLY_NONE;
  drain(flush_timeout * 4);
  finish_and_check();

  // the new-epoch prompt in beat 1
  at = int'(ring_find(64'hFFFF_FFFF_C000_0000, fresh & 64'hFFFF_FFFF_C000_0000, 0));
  check(at >= 0 && ring_words[at][16:11] == fresh[16:11] && ring_words[at][10:0] == 11'd1,
        $sformatf("new-epoch prompt keyed M + 1000 written as %s, gate %0d beat 1 wanted",
                  at >= 0 ? word_text(ring_words[at]) : "nothing", fresh[16:11]));
  check(at >= 0 && ring_words[at] == fresh, "new-epoch prompt word as specified");
  read_counter(REG_BEAT_COUNT_BASE + 4 * BEAT_COUNT_NOBEAT_PROMPTS, value);
  check(value == 0, $sformatf("NOBEAT_PROMPTS %0d, 0 wanted", value));
  read_counter(REG_GATE_COUNT_BASE + 18'(GATE_COUNT_STRIDE * fresh[16:11] + 4 *
                                         GATE_COUNT_ACC_PROMPTS), value);
  check(value == (fresh[16:11] == 0 ? 2 : 1), $sformatf(
        "accepted prompts of gate %0d: %0d, %0d wanted", fresh[16:11], value,
        fresh[16:11] == 0 ? 2 : 1));

  // held records after the mark, pairs A and B ahead of it in beats 2 and 9
  check_hold_words();
  compared_ring(words);
  at = word_index(words, '1, flagged_mark_word(mark));
  check(at >= 3, $sformatf("flagged mark %0d written after three pairs", mark));
  if (at >= 3) begin
    run.delete();
    run.push_back(hold_word[0]);
    run.push_back(hold_word[pair_a]);
    run.push_back(hold_word[pair_b]);
    run.push_back(flagged_mark_word(mark));
    run.push_back(epoch_word(EPOCH_CLASS_TIME_MARK, 2));
    run.push_back({WORD_EPOCH_COUNTS, 30'd1, 30'd2});
    run.push_back(fresh);
    for (int beat = 2; beat <= 9; beat++) push_record_words(run, beat, beat + 1, beat == 2, 0);
    run.push_back(mark_word(2 * mark));
    expect_run(words, at - 3, run, "words around the flagged mark");
  end
  check(rwave_count(hold_t_r[9]) == 0, "no RWAVE word of R-wave 10");
  check(count_words(WORD_RWAVE) == 9, $sformatf("%0d RWAVE words, 9 wanted",
                                                  count_words(WORD_RWAVE)));

  // counters, and the commit that found no room
  check_beat_counts(9, 8, 0, 1);
  check_hold_totals();
  reg_read(REG_COMMIT_STATUS, data);
  check(data[1:0] == 2'b10, $sformatf("COMMIT_STATUS %b, the R-wave class still pending",
                                      data[1:0]));
  reg_read(REG_EPOCH, data);
  check(data == 10, $sformatf("EPOCH %0d, 10 wanted", data));
endtask

initial begin : run_records_crowded
  wait (test_started);
  if (test_name == "top_records_crowded") begin
    test_found = 1;
    test_records_crowded(gate_count_arg);
    test_done = 1;
  end
end

initial begin : run_records_crowded_gates
  wait (test_started);
  if (test_name == "top_records_crowded_gates") begin
    int gate_list[$];
    test_found = 1;
    gate_list = '{2, 32};
    foreach (gate_list[i]) begin
      if (i > 0) hold_reset();
      test_records_crowded(gate_list[i]);
    end
    test_done = 1;
  end
end

// Old-epoch coincidences in four held beats whose verdicts alternate, so that their counts
// reach both columns of gate 0, and new-epoch prompts in held beats 2 and 5. Rises 800
// clocks apart give an RR inside the band of 40 to 55, and 1000 clocks apart one above it.
localparam int HELD_RISES = 7;
localparam int HELD_RR_LOW = 40;
localparam int HELD_RR_HIGH = 55;

task automatic test_records_held_totals(int gates);
  longint mark;
  longint rise;
  int delay[HELD_RISES];
  logic [63:0] words[$];
  logic [63:0] run[$];
  int at;
  mark = HOLD_MARK;
  hold_setup(gates, 13, HELD_RR_LOW, HELD_RR_HIGH);
  hold_mark_commit(HOLD_COMMIT_EDGE);
  commit(2'b10);

  // beat 1 long before the mark, beats 2 to 5 within 22,000 LSBs after M - 2048, 6 and 7 later
  delay[0] = 13;
  hold_plan(55_716, delay[0]);
  plan_start(hold_rise[0] + 800, mark - 1_900, mark + 300, rise, delay[1]);
  hold_plan(rise, delay[1]);
  plan_start(hold_rise[1] + 1_000, mark + 4_000, mark + 8_000, rise, delay[2]);
  hold_plan(rise, delay[2]);
  plan_start(hold_rise[2] + 800, mark + 11_000, mark + 15_000, rise, delay[3]);
  hold_plan(rise, delay[3]);
  plan_start(hold_rise[3] + 1_000, mark + 18_000, mark + 22_000, rise, delay[4]);
  hold_plan(rise, delay[4]);
  plan_start(hold_rise[4] + 800, mark + 5_000_000, mark + 5_100_000, rise, delay[5]);
  hold_plan(rise, delay[5]);
  plan_start(hold_rise[5] + 1_000, mark + 40_000_000, mark + 40_100_000, rise, delay[6]);
  hold_plan(rise, delay[6]);
  hold_verdicts();
  for (int n = 0; n < HELD_RISES; n++)
    $display("beat %0d: rise at edge %0d, gate delay %0d, X - M %0d, verdict %0d", n + 1,
             hold_rise[n], delay[n], hold_start[n] - mark, hold_tally[n+1]);
  for (int beat = 1; beat < HELD_RISES; beat++)
    check(hold_tally[beat] == (beat % 2 == 1 ? TALLY_ACCEPTED : TALLY_REJECTED), $sformatf(
          "beat %0d with RR %0d gets the planned verdict", beat, hold_rr(beat)));

  // old-epoch prompt in beat 2, delayeds in beats 3 to 5, new-epoch prompts in 2, 5 and 6
  hold_pair(1, 0, 50, hold_start[0] + 19_999_900, 1, 51, hold_start[0] + 20_000_000, 1);
  hold_pair(1, 0, 52, mark - 300, 2, 53, mark + 400, 2);
  hold_pair(1, 3, 54, mark + 1_600, 1, 55, mark + 1_700, 2);
  hold_pair(0, 0, 56, mark - 16_500, 1, 57, mark + 9_000, 3);
  hold_pair(0, 0, 58, mark - 9_500, 2, 59, mark + 16_000, 4);
  hold_pair(0, 0, 60, mark - 2_500, 3, 61, mark + 23_000, 5);
  hold_pair(1, 2, 64, mark + 3_000_000, 3, 65, mark + 3_000_100, 5);
  hold_pair(1, 0, 62, hold_start[5] + 19_999_900, 1, 63, hold_start[5] + 20_000_000, 6);

  for (int n = 0; n < HELD_RISES; n++) hold_rise_at(n, n + 1 < HELD_RISES ? delay[n+1] : 0);
  while (local_now() < hold_start[5] + 21_000_000) clocks(100);
  drain(flush_timeout * 4);
  finish_and_check();

  check_hold_words();
  compared_ring(words);
  at = word_index(words, '1, flagged_mark_word(mark));
  check(at >= 5, $sformatf("flagged mark %0d written after five pairs", mark));
  if (at >= 5) begin
    run.delete();
    run.push_back(hold_word[0]);
    run.push_back(hold_word[1]);
    run.push_back(hold_word[3]);
    run.push_back(hold_word[4]);
    run.push_back(hold_word[5]);
    run.push_back(flagged_mark_word(mark));
    run.push_back(epoch_word(EPOCH_CLASS_TIME_MARK, 2));
    run.push_back({WORD_EPOCH_COUNTS, 30'd2, 30'd3});
    push_record_words(run, 2, 3, 0, 0);
    run.push_back(hold_word[2]);
    push_record_words(run, 3, 4, 1, 0);
    push_record_words(run, 4, 5, 0, 0);
    push_record_words(run, 5, 6, 0, 0);
    run.push_back(hold_word[6]);
    push_record_words(run, 6, 7, 1, 0);
    run.push_back(hold_word[7]);
    push_record_words(run, 7, 8, 1, 0);
    run.push_back(mark_word(2 * mark));
    expect_run(words, at - 5, run, "words around the flagged mark");
  end
  check_beat_counts(7, 3, 3, 0);
  check_hold_totals();
endtask

initial begin : run_records_held_totals
  wait (test_started);
  if (test_name == "top_records_held_totals") begin
    test_found = 1;
    test_records_held_totals(gate_count_arg);
    test_done = 1;
  end
end

// A commit, a time mark and an R-wave on one event time: the R-wave that applies an R-wave
// class commit starts beat 2 exactly at the flagged mark M. Old-epoch pairs keyed at M and
// at M + 4000 precede the mark and take beat 2 while its record waits.
task automatic test_records_same_time(int gates);
  longint mark;
  longint rise;
  int delay;
  logic [63:0] words[$];
  logic [63:0] run[$];
  int at;
  mark = HOLD_MARK;
  hold_setup(gates, 100, 1, HOLD_BAND_ALL);
  hold_mark_commit(HOLD_COMMIT_EDGE);
  commit(2'b10);

  hold_plan(5_000, 100);
  plan_start(6_000, mark, mark, rise, delay);
  hold_plan(rise, delay);
  check(hold_start[1] == mark, $sformatf("beat 2 starts at M %0d", hold_start[1] - mark));
  $display("beat 2: rise at edge %0d, gate delay %0d", rise, delay);

  hold_pair(1, 0, 10, hold_start[0] + 19_900, 1, 11, hold_start[0] + 20_000, 1);
  hold_pair(1, 0, 20, mark - 500, 2, 21, mark, 2);
  hold_pair(0, 0, 22, mark - 21_500, 1, 23, mark + 4_000, 2);
  hold_pair(1, 3, 24, mark + 5_900, 2, 25, mark + 6_000, 2);

  hold_rise_at(0, delay);
  hold_rise_at(1, 0);
  while (local_now() < mark + 2_000_000) clocks(100);
  hold_verdicts();
  drain(flush_timeout * 4);
  finish_and_check();

  check_hold_words();
  compared_ring(words);
  at = word_index(words, '1, flagged_mark_word(mark));
  check(at >= 3, $sformatf("flagged mark %0d written after three pairs", mark));
  if (at >= 3) begin
    run.delete();
    run.push_back(hold_word[0]);
    run.push_back(hold_word[1]);
    run.push_back(hold_word[2]);
    run.push_back(flagged_mark_word(mark));
    run.push_back(epoch_word(EPOCH_CLASS_TIME_MARK, 2));
    run.push_back({WORD_EPOCH_COUNTS, 30'd2, 30'd1});
    push_record_words(run, 2, 3, 0, 0);
    run.push_back(hold_word[3]);
    run.push_back(mark_word(2 * mark));
    expect_run(words, at - 3, run, "words around the flagged mark");
  end
  check_beat_counts(2, 1, 0, 0);
  check_hold_totals();
endtask

initial begin : run_records_same_time
  wait (test_started);
  if (test_name == "top_records_same_time") begin
    test_found = 1;
    test_records_same_time(gate_count_arg);
    test_done = 1;
  end
end

// Sectors 2 and 3 take singles raw after T before the commit request, so that old-epoch
// prompts are keyed at M + 50,300 and M + 80,400, past M + D + W + 2047. Beats 2 and 3
// start in that span before the request and beat 4 after it, and all three wait for the
// mark. New-epoch prompts keyed in beats 1 to 4 follow it.
localparam int LATE_RISES = 5;
localparam longint LATE_SEND_EDGE = 62_000;
localparam longint LATE_COMMIT_EDGE = 63_200;

task automatic test_records_late_commit(int gates);
  longint mark;
  longint rise;
  int delay[LATE_RISES];
  logic [31:0] data;
  logic [63:0] words[$];
  logic [63:0] run[$];
  int at;
  mark = HOLD_MARK;
  hold_setup(gates, 13, 1, HOLD_BAND_ALL);
  commit(2'b10);

  delay[0] = 13;
  hold_plan(55_716, delay[0]);
  plan_start(61_000, mark + 30_000, mark + 40_000, rise, delay[1]);
  hold_plan(rise, delay[1]);
  plan_start(62_300, mark + 60_000, mark + 70_000, rise, delay[2]);
  hold_plan(rise, delay[2]);
  plan_start(LATE_COMMIT_EDGE + 200, mark + 85_000, mark + 95_000, rise, delay[3]);
  hold_plan(rise, delay[3]);
  delay[4] = delay[3];
  hold_plan(64_400, delay[4]);
  for (int n = 0; n < LATE_RISES; n++)
    $display("beat %0d: rise at edge %0d, gate delay %0d, X - M %0d", n + 1, hold_rise[n], delay[n],
             hold_start[n] - mark);

  hold_pair(1, 0, 10, hold_start[0] + 19_900, 1, 11, hold_start[0] + 20_000, 1);
  hold_pair(1, 2, 70, mark + 50_000, 3, 71, mark + 50_300, 2, LATE_SEND_EDGE);
  hold_pair(1, 2, 72, mark + 80_000, 3, 73, mark + 80_400, 3, LATE_SEND_EDGE + 10);
  hold_pair(1, 0, 74, mark + 900, 1, 75, mark + 1_000, 1);
  hold_pair(1, 0, 76, mark + 44_900, 1, 77, mark + 45_000, 2);
  hold_pair(1, 0, 78, mark + 71_900, 1, 79, mark + 72_000, 3);
  hold_pair(1, 0, 80, mark + 99_900, 1, 81, mark + 100_000, 4);

  hold_rise_at(0, delay[1]);
  hold_rise_at(1, delay[2]);
  hold_rise_at(2, delay[3]);
  hold_mark_commit(LATE_COMMIT_EDGE);
  reg_read(REG_LATE_COMMIT, data);
  check(data[3:0] == 4'b1100, $sformatf("LATE_COMMIT %b, sectors 2 and 3 wanted", data[3:0]));
  reg_read(REG_IRQ_STATUS, data);
  check(data[IRQ_LATE_COMMIT_BIT], "IRQ_STATUS.LATE_COMMIT set");
  hold_rise_at(3, 0);
  hold_rise_at(4, 0);
  while (local_now() < mark + 2_000_000) clocks(100);
  hold_verdicts();
  drain(flush_timeout * 4);
  finish_and_check();

  check_hold_words();
  compared_ring(words);
  at = word_index(words, '1, flagged_mark_word(mark));
  check(at >= 3, $sformatf("flagged mark %0d written after three pairs", mark));
  if (at >= 3) begin
    run.delete();
    run.push_back(hold_word[0]);
    run.push_back(hold_word[1]);
    run.push_back(hold_word[2]);
    run.push_back(flagged_mark_word(mark));
    run.push_back(epoch_word(EPOCH_CLASS_TIME_MARK, 2));
    run.push_back({WORD_EPOCH_COUNTS, 30'd3, 30'd0});
    run.push_back(hold_word[3]);
    push_record_words(run, 2, 3, 1, 0);
    run.push_back(hold_word[4]);
    push_record_words(run, 3, 4, 1, 0);
    run.push_back(hold_word[5]);
    push_record_words(run, 4, 5, 1, 0);
    run.push_back(hold_word[6]);
    run.push_back(rwave_word(5, hold_t_r[4]));
    run.push_back(verdict_word(4));
    run.push_back(mark_word(2 * mark));
    expect_run(words, at - 3, run, "words around the flagged mark");
  end
  check_beat_counts(5, 4, 0, 0);
  check_hold_totals();
endtask

initial begin : run_records_late_commit
  wait (test_started);
  if (test_name == "top_records_late_commit") begin
    test_found = 1;
    test_records_late_commit(gate_count_arg);
    test_done = 1;
  end
end
