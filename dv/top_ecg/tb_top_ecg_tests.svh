// compressed ECG time: one sample every ADC_CLOCKS clocks at STEP_ECG scanner LSBs per clock
localparam int ADC_CLOCKS = 130;
localparam logic [31:0] STEP_ECG = 32'(62500) << 16;
localparam real ECG_LSB_PER_SAMPLE = real'(ADC_CLOCKS) * 62500.0;
localparam real ECG_LSB_PER_MS = ECG_LSB_PER_SAMPLE * 2.0;
localparam real COARSE = 65536.0;
localparam real MATCH_MS = 75.0;

// r-wave class settings, in ms of ECG time
real gate_delay_ms = 200.0;
real rr_low_ms = 400.0;
real rr_high_ms = 1500.0;
real rr_nominal_ms = 1000.0;
real missed_limit_ms = 2000.0;
real detect_latency_ms = 160.0;
real refractory_ms = 200.0;
int band_mode = 0;
int band_below = 20;
int band_above = 20;
int leadoff_time = 200;
int leadoff_recover = 1000;
logic [23:0] set_gate_delay;
logic [23:0] set_rr_low;
logic [23:0] set_rr_high;
logic [23:0] set_missed_limit;
logic [23:0] set_detect_latency;

function automatic logic [23:0] coarse_of_ms(real ms);
  return 24'(longint'(ms * ECG_LSB_PER_MS / COARSE));
endfunction

task automatic bring_up(logic [31:0] step);
  wait (rst_n === 1'b1);
  clocks(4);
  if (step != TIME_STEP_RESET) reg_write(REG_TIME_STEP, step);
  setup_dma(32'h0004_0000);
  links.enable = 1;
  links.idle_percent = 20;
endtask

// a few annihilation pairs, so that the list-mode carries gated coincidences, and idle beats
// sparse enough that the model's input stays small over millions of clocks
task automatic start_singles(int clocks_per_pair);
  links.idle_percent = 2;
  traffic.pair_gap   = longint'(clocks_per_pair) * longint'(STEP_ECG >> 16);
  traffic.start(local_now());
endtask

task automatic commit_r_class();
  logic [31:0] status;
  set_gate_delay = coarse_of_ms(gate_delay_ms);
  set_rr_low = coarse_of_ms(rr_low_ms);
  set_rr_high = coarse_of_ms(rr_high_ms);
  set_missed_limit = coarse_of_ms(missed_limit_ms);
  set_detect_latency = coarse_of_ms(detect_latency_ms);
  reg_write(REG_BEAT_SOURCE, 1);
  reg_write(REG_GATE_DELAY, 32'(set_gate_delay));
  reg_write(REG_RR_LOW, 32'(set_rr_low));
  reg_write(REG_RR_HIGH, 32'(set_rr_high));
  reg_write(REG_RR_NOMINAL, 32'(coarse_of_ms(rr_nominal_ms)));
  reg_write(REG_MISSED_LIMIT, 32'(set_missed_limit));
  reg_write(REG_DETECT_LATENCY, 32'(set_detect_latency));
  reg_write(REG_REFRACTORY, 32'(coarse_of_ms(refractory_ms)));
  reg_write(REG_BAND_MODE, band_mode);
  reg_write(REG_BAND_PERCENT, {16'd0, 8'(band_above), 8'(band_below)});
  reg_write(REG_LEADOFF_TIME, leadoff_time);
  reg_write(REG_LEADOFF_RECOVER, leadoff_recover);
  reg_write(REG_COMMIT, 32'h2);
  for (int polls = 0; polls < 2000; polls++) begin
    reg_read(REG_COMMIT_STATUS, status);
    if (status[1] == 1'b0) break;
    clocks(50);
  end
  check(status[1] == 1'b0, "R-wave class commit applied");
  // active copies
  reg_read(REG_BEAT_SOURCE + 18'h100, status);
  check(status == 1, $sformatf("active BEAT_SOURCE %0d", status));
  reg_read(REG_GATE_DELAY + 18'h100, status);
  check(status == 32'(set_gate_delay), $sformatf("active GATE_DELAY %0d", status));
  reg_read(REG_LEADOFF_TIME + 18'h100, status);
  check(status == leadoff_time, $sformatf("active LEADOFF_TIME %0d", status));
  reg_read(REG_LEADOFF_RECOVER + 18'h100, status);
  check(status == leadoff_recover, $sformatf("active LEADOFF_RECOVER %0d", status));
endtask

task automatic make_wave(string options, int seed);
  string command;
  int rc;
  command =
      $sformatf("python3 dv/ecg/ecg_wave.py --out %s/wave --seed %0d %s", outdir, seed, options);
  $display("%s", command);
  rc = $system(command);
  check(rc == 0, $sformatf("waveform generator exit %0d", rc));
  adc.open_file({outdir, "/wave.smp"});
endtask

task automatic adc_clock(real ppm, real drift, real jitter_ns);
  adc.period_ns  = CLOCK_NS * ADC_CLOCKS;
  adc.offset_ppm = ppm;
  adc.drift_ppm  = drift;
  adc.jitter_ns  = jitter_ns;
endtask

// a path that sends no START frame ends the test at once
task automatic ecg_enable(int spi_div);
  int starts;
  starts = adc.starts;
  adc.spi_div = spi_div;
  reg_write(REG_SPI_DIV, spi_div);
  reg_write(REG_ECG_CTRL, 1);
  for (int k = 0; k < 100 && adc.starts == starts; k++) clocks(spi_div * 40);
  check(adc.starts == starts + 1, "START frame sent when ENABLE was set");
  if (adc.starts == starts) finish(1);
endtask

task automatic ecg_disable();
  logic [31:0] status;
  reg_write(REG_ECG_CTRL, 0);
  for (int polls = 0; polls < 5000; polls++) begin
    reg_read(REG_ECG_STATUS, status);
    if (status[ECG_STATUS_IDLE_BIT]) break;
    clocks(20);
  end
  check(status[ECG_STATUS_IDLE_BIT] == 1'b1, "ECG path idle after ENABLE cleared");
endtask

// wait deadline the ADC has produced a number of samples since its last start
task automatic wait_samples(longint count);
  while (adc.index_next < count) clocks(ADC_CLOCKS);
  check(adc.frames_read > 0, "DATA frames read");
  if (adc.frames_read == 0) finish(1);
endtask

task automatic wait_file_end();
  while (adc.source_fd != 0 && !$feof(adc.source_fd)) clocks(1000);
  clocks(ADC_CLOCKS * 400);
endtask

// a quarter second past the last true R peak, which is past its R-wave record
task automatic wait_last_beat();
  int fd;
  string line;
  real last;
  int beat;
  real index;
  string what;
  last = -1.0;
  fd   = $fopen({outdir, "/wave.truth"}, "r");
  check(fd != 0, "truth file opened");
  while (fd != 0 && !$feof(
      fd
  )) begin
    if ($fgets(line, fd) == 0) break;
    if ($sscanf(line, "R %d %f %s", beat, index, what) == 3 && index > last) last = index;
  end
  if (fd != 0) $fclose(fd);
  check(last > 0.0, "true beats read");
  wait_samples(longint'(last) + 500);
endtask

// past the missed-beat decision of the last beat, then long enough for the ring to flush
task automatic drain_ring();
  longint wait_lsb;
  longint deadline;
  wait_lsb = (longint'(set_missed_limit) + longint'(set_detect_latency)) * 65536;
  deadline = local_now() + wait_lsb + 64'd4 * TIME_MARK_PERIOD;
  while (local_now() < deadline) clocks(1000);
  clocks(20000);
  settle_links();
  host_poll();
  host_enable = 0;
endtask

// singles stop, then every watermark jumps past the next marks and the output settles
task automatic settle_links();
  longint final_watermark;
  int stable;
  int previous;
  traffic.stop_time = local_now();
  traffic.generated = traffic.stop_time;
  for (int guard = 0; guard < 20000; guard++) begin
    int waiting;
    waiting = 0;
    for (int s = 0; s < N_SECTORS; s++) waiting += traffic.pending[s].size();
    if (waiting == 0) break;
    clocks(10);
  end
  final_watermark = ((local_now() + 4 * DISORDER_BOUND) / MARK_PERIOD + 1) * MARK_PERIOD + 20000;
  traffic.cap = final_watermark + 1;
  traffic.follow_margin = -(64'd1 << 46);
  links.idle_percent = 50;
  stable = 0;
  previous = -1;
  for (int round = 0; round < 100 && stable < 3; round++) begin
    clocks(2000);
    host_poll();
    if (ring_words.size() == previous) stable++;
    else stable = 0;
    previous = ring_words.size();
  end
  check(stable >= 3, "list-mode output settled");
endtask

// true R peaks on scanner time, from the ADC's own sample clock
// A beat from 228 samples before a lead-off to LEADOFF_RECOVER samples after it is not scored.
task automatic read_truth(output real peak[$], output string kind[$], output int number[$]);
  int fd;
  string line;
  string lines[$];
  longint rail_first[$];
  longint rail_end[$];
  int untimed;
  fd = $fopen({outdir, "/wave.truth"}, "r");
  check(fd != 0, "truth file opened");
  if (fd == 0) return;
  while (!$feof(
      fd
  )) begin
    if ($fgets(line, fd) == 0) break;
    lines.push_back(line);
  end
  $fclose(fd);
  foreach (lines[k]) begin
    longint first;
    longint last;
    if ($sscanf(lines[k], "L %d %d", first, last) == 2) begin
      rail_first.push_back(first - 228);
      rail_end.push_back(last - 1 + longint'(leadoff_recover));
    end
  end
  untimed = 0;
  foreach (lines[k]) begin
    int beat;
    real index;
    string what;
    if ($sscanf(lines[k], "R %d %f %s", beat, index, what) == 3) begin
      longint low;
      real at;
      foreach (rail_first[r])
      if (index >= real'(rail_first[r]) && index <= real'(rail_end[r])) what = "X";
      low = longint'($floor(index));
      if (!adc.tick_time.exists(low) || !adc.tick_time.exists(low + 1)) begin
        untimed++;
        continue;
      end
      at = adc.tick_time[low] + (index - real'(low)) * (adc.tick_time[low+1] - adc.tick_time[low]);
      peak.push_back(scanner_at(at));
      kind.push_back(what);
      number.push_back(beat);
    end
  end
  check(untimed == 0, $sformatf("%0d true beats after the ADC stopped", untimed));
endtask

// R-wave times of the list-mode against the true peaks, in ms of ECG time
task automatic score_rwaves(int learning_beats, output int matched);
  real peak[$];
  string kind[$];
  int number[$];
  longint rwave[$];
  bit used[$];
  int in_bound;
  int missed;
  int scored;
  real worst;
  worst = 0.0;
  read_truth(peak, kind, number);
  foreach (ring_words[k])
    if (ring_words[k][63:60] == WORD_RWAVE) rwave.push_back(ring_words[k][47:0]);
  foreach (rwave[k]) used.push_back(0);
  matched  = 0;
  in_bound = 0;
  missed   = 0;
  scored   = 0;
  foreach (peak[b]) begin
    int  best;
    real best_error;
    if (kind[b] == "X") continue;
    best = -1;
    best_error = 1.0e30;
    foreach (rwave[k]) begin
      real error;
      error = (real'(rwave[k]) - peak[b]) / ECG_LSB_PER_MS;
      if (!used[k] && error < MATCH_MS && error > -MATCH_MS &&
          (error < 0 ? -error : error) < (best_error < 0 ? -best_error : best_error)) begin
        best = k;
        best_error = error;
      end
    end
    if (best < 0) begin
      if (number[b] > learning_beats) begin
        missed++;
        $display("  miss: beat %0d (%s) at %.0f", number[b], kind[b], peak[b]);
      end
      continue;
    end
    used[best] = 1;
    matched++;
    scored++;
    if ((best_error < 0 ? -best_error : best_error) > worst)
      worst = best_error < 0 ? -best_error : best_error;
    if (best_error <= 1.0 && best_error >= -1.0) in_bound++;
    else $display("  R time off: beat %0d (%s) %.3f ms", number[b], kind[b], best_error);
  end
  foreach (rwave[k])
    if (!used[k]) $display("  false: R-wave at %0d matches no true beat", rwave[k]);
  $display("R-waves %0d, true beats %0d, matched %0d, %0d of %0d within 1 ms, worst %.3f ms",
           rwave.size(), peak.size(), matched, in_bound, scored, worst);
  check(peak.size() > learning_beats, $sformatf("%0d true beats timed", peak.size()));
  check(missed == 0, $sformatf("%0d true beats after the first %0d missed", missed, learning_beats
        ));
  check(matched == rwave.size(), $sformatf("%0d R-waves match no true beat", rwave.size() - matched
        ));
  check(scored > 0 && in_bound == scored, $sformatf(
        "%0d of %0d R times within 1 ms", in_bound, scored));
endtask

// beat records of the list-mode against the rules, given the R-waves the design wrote and the
// lead-offs the ADC made
longint leadoff_at[$];

task automatic check_beat_records(longint end_local);
  logic [63:0] expected[$];
  logic [63:0] actual[$];
  int history[$];
  longint previous_x;
  longint open_r;
  longint open_x;
  bit open;
  longint beat;
  int leadoff_next;
  int mismatches;
  longint marks;
  longint last_mark;
  int misplaced;
  open = 0;
  beat = 0;
  leadoff_next = 0;
  previous_x = 0;
  foreach (ring_words[k]) begin
    logic [63:0] word;
    word = ring_words[k];
    if (word[63:60] == WORD_RWAVE) begin
      longint t_r;
      longint x;
      t_r = sext48(word[47:0]);
      // lead-offs before this r-wave close the open beat
      while (leadoff_next < leadoff_at.size() && leadoff_at[leadoff_next] < t_r) begin
        if (open) expected.push_back({WORD_VERDICT, VERDICT_LEAD_OFF, 24'd0, 2'b00, 32'(beat)});
        open = 0;
        leadoff_next++;
      end
      if (open && t_r - open_r > longint'(set_missed_limit) * 65536) begin
        expected.push_back({WORD_VERDICT, VERDICT_MISSED, 24'd0, 2'b00, 32'(beat)});
        open = 0;
      end
      beat++;
      expected.push_back({WORD_RWAVE, 1'b0, 11'(beat), word[47:0]});
      if (open) begin
        longint rr;
        longint low;
        longint high;
        rr = (t_r - open_r) >>> 16;
        if (rr > 64'hFF_FFFF) rr = 64'hFF_FFFF;
        low  = longint'(set_rr_low);
        high = longint'(set_rr_high);
        if (band_mode == 1 && history.size() >= RR_ADAPT_MIN) begin
          int bin_count[RR_BINS];
          int need;
          int below;
          int median_bin;
          longint m;
          foreach (bin_count[b]) bin_count[b] = 0;
          foreach (history[h])
          bin_count[history[h]/RR_BIN_COARSE>255?255 : history[h]/RR_BIN_COARSE]++;
          need = (history.size() + 1) / 2;
          below = 0;
          median_bin = 0;
          for (int b = 0; b < RR_BINS; b++) begin
            below += bin_count[b];
            if (below >= need) begin
              median_bin = b;
              break;
            end
          end
          m = longint'(median_bin) * RR_BIN_COARSE + RR_BIN_COARSE / 2;
          low = m * (100 - band_below) / 100;
          high = m * (100 + band_above) / 100;
        end
        expected.push_back({
                           WORD_VERDICT,
                           (rr >= low && rr <= high) ? VERDICT_ACCEPTED : VERDICT_REJECTED,
                           24'(rr),
                           2'b00,
                           32'(beat - 1)
                           });
        history.push_back(int'(rr));
        if (history.size() > RR_HISTORY) void'(history.pop_front());
      end
      x = t_r + longint'(set_gate_delay) * 65536;
      if (beat > 1 && x < previous_x) x = previous_x;
      previous_x = x;
      open = 1;
      open_r = t_r;
      open_x = x;
    end
  end
  while (leadoff_next < leadoff_at.size()) begin
    if (open) expected.push_back({WORD_VERDICT, VERDICT_LEAD_OFF, 24'd0, 2'b00, 32'(beat)});
    open = 0;
    leadoff_next++;
  end
  if (open && end_local >= open_r + (longint'(set_missed_limit) + longint'(set_detect_latency)) * 65536)
    expected.push_back({WORD_VERDICT, VERDICT_MISSED, 24'd0, 2'b00, 32'(beat)});

  foreach (ring_words[k])
    if (ring_words[k][63:60] == WORD_RWAVE || ring_words[k][63:60] == WORD_VERDICT)
      actual.push_back(ring_words[k]);
  mismatches = 0;
  for (int k = 0; k < actual.size() || k < expected.size(); k++) begin
    if (k >= actual.size() || k >= expected.size() || actual[k] != expected[k]) begin
      mismatches++;
      if (mismatches <= 5)
        $display(
            "  beat record %0d: %s, expected %s",
            k,
            k < actual.size() ? word_text(
                actual[k]
            ) : "none",
            k < expected.size() ? word_text(
                expected[k]
            ) : "none"
        );
    end
  end
  $display("beat records: %0d written, %0d expected", actual.size(), expected.size());
  check(mismatches == 0, $sformatf("%0d beat records differ from the rules", mismatches));

  // time marks every 1 ms of scanner time, and each r-wave record between the marks of its start
  marks = 0;
  last_mark = -1;
  misplaced = 0;
  previous_x = 0;
  foreach (ring_words[k]) begin
    logic [63:0] word;
    word = ring_words[k];
    if (word[63:60] == WORD_TIME_MARK) begin
      if (last_mark >= 0 && sext48(word[47:0]) != last_mark + longint'(TIME_MARK_PERIOD))
        misplaced++;
      last_mark = sext48(word[47:0]);
      marks++;
    end
    if (word[63:60] == WORD_RWAVE) begin
      longint x;
      x = sext48(word[47:0]) + longint'(set_gate_delay) * 65536;
      if (x < previous_x) x = previous_x;
      previous_x = x;
      if (last_mark > x) misplaced++;
      for (int j = k + 1; j < ring_words.size(); j++) begin
        if (ring_words[j][63:60] == WORD_TIME_MARK) begin
          if (sext48(ring_words[j][47:0]) <= x) begin
            misplaced++;
            $display("  R-wave record with start %0d after mark %0d", x, sext48(ring_words[j][47:0]
                     ));
          end
          break;
        end
      end
    end
  end
  $display("time marks %0d", marks);
  check(marks > 0, "time marks written");
  check(misplaced == 0, $sformatf("%0d time marks or R-wave records out of place", misplaced));
endtask

// the last edge whose local time is before a given time
function automatic longint edge_before(longint at);
  longint low;
  longint high;
  low  = 0;
  high = edge_now();
  while (low < high) begin
    longint middle;
    middle = (low + high + 1) / 2;
    if (model.local_time(middle) < at) low = middle;
    else high = middle - 1;
  end
  return low;
endfunction

// The model takes the R-waves that the design wrote, each arriving at the latest edge that
// DETECT_LATENCY allows, and the lead-offs at the ADC's own sample times, half a clock late
// for the arrival. A lead-off record could sit on the wrong side of an item keyed within a
// clock of t_L + GATE_DELAY, which has not been seen.
longint leadoff_edge[$];

// R-waves of the trigger, at L(k + 2) with TRIGGER_LATENCY 0, which the model takes from
// its trigger input rather than from the ECG detector
bit trigger_rwave[longint];

// a run too short for R-waves has no gated coincidences
bit gates_expected = 1;

task automatic check_model();
  logic [63:0] actual[$];
  int mismatches;
  int shown;
  int prompts;
  int gated;
  longint value;
  foreach (ring_words[k]) begin
    if (ring_words[k][63:60] == WORD_RWAVE) begin
      longint t_r;
      t_r = sext48(ring_words[k][47:0]);
      model.add_design_rwave(ring_words[k][47:0]);
      if (!trigger_rwave.exists(t_r))
        model.add_ecg_rwave(edge_before(t_r + longint'(set_detect_latency) * 65536), t_r);
    end
    if (ring_words[k][63:60] == WORD_STALE || ring_words[k][63:60] == WORD_RECOVER)
      check(0, $sformatf("ring word %0d: %s", k, word_text(ring_words[k])));
  end
  foreach (leadoff_at[j]) model.add_leadoff(leadoff_edge[j], leadoff_at[j]);
  for (int s = 0; s < N_SECTORS; s++) model.stale_at_end[s] = links.stale[s];
  model.end_edge = edge_now();
  model.run();
  check(model.errors == 0, "model inputs complete");

  foreach (ring_words[k])
    if (pcp_model::compared_word(ring_words[k])) actual.push_back(ring_words[k]);
  mismatches = 0;
  shown = 0;
  for (int k = 0; k < actual.size() || k < model.expected.size(); k++) begin
    if (k >= actual.size() || k >= model.expected.size() || actual[k] != model.expected[k]) begin
      mismatches++;
      if (shown < 3) begin
        shown++;
        $display("list-mode word %0d differs from the model:", k);
        for (int j = (k > 4 ? k - 4 : 0); j <= k + 2; j++)
        $display(
            "  %s%0d: %s | model %s",
            j == k ? ">" : " ",
            j,
            j < actual.size() ? word_text(
                actual[j]
            ) : "none",
            j < model.expected.size() ? word_text(
                model.expected[j]
            ) : "none"
        );
      end
    end
  end
  prompts = 0;
  gated   = 0;
  foreach (actual[k]) begin
    if (actual[k][63:60] != WORD_PROMPT && actual[k][63:60] != WORD_DELAYED) continue;
    prompts++;
    if (actual[k][16:11] != GATE_NONE && actual[k][16:11] != GATE_OVERTIME) gated++;
  end
  $display("list-mode: %0d words, model %0d, %0d differ; %0d coincidences, %0d in a gate",
           actual.size(), model.expected.size(), mismatches, prompts, gated);
  check(mismatches == 0, $sformatf("%0d list-mode words differ from the model", mismatches));
  if (gates_expected) check(gated > 0, "coincidences tagged with a gate of an ECG beat");

  // counters of the model
  read_counter(REG_COINC_COUNT_BASE + 4 * COINC_COUNT_PROMPTS, value);
  check(value == model.prompts, $sformatf("PROMPTS %0d, model %0d", value, model.prompts));
  read_counter(REG_COINC_COUNT_BASE + 4 * COINC_COUNT_DELAYEDS, value);
  check(value == model.delayeds, $sformatf("DELAYEDS %0d, model %0d", value, model.delayeds));
  for (int c = BEAT_COUNT_NOBEAT_PROMPTS; c < MODEL_BEAT_COUNTS; c++) begin
    read_counter(REG_BEAT_COUNT_BASE + 18'(4 * c), value);
    check(value == model.beat_count[c], $sformatf(
          "beat counter %0d: %0d, model %0d", c, value, model.beat_count[c]));
  end
  read_counter(REG_BEAT_COUNT_BASE + 4 * BEAT_COUNT_LATE_RWAVE, value);
  check(value == 0, $sformatf("LATE_RWAVE %0d", value));
  read_counter(REG_BEAT_COUNT_BASE + 4 * BEAT_COUNT_RWAVE_DROPPED, value);
  check(value == 0, $sformatf("RWAVE_DROPPED %0d", value));
  for (int g = 0; g < MAX_GATES; g++) begin
    for (int c = 0; c < GATE_COUNTS; c++) begin
      read_counter(REG_GATE_COUNT_BASE + 18'(GATE_COUNT_STRIDE * g + 4 * c), value);
      check(value == model.gate_total[g][c], $sformatf(
            "gate %0d counter %0d: %0d, model %0d", g, c, value, model.gate_total[g][c]));
    end
  end
  read_counter(REG_EPOCH, value);
  check(value == model.epoch_final, $sformatf("EPOCH %0d, model %0d", value, model.epoch_final));
  $display("model: %0d beats, %0d accepted, %0d rejected, %0d missed, %0d lead-off",
           model.beat_count[BEAT_COUNT_BEATS], model.beat_count[BEAT_COUNT_ACCEPTED],
           model.beat_count[BEAT_COUNT_REJECTED], model.beat_count[BEAT_COUNT_MISSED],
           model.beat_count[MODEL_BEAT_COUNT_LEADOFF]);
endtask

// ECG counters against what the ADC and the list-mode saw
task automatic check_ecg_counters(longint missing, longint leadoffs);
  longint value;
  longint refractory;
  longint rwaves;
  int words;
  read_ecg_counter(ECG_COUNT_SAMPLES, value);
  check(value == adc.frames_read, $sformatf("SAMPLES %0d, DATA frames %0d", value, adc.frames_read
        ));
  read_ecg_counter(ECG_COUNT_MISSING, value);
  check(value == missing, $sformatf("MISSING %0d, expected %0d", value, missing));
  read_ecg_counter(ECG_COUNT_OVERRUN, value);
  check(value == 0, $sformatf("OVERRUN %0d", value));
  read_ecg_counter(ECG_COUNT_LEADOFF, value);
  check(value == leadoffs, $sformatf("LEADOFF %0d, expected %0d", value, leadoffs));
  read_ecg_counter(ECG_COUNT_RWAVES, rwaves);
  read_ecg_counter(ECG_COUNT_REFRACTORY, refractory);
  words = 0;
  foreach (ring_words[k]) if (ring_words[k][63:60] == WORD_RWAVE) words++;
  check(rwaves - refractory == words, $sformatf(
        "RWAVES %0d less REFRACTORY %0d, %0d RWAVE words", rwaves, refractory, words));
  $display("ECG counters: RWAVES %0d, REFRACTORY %0d", rwaves, refractory);
endtask

task automatic check_fit_period(real ppm);
  logic [31:0] low;
  logic [31:0] high;
  real period;
  real ideal;
  reg_read(REG_FIT_PERIOD_LO, low);
  reg_read(REG_FIT_PERIOD_HI, high);
  period = real'({high[15:0], low}) / 65536.0;
  ideal = real'(ADC_CLOCKS) / (1.0 + ppm * 1.0e-6) *
      real'(model.local_time(edge_now() + 1000) - model.local_time(edge_now())) / 1000.0;
  $display("FIT_PERIOD %.3f LSB, ADC period %.3f LSB", period, ideal);
  check(period > ideal * (1.0 - 2.0e-5) && period < ideal * (1.0 + 2.0e-5), $sformatf(
        "FIT_PERIOD %.3f, ADC period %.3f", period, ideal));
endtask

// The lead goes off while the last beat is open and stays off to the end of the run, which
// closes that beat with the lead-off verdict instead of leaving its miss open.
task automatic leadoff_after_last_beat();
  logic [31:0] data;
  longint first;
  longint verdict_key;
  first = adc.index_next;
  adc.lead_off(leadoff_time + 2000, 1);
  wait_samples(first + leadoff_time + 50);
  reg_read(REG_ECG_STATUS, data);
  check(data[ECG_STATUS_LEAD_OFF_BIT], $sformatf("LEAD_OFF set (ECG_STATUS %h)", data));
  reg_read(REG_IRQ_STATUS, data);
  check(data[IRQ_LEAD_OFF_BIT], $sformatf("LEAD_OFF interrupt status (IRQ_STATUS %h)", data));
  leadoff_at.push_back(longint'(scanner_at(adc.tick_time[first+leadoff_time-1]
                       )) + longint'(STEP_ECG >> 17));
  leadoff_edge.push_back(edge_before(leadoff_at[$]) + 1000);

  // the verdict is keyed GATE_DELAY after the lead-off, so the stream must pass that first
  verdict_key = leadoff_at[$] + longint'(set_gate_delay) * 65536;
  while (local_now() < verdict_key + 64'd4 * TIME_MARK_PERIOD) clocks(1000);
endtask

// about 50 beats from the detector over four runs, each with its own learning beats
task automatic test_beats(int seed);
  localparam int BEATS = 13;
  logic [31:0] data;
  int matched;
  longint value;
  bring_up(STEP_ECG);
  reg_read(REG_ECG_STATUS, data);
  check(data == 32'h8, $sformatf("ECG_STATUS %h after reset", data));
  reg_read(REG_SPI_DIV, data);
  check(data == SPI_DIV_RESET, $sformatf("SPI_DIV %0d after reset", data));
  // 160 beats a minute, with the miss of the last beat left open at the end unless the lead
  // goes off after it
  rr_low_ms = 280.0;
  rr_high_ms = 560.0;
  rr_nominal_ms = 375.0;
  missed_limit_ms = 1500.0;
  refractory_ms = 150.0;
  commit_r_class();
  start_singles(800);
  make_wave(
      $sformatf(
      "--beats %0d --rate 160 --hrv 0.04 --wander 0.3 --hum 0.05 --emg 8 --ectopic 0.06", BEATS),
      10 + seed);
  adc_clock(60.0 - 40.0 * seed, 0.0, 5.0);
  ecg_enable(2);
  reg_write_expect(REG_SPI_DIV, 3, 1);
  reg_read(REG_ECG_CTRL, data);
  check(data == 1, $sformatf("ECG_CTRL %0d", data));
  wait_samples(4500);
  reg_read(REG_ECG_STATUS, data);
  check(
      data[ECG_STATUS_FIT_VALID_BIT] && !data[ECG_STATUS_IDLE_BIT] && !data[ECG_STATUS_LEAD_OFF_BIT],
      $sformatf("ECG_STATUS %h while running", data));
  check_fit_period(60.0 - 40.0 * seed);
  wait_last_beat();
  reg_read(REG_ECG_STATUS, data);
  check(data[ECG_STATUS_TEMPLATE_BIT], $sformatf("template learned (ECG_STATUS %h)", data));
  if ($test$plusargs("end_leadoff")) leadoff_after_last_beat();
  ecg_disable();
  settle_links();
  host_poll();
  host_enable = 0;
  check_beat_records(local_now());
  score_rwaves(8, matched);
  check(matched >= BEATS - 2, $sformatf("%0d of %0d beats matched", matched, BEATS));
  check_ecg_counters(0, leadoff_at.size());
  check_model();
  check(adc.stops == 1 && adc.starts == 1, $sformatf(
        "START %0d and STOP %0d frames", adc.starts, adc.stops));
endtask

// the lead is off for longer than the histogram range, then recovers
task automatic test_leadoff_long();
  localparam longint LEADOFF_FIRST = 16000;
  logic [31:0] data;
  real off_ms;
  int matched;
  bring_up(STEP_ECG);
  band_mode = 1;
  rr_low_ms = 300.0;
  rr_nominal_ms = 400.0;
  missed_limit_ms = 1000.0;
  leadoff_recover = 700;
  commit_r_class();
  start_singles(2000);
  links.idle_percent = 1;
  // 256 bins of 8 ms of scanner time, in ms of ECG time, and 2 % more
  // A probe can set a shorter lead-off with +leadoff_ms, which no longer tests the range.
  off_ms = 256.0 * 8.0e-3 * 250.0e9 / ECG_LSB_PER_MS * 1.02;
  if ($value$plusargs("leadoff_ms=%f", off_ms)) $display("probe: lead-off of %.0f ms", off_ms);
  // 18 beats fill the history past RR_ADAPT_MIN before the rail at 8 s, and four follow
  // the recovery
  make_wave($sformatf(
            "--beats %0d --rr 400,390,410,405 --wander 0.2 --emg 5 --leadoff 8.0:%.3f",
            int'($floor(
                (8.0 + off_ms / 1000.0 + 1.55) / 0.40125
            )) + 1,
            off_ms / 1000.0
            ), 12);
  adc_clock(-90.0, 0.0, 5.0);
  ecg_enable(2);
  wait_samples(LEADOFF_FIRST + leadoff_time + 50);
  reg_read(REG_ECG_STATUS, data);
  check(data[ECG_STATUS_LEAD_OFF_BIT], $sformatf("LEAD_OFF set (ECG_STATUS %h)", data));
  reg_read(REG_IRQ_STATUS, data);
  check(data[IRQ_LEAD_OFF_BIT], $sformatf("LEAD_OFF interrupt status (IRQ_STATUS %h)", data));
  leadoff_at.push_back(longint'(scanner_at(adc.tick_time[LEADOFF_FIRST+leadoff_time-1]
                       )) + longint'(STEP_ECG >> 17));
  leadoff_edge.push_back(edge_before(leadoff_at[0]) + 1000);
  wait_samples(LEADOFF_FIRST + longint'(off_ms * 2.0) + leadoff_recover + 50);
  reg_read(REG_ECG_STATUS, data);
  check(!data[ECG_STATUS_LEAD_OFF_BIT], $sformatf("lead recovered (ECG_STATUS %h)", data));
  // four beats after the recovery
  wait_last_beat();
  ecg_disable();
  settle_links();
  host_poll();
  host_enable = 0;
  check_beat_records(local_now());
  score_rwaves(8, matched);
  check_ecg_counters(0, 1);
  check_model();
endtask

// pacing spikes and tall T-waves inside the refractory period
task automatic test_refractory();
  int spike_beats[4] = '{4, 7, 9, 11};
  string spikes;
  int matched;
  bring_up(STEP_ECG);
  refractory_ms   = 380.0;
  missed_limit_ms = 1000.0;
  commit_r_class();
  start_singles(800);
  // A fixed 480 ms rhythm puts beat k near 0.6 + 0.48 (k - 1) s. Spikes follow beats 4 and 7
  // of the learning and 9 and 11 of the correlation by 150 ms.
  spikes = "";
  foreach (spike_beats[i])
    spikes = {
      spikes,
      $sformatf(
          " --spike-at %.3f:%.1f", 0.6 + 0.48 * (spike_beats[i] - 1) + 0.15, 0.5 + (i % 4) * 0.5
      )
    };
  make_wave({"--beats 12 --rr 480 --tall-t 1.3 --t-delay 0.26 --emg 5", spikes}, 13);
  adc_clock(20.0, 0.0, 5.0);
  ecg_enable(2);
  wait_file_end();
  ecg_disable();
  drain_ring();
  check_beat_records(local_now());
  score_rwaves(8, matched);
  check(matched >= 11, $sformatf("%0d of 12 beats matched", matched));
  check_ecg_counters(0, 0);
  check_model();
endtask

// SPI frames, data-ready timing, missing samples, overrun, lead-off, reset in a frame
task automatic test_frontend();
  logic [31:0] data;
  logic [31:0] high;
  longint value;
  longint first_edge;
  longint sure;
  longint edge_cases;
  bring_up(TIME_STEP_RESET);
  reg_read(REG_ECG_STATUS, data);
  check(data == 32'h8, $sformatf("ECG_STATUS %h after reset", data));
  reg_write_expect(REG_SPI_DIV, 0, 1);
  reg_write_expect(REG_SPI_DIV, 256, 1);
  reg_read(REG_SPI_DIV, data);
  check(data == SPI_DIV_RESET, $sformatf("SPI_DIV %0d after refused writes", data));
  leadoff_time = 20;
  leadoff_recover = 40;
  commit_r_class();
  for (int k = 0; k < 4000; k++) adc.push_sample(24'($urandom_range(20000)) - 24'd10000);
  adc_clock(200.0, 0.0, 10.0);

  // first sample: its own arrival time
  arrival_edge.delete();
  arrival_index.delete();
  ecg_enable(1);
  reg_read(REG_SPI_DIV, data);
  check(data == 1, $sformatf("SPI_DIV %0d", data));
  first_edge = -1;
  for (int polls = 0; polls < 4000 && first_edge < 0; polls++) begin
    reg_read(REG_FIT_TIME_LO, data);
    reg_read(REG_FIT_TIME_HI, high);
    if (arrival_edge.size() > 0) begin
      logic [31:0] index;
      reg_read(REG_FIT_INDEX, index);
      if (index == 0 && adc.index_next <= 2 && {high[15:0], data} != 0) begin
        first_edge = arrival_edge[0];
        check({high[15:0], data} == 48'(model.local_time(first_edge)), $sformatf(
              "sample 0 fitted time %0d, arrival L(%0d) = %0d",
              {
                high[15:0], data
              },
              first_edge,
              model.local_time(
                  first_edge
              )
              ));
      end else if (index > 0) begin
        break;
      end
    end
  end
  check(first_edge >= 0, "fitted time of sample 0 read");
  check(adc.starts == 1, $sformatf("%0d START frames", adc.starts));

  // missing samples: three alone and a gap of five
  adc.skip(400);
  adc.skip(777);
  adc.skip(1200);
  for (int k = 0; k < 5; k++) adc.skip(1500 + k);
  wait_samples(1700);
  read_ecg_counter(ECG_COUNT_MISSING, value);
  check(value == 8, $sformatf("MISSING %0d, 8 samples held back", value));

  // lead-off entry and exit at both rails
  adc.lead_off(60, 1);
  wait_samples(adc.index_next + 2 + leadoff_time + 2);
  reg_read(REG_ECG_STATUS, data);
  check(data[ECG_STATUS_LEAD_OFF_BIT], $sformatf("LEAD_OFF at the high rail (%h)", data));
  wait_samples(adc.index_next + 60 + leadoff_recover);
  reg_read(REG_ECG_STATUS, data);
  check(!data[ECG_STATUS_LEAD_OFF_BIT], $sformatf("lead back from the high rail (%h)", data));
  adc.lead_off(leadoff_time - 1, 0);
  wait_samples(adc.index_next + leadoff_time + 5);
  reg_read(REG_ECG_STATUS, data);
  check(!data[ECG_STATUS_LEAD_OFF_BIT], $sformatf("one sample short of LEADOFF_TIME (%h)", data));
  adc.lead_off(80, 0);
  wait_samples(adc.index_next + leadoff_time + 5);
  reg_read(REG_ECG_STATUS, data);
  check(data[ECG_STATUS_LEAD_OFF_BIT], $sformatf("LEAD_OFF at the low rail (%h)", data));
  wait_samples(adc.index_next + 80 + leadoff_recover);
  read_ecg_counter(ECG_COUNT_LEADOFF, value);
  check(value == 2, $sformatf("LEADOFF %0d, 2 entries", value));
  ecg_disable();
  check(adc.stops == 1, $sformatf("%0d STOP frames", adc.stops));
  read_ecg_counter(ECG_COUNT_SAMPLES, value);
  check(value == adc.frames_read, $sformatf("SAMPLES %0d, DATA frames %0d", value, adc.frames_read
        ));
  read_ecg_counter(ECG_COUNT_OVERRUN, value);
  check(value == 0, $sformatf("OVERRUN %0d at SPI_DIV 1", value));

  // overrun: a DATA frame longer than the sample period
  sure = overrun_sure;
  edge_cases = overrun_edge;
  for (int k = 0; k < 400; k++) adc.push_sample(24'($urandom_range(20000)) - 24'd10000);
  ecg_enable(4);
  wait_samples(300);
  ecg_disable();
  sure = overrun_sure - sure;
  edge_cases = overrun_edge - edge_cases;
  read_ecg_counter(ECG_COUNT_OVERRUN, value);
  $display("overruns: counter %0d, %0d on the pins and %0d next to a frame edge", value, sure,
           edge_cases);
  check(sure > 50 && value >= sure && value <= sure + edge_cases, $sformatf(
        "OVERRUN %0d for %0d (+%0d) data-ready edges inside DATA frames", value, sure, edge_cases));
  read_ecg_counter(ECG_COUNT_SAMPLES, value);
  check(value == adc.frames_read, $sformatf("SAMPLES %0d, DATA frames %0d", value, adc.frames_read
        ));

  // reset inside a DATA frame, then an access in the first cycle after reset
  host_enable = 0;
  while (apb.busy) clocks(1);
  ecg_enable(8);
  wait_samples(20);
  wait (ecg_cs_n === 1'b0);
  clocks(40);
  @(posedge clk);
  test_rst_n <= 1'b0;
  clocks(6);
  test_rst_n <= 1'b1;
  begin
    bit err;
    apb.read(REG_ECG_STATUS, data, err);
    check(!err && data == 32'h8, $sformatf(
          "ECG_STATUS %h (PSLVERR %0d) read at edge %0d", data, err, apb.last_edge));
    check(apb.last_edge == 1, $sformatf("first access completed at edge %0d", apb.last_edge));
  end
  reg_read(REG_ECG_CTRL, data);
  check(data == 0, $sformatf("ECG_CTRL %0d after reset", data));
  reg_read(REG_SPI_DIV, data);
  check(data == SPI_DIV_RESET, $sformatf("SPI_DIV %0d after reset", data));
  for (int c = 0; c < ECG_COUNTS; c++) begin
    read_ecg_counter(c, value);
    check(value == 0, $sformatf("ECG counter %0d is %0d after reset", c, value));
  end
  begin
    int frames;
    frames = adc.frames_read;
    clocks(ADC_CLOCKS * 20);
    check(adc.frames_read == frames, "no DATA frame while ENABLE is clear after reset");
  end
  // the path runs again after reset
  for (int k = 0; k < 400; k++) adc.push_sample(24'(k * 10));
  ecg_enable(1);
  wait_samples(100);
  read_ecg_counter(ECG_COUNT_SAMPLES, value);
  check(value >= 90 && value <= 100, $sformatf("SAMPLES %0d after the restart", value));
  ecg_disable();
endtask

// the clock fit against NumPy's least squares over 8,000 samples, the window sliding past
// 4,096 for 2,400 of them
task automatic test_clockfit();
  int arrivals_fd;
  int fitted_fd;
  int rc;
  longint seen[int][longint];
  int run;
  longint last_index;
  logic [47:0] stale_time;
  logic [31:0] stale_index;
  string command;
  bring_up(TIME_STEP_RESET);
  host_enable = 0;
  adc_clock(-180.0, 0.8, 15.0);
  adc.hold_value = 24'sd1000;
  arrivals_fd = $fopen({outdir, "/arrivals.txt"}, "w");
  fitted_fd = $fopen({outdir, "/fitted.txt"}, "w");
  for (run = 0; run < 2; run++) begin
    longint target;
    target = run == 0 ? 6500 : 1500;
    arrival_edge.delete();
    arrival_index.delete();
    if (run == 0) begin
      adc.skip(1000);
      for (int k = 0; k < 30; k++) adc.skip(3000 + k);
      adc.skip(5200);
    end
    // the registers hold the last run's sample until the first sample leaves
    begin
      logic [31:0] low;
      logic [31:0] high;
      logic [31:0] index;
      reg_read(REG_FIT_TIME_LO, low);
      reg_read(REG_FIT_TIME_HI, high);
      reg_read(REG_FIT_INDEX, index);
      stale_time  = {high[15:0], low};
      stale_index = index;
    end
    ecg_enable(1);
    last_index = -1;
    while (adc.index_next < target) begin
      logic [31:0] time_low;
      logic [31:0] time_high;
      logic [31:0] index;
      logic [31:0] period_low;
      logic [31:0] period_high;
      reg_read(REG_FIT_TIME_LO, time_low);
      reg_read(REG_FIT_TIME_HI, time_high);
      reg_read(REG_FIT_INDEX, index);
      reg_read(REG_FIT_PERIOD_LO, period_low);
      reg_read(REG_FIT_PERIOD_HI, period_high);
      // an enable may clear the registers, and no sample has the time zero
      if (arrival_edge.size() > 0 && longint'(index) != last_index &&
          {time_high[15:0], time_low} != '0 &&
          !({time_high[15:0], time_low} == stale_time && index == stale_index)) begin
        $fdisplay(fitted_fd, "%0d %0d %0d %0d", run, index, {time_high[15:0], time_low}, {
                  period_high[15:0], period_low});
        seen[run][longint'(index)] = 1;
        last_index = longint'(index);
      end
    end
    ecg_disable();
    foreach (arrival_edge[k])
    $fdisplay(arrivals_fd, "%0d %0d %0d", run, arrival_index[k], model.local_time(arrival_edge[k]));
    check(seen[run].size() >= target - 10, $sformatf(
          "run %0d: fitted values of %0d samples read, %0d made", run, seen[run].size(), target));
  end
  $fclose(arrivals_fd);
  $fclose(fitted_fd);
  command = $sformatf(
      "python3 dv/ecg/clockfit_ref.py --arrivals %s/arrivals.txt --fitted %s/fitted.txt --min-samples 7900",
      outdir,
      outdir
  );
  $display("%s", command);
  $fflush();
  rc = $system(command);
  check(rc == 0, $sformatf("clock fit within the bound of a least-squares fit (exit %0d)", rc));
endtask

// trigger pulse, first sampled high at the returned edge
task automatic trigger_pulse();
  longint trigger_edge;
  @(posedge clk);
  rtrig <= 1'b1;
  trigger_edge = edge_now() + 1;
  model.add_rtrig(trigger_edge);
  trigger_rwave[model.local_time(trigger_edge+2)] = 1;
  clocks(8);
  rtrig <= 1'b0;
  clocks(8);
endtask

task automatic random_tm_commit(ref int requested);
  reg_write(REG_WINDOW, $urandom_range(WINDOW_MAX, WINDOW_MIN));
  reg_write(REG_DELAY, $urandom_range(DELAY_MAX, DELAY_MIN));
  reg_write(REG_POLICY, $urandom_range(2));
  reg_write(REG_ENERGY_WINDOW, {
            4'd0, 12'($urandom_range(4095, 2400)), 4'd0, 12'($urandom_range(900))});
  reg_write(REG_STALE_TIMEOUT, $urandom_range(65536, 20000));
  reg_write(REG_COMMIT, 32'h1);
  requested++;
endtask

// The source, gate count and band change with every request. TRIGGER_LATENCY stays 0 and
// DETECT_LATENCY stays 160 ms, because the model times the ECG R-waves by that latency.
task automatic random_r_commit(bit source, ref int requested);
  reg_write(REG_BEAT_SOURCE, source);
  reg_write(REG_GATE_COUNT, $urandom_range(MAX_GATES, 1));
  reg_write(REG_GATE_DELAY, 32'(coarse_of_ms(170.0 + real'($urandom_range(80)))));
  reg_write(REG_BAND_MODE, $urandom_range(1));
  reg_write(REG_BAND_PERCENT, {16'd0, 8'($urandom_range(60)), 8'($urandom_range(60, 10))});
  reg_write(REG_COMMIT, 32'h2);
  requested++;
endtask

// Beat-source switches between the trigger and the ECG detector under commits of both
// classes. A trigger pulse follows each true R peak by 5 ms, or leads it by 5 ms, and
// R-wave class requests are made 180 to 210 ms after a peak, after the ECG R-wave has
// reached the classifier and well before the next one, so that no request races an R-wave
// of either source. With the trigger behind, the ECG R-wave after a switch to the detector
// is timed before the trigger R-wave that applied the switch.
task automatic test_reconfig_ecg(bit trigger_leads);
  localparam int BEATS = 26;
  localparam int LEARNING = 9;
  int peak_index[$];
  int fd;
  string line;
  int tm_requested;
  int r_requested;
  int source_switches;
  int tm_applied;
  int r_applied;
  int trigger_words;
  int ecg_words;
  bit source;
  longint value;
  bring_up(STEP_ECG);
  rr_low_ms = 280.0;
  rr_high_ms = 560.0;
  rr_nominal_ms = 375.0;
  missed_limit_ms = 1500.0;
  refractory_ms = 150.0;
  commit_r_class();
  reg_write(REG_BEAT_SOURCE, 0);
  reg_write(REG_TRIGGER_LATENCY, 0);
  reg_write(REG_COMMIT, 32'h2);
  tm_requested = 0;
  r_requested = 2;
  source_switches = 0;
  source = 0;
  start_singles(300);
  make_wave($sformatf("--beats %0d --rate 160 --hrv 0.04 --wander 0.3 --hum 0.05 --emg 8", BEATS),
            31);
  fd = $fopen({outdir, "/wave.truth"}, "r");
  check(fd != 0, "truth file opened");
  while (fd != 0 && !$feof(
      fd
  )) begin
    int beat;
    real index;
    string what;
    if ($fgets(line, fd) == 0) break;
    if ($sscanf(line, "R %d %f %s", beat, index, what) == 3) peak_index.push_back(int'(index));
  end
  if (fd != 0) $fclose(fd);
  check(peak_index.size() == BEATS, $sformatf("%0d true beats in the wave", peak_index.size()));
  adc_clock(30.0, 0.0, 5.0);
  ecg_enable(2);

  foreach (peak_index[i]) begin
    logic [31:0] status;
    wait_samples(longint'(peak_index[i]) + (trigger_leads ? -10 : 10));
    trigger_pulse();
    wait_samples(longint'(peak_index[i]) + 360 + $urandom_range(60));
    if (i + 1 < peak_index.size())
      check(adc.index_next + 60 < peak_index[i+1], "request well before the next peak");
    reg_read(REG_COMMIT_STATUS, status);
    // the detector has learned its template after the first LEARNING beats
    if (!status[1] && i + 2 < peak_index.size()) begin
      bit next_source;
      next_source = source;
      if (i >= LEARNING && $urandom_range(1)) next_source = !source;
      if (next_source != source) source_switches++;
      source = next_source;
      random_r_commit(source, r_requested);
    end
    if (!status[0] && $urandom_range(1)) random_tm_commit(tm_requested);
  end
  wait_last_beat();
  ecg_disable();
  drain_ring();
  check_model();

  tm_applied = 0;
  r_applied = 0;
  trigger_words = 0;
  ecg_words = 0;
  foreach (ring_words[k]) begin
    if (ring_words[k][63:60] == WORD_EPOCH && ring_words[k][59:58] == EPOCH_CLASS_TIME_MARK)
      tm_applied++;
    if (ring_words[k][63:60] == WORD_EPOCH && ring_words[k][59:58] != EPOCH_CLASS_TIME_MARK)
      r_applied++;
    if (ring_words[k][63:60] == WORD_RWAVE) begin
      if (trigger_rwave.exists(sext48(ring_words[k][47:0]))) trigger_words++;
      else ecg_words++;
    end
  end
  $display("commits applied: %0d time-mark class, %0d R-wave class with %0d beat-source switches",
           tm_applied, r_applied, source_switches);
  $display("R-waves written: %0d from the trigger, %0d from the ECG detector", trigger_words,
           ecg_words);
  check(
      tm_applied == tm_requested && r_applied == r_requested && model.r_commits_applied ==
        r_requested,
      $sformatf("requested %0d and %0d commits", tm_requested, r_requested));
  check(source_switches >= 4 && trigger_words >= 5 && ecg_words >= 5, "both sources gave beats");
  $display("%0d verdicts of the adaptive band", model.adaptive_verdicts);
endtask

// fitted value of the latest sample, logged once per index with the edge that latched it
longint fit_last_index = -1;
longint fit_latch_edge[$];
longint fit_latch_before[$];
longint fit_latch_previous = -1;

task automatic poll_fit(int fitted_fd);
  logic [31:0] time_low;
  logic [31:0] time_high;
  logic [31:0] index;
  logic [31:0] period_low;
  logic [31:0] period_high;
  longint latched;
  reg_read(REG_FIT_TIME_LO, time_low);
  latched = apb.last_edge;
  reg_read(REG_FIT_TIME_HI, time_high);
  reg_read(REG_FIT_INDEX, index);
  if ({time_high[15:0], time_low} != '0 && longint'(index) != fit_last_index) begin
    reg_read(REG_FIT_PERIOD_LO, period_low);
    reg_read(REG_FIT_PERIOD_HI, period_high);
    $fdisplay(fitted_fd, "0 %0d %0d %0d", index, {time_high[15:0], time_low}, {
              period_high[15:0], period_low});
    if (longint'(index) != fit_last_index + 1)
      $display("  FIT_INDEX %0d read after %0d", index, fit_last_index);
    fit_last_index = longint'(index);
    fit_latch_edge.push_back(latched);
    fit_latch_before.push_back(fit_latch_previous);
  end
  fit_latch_previous = latched;
endtask

// Data-ready falls every 174 clocks, at which a sample leaves the clock fit within a few clocks
// of each data-ready edge, then with up to 6 clocks of jitter, which moves the fit's lines
// across the edges without bending the fit. It rises two clocks after the first falling SCLK
// edge. Every DATA frame must start by the frame start rule, and every sample must still
// reach the fit registers.
task automatic test_frame_start();
  localparam logic [31:0] STEP = 32'h7A12_0000;
  localparam int PERIOD_CLOCKS = 174;
  localparam int FIXED_SAMPLES = 190;
  localparam int SAMPLES = 320;
  localparam int JITTER_CLOCKS = 6;
  localparam int DIVIDER = 3;
  localparam int NEAR = 8;
  int arrivals_fd;
  int fitted_fd;
  int rc;
  int order_errors;
  int near_change;
  logic [31:0] status;
  string command;
  bring_up(STEP);
  links.idle_percent = 2;
  traffic.pair_gap = 600 * longint'(STEP >> 16);
  traffic.start(local_now());
  gates_expected = 0;

  adc.period_ns = CLOCK_NS * PERIOD_CLOCKS;
  adc.jitter_ns = 0.0;
  adc.drdy_release_clocks = 2;
  for (int k = 0; k < SAMPLES + 40; k++)
    adc.push_sample(24'($urandom_range(200000)) - 24'd100000);
  arrivals_fd = $fopen({outdir, "/arrivals.txt"}, "w");
  fitted_fd = $fopen({outdir, "/fitted.txt"}, "w");
  arrival_edge.delete();
  arrival_index.delete();
  start_check = 1;
  ecg_enable(DIVIDER);
  while (adc.index_next < FIXED_SAMPLES) poll_fit(fitted_fd);
  adc.jitter_ns = CLOCK_NS * JITTER_CLOCKS;
  while (adc.index_next < SAMPLES) poll_fit(fitted_fd);

  // the last samples leave the clock fit while STOP is sent
  reg_write(REG_ECG_CTRL, 0);
  for (int polls = 0; polls < 1000; polls++) begin
    poll_fit(fitted_fd);
    reg_read(REG_ECG_STATUS, status);
    if (status[ECG_STATUS_IDLE_BIT] && fit_last_index + 1 >= adc.frames_read) break;
  end
  check(status[ECG_STATUS_IDLE_BIT] == 1'b1, "ECG path idle after ENABLE cleared");
  foreach (arrival_edge[k])
    $fdisplay(arrivals_fd, "0 %0d %0d", arrival_index[k], model.local_time(arrival_edge[k]));
  $fclose(arrivals_fd);
  $fclose(fitted_fd);

  // frame starts
  near_change = 0;
  foreach (start_arrival[f]) begin
    foreach (fit_latch_edge[j]) begin
      if (fit_latch_before[j] >= 0 && fit_latch_before[j] < start_arrival[f] + NEAR &&
          fit_latch_edge[j] > start_arrival[f] - NEAR) begin
        near_change++;
        break;
      end
    end
  end
  $display("DATA frames %0d, %0d of their arrivals within %0d clocks of a FIT_INDEX change",
           start_frames, near_change, NEAR);
  foreach (start_delay_count[d])
    $display("  CS_N fell at e + %0d: %0d frames", d, start_delay_count[d]);
  check(start_frames == adc.frames_read && start_frames >= SAMPLES - 4, $sformatf(
        "%0d DATA frames timed, %0d read by the ADC", start_frames, adc.frames_read));
  check(start_wrong == 0, $sformatf(
        "%0d of %0d DATA frames start away from the frame start rule", start_wrong, start_frames));
  check(start_orphans == 0 && start_overruns == 0, $sformatf(
        "%0d DATA frames without an arrival, %0d arrivals inside a frame", start_orphans,
        start_overruns));

  // every sample read once, in order, and its fitted value against least squares
  order_errors = 0;
  foreach (adc.read_index[k]) if (adc.read_index[k] != k) order_errors++;
  check(order_errors == 0, $sformatf("%0d DATA frames read a sample out of order", order_errors));
  check(fit_last_index + 1 == adc.frames_read, $sformatf(
        "last FIT_INDEX %0d, %0d samples read", fit_last_index, adc.frames_read));
  command = $sformatf(
      "python3 dv/ecg/clockfit_ref.py --arrivals %s/arrivals.txt --fitted %s/fitted.txt --min-samples %0d",
      outdir, outdir, adc.frames_read);
  $display("%s", command);
  $fflush();
  rc = $system(command);
  check(rc == 0, $sformatf("clock fit within the bound of a least-squares fit (exit %0d)", rc));

  settle_links();
  host_poll();
  host_enable = 0;
  check_ecg_counters(0, 0);
  check_model();
  check(adc.stops == 1 && adc.starts == 1, $sformatf(
        "START %0d and STOP %0d frames", adc.starts, adc.stops));
endtask

task automatic run_test(string name);
  case (name)
    "top_ecg_beats_1": test_beats(1);
    "top_ecg_beats_2": test_beats(2);
    "top_ecg_beats_3": test_beats(3);
    "top_ecg_beats_4": test_beats(4);
    "top_ecg_leadoff_long": test_leadoff_long();
    "top_ecg_refractory": test_refractory();
    "top_ecg_frontend": test_frontend();
    "top_ecg_clockfit": test_clockfit();
    "top_ecg_frame_start": test_frame_start();
    "top_ecg_reconfig": test_reconfig_ecg(0);
    "top_ecg_reconfig_lead": test_reconfig_ecg(1);
    default: check(0, $sformatf("no test %s", name));
  endcase
endtask
