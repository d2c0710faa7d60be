module tb_model_selftest;

  import pcp_pkg::*;
  import pcp_reg_pkg::*;
  import pcp_model_pkg::*;

  int failures = 0;
  int checks = 0;

  function automatic logic [127:0] single(int crystal, int energy, longint stamp);
    return {2'd0, 46'd0, 16'(crystal), 4'd0, 12'(energy), stamp[47:0]};
  endfunction

  function automatic logic [127:0] idle(longint watermark);
    return {2'd1, 78'd0, watermark[47:0]};
  endfunction

  function automatic logic [63:0] coincidence(int kind, int a, int b, int tof, int gate, int beat);
    return {4'(kind), 15'(a), 15'(b), 13'(tof), 6'(gate), 11'(beat)};
  endfunction

  function automatic logic [63:0] mark(longint stamp, bit flag);
    return {WORD_TIME_MARK, 11'd0, flag, stamp[47:0]};
  endfunction

  task automatic expect_words(string name, pcp_model model, logic [63:0] words[$]);
    checks++;
    if (model.expected.size() != words.size()) begin
      failures++;
      $display("%s: %0d words, expected %0d", name, model.expected.size(), words.size());
    end
    foreach (words[i]) begin
      if (i < model.expected.size() && model.expected[i] !== words[i]) begin
        failures++;
        $display("%s: word %0d is %s, expected %s", name, i, word_text(model.expected[i]),
                 word_text(words[i]));
      end
    end
    foreach (model.expected[i]) $display("  %s %0d: %s", name, i, word_text(model.expected[i]));
  endtask

  function automatic logic [63:0] rwave(int beat, longint stamp);
    return {WORD_RWAVE, 1'b0, 11'(beat), stamp[47:0]};
  endfunction

  function automatic logic [63:0] verdict(logic [1:0] kind, int rr, int beat);
    return {WORD_VERDICT, kind, 24'(rr), 2'b00, 32'(beat)};
  endfunction

  function automatic logic [63:0] rclass_epoch(int epoch);
    return {WORD_EPOCH, EPOCH_CLASS_RWAVE, 26'd0, 32'(epoch)};
  endfunction

  // the beat records and epoch markers of the expected words
  task automatic expect_beat_words(string name, pcp_model model, logic [63:0] words[$]);
    logic [63:0] beat_words[$];
    foreach (model.expected[i])
      if (model.expected[i][63:60] inside {WORD_RWAVE, WORD_VERDICT, WORD_EPOCH})
        beat_words.push_back(model.expected[i]);
    checks++;
    if (beat_words.size() != words.size()) begin
      failures++;
      $display("%s: %0d beat words, expected %0d", name, beat_words.size(), words.size());
    end
    foreach (words[i]) begin
      if (i < beat_words.size() && beat_words[i] !== words[i]) begin
        failures++;
        $display("%s: beat word %0d is %s, expected %s", name, i, word_text(beat_words[i]),
                 word_text(words[i]));
      end
    end
  endtask

  // marks, beat records and epoch markers of the expected words, in order
  task automatic expect_mark_words(string name, pcp_model model, logic [63:0] words[$]);
    logic [63:0] kept[$];
    foreach (model.expected[i])
      if (model.expected[i][63:60] inside {WORD_TIME_MARK, WORD_RWAVE, WORD_VERDICT, WORD_EPOCH})
        kept.push_back(model.expected[i]);
    checks++;
    if (kept.size() != words.size()) begin
      failures++;
      $display("%s: %0d words, expected %0d", name, kept.size(), words.size());
    end
    foreach (words[i]) begin
      if (i < kept.size() && kept[i] !== words[i]) begin
        failures++;
        $display("%s: word %0d is %s, expected %s", name, i, word_text(kept[i]),
                 word_text(words[i]));
      end
    end
  endtask

  function automatic longint first_edge_at(pcp_model model, longint local_time);
    longint edge_n;
    edge_n = 0;
    while (model.local_time(edge_n) < local_time) edge_n++;
    return edge_n;
  endfunction

  task automatic expect_value(string name, longint actual, longint expected);
    checks++;
    if (actual != expected) begin
      failures++;
      $display("%s: %0d, expected %0d", name, actual, expected);
    end
  endtask

  task automatic idles(pcp_model model, int sectors, longint edge_n, longint watermark);
    for (int s = 0; s < sectors; s++) model.add_beat(s, edge_n, idle(watermark));
  endtask

  // delay-line credits
  // 64 openers 990 LSBs apart with W = 250 and D = 64000, so the first window stops at
  // base + 64250 and the second starts at base + 64990
  function automatic void credit_openers(ref longint stamps[$], input longint base);
    stamps.delete();
    for (int k = 0; k < 64; k++) stamps.push_back(base + 990 * k);
  endfunction

  // the top-level model, singles on four sectors in turn, settings committed at the first mark
  task automatic credit_top(string name, longint stamps[$], longint watermark, int window_full,
                            int delay_full, int prompts, int delayeds, int delayed_opener,
                            int delayed_live);
    pcp_model model;
    int found;
    model = new(4, 512);
    model.add_apb_write(1, REG_WINDOW, 250, 0);
    model.add_apb_write(2, REG_DELAY, 64000, 0);
    model.add_apb_write(3, REG_POLICY, POLICY_ALL, 0);
    model.add_apb_write(4, REG_ENERGY_WINDOW, 32'h0FFF_0000, 0);
    for (int row = 0; row < 4; row++)
      model.add_apb_write(5 + row, REG_FOV_MASK_BASE + 18'(4 * row), 32'h0000_FFFF, 0);
    model.add_apb_write(10, REG_COMMIT, 1, 0);
    foreach (stamps[i]) model.add_beat(i % 4, 20 + i, single(i % 500, 1000, stamps[i]));
    idles(model, 4, 200, watermark);
    model.end_edge = 400;
    model.run();
    expect_value({name, ": singles"}, model.merged.size(), stamps.size());
    expect_value({name, ": WINDOW_FULL"}, model.window_full, window_full);
    expect_value({name, ": DELAY_FULL"}, model.delay_full, delay_full);
    expect_value({name, ": prompts"}, model.prompts, prompts);
    expect_value({name, ": delayeds"}, model.delayeds, delayeds);
    found = 0;
    foreach (model.stream[i]) begin
      if (model.stream[i].kind == ITEM_D && model.stream[i].anchor == delayed_live) begin
        found++;
        expect_value({name, ": opener of the last delayed"}, model.stream[i].opener,
                     delayed_opener);
      end
    end
    expect_value({name, ": delayeds of the last single"}, found, 1);
  endtask

  // the unit model on the same singles, with a time mark before single mark_before
  task automatic credit_unit(string name, longint stamps[$], int mark_before, int window_full,
                             int delay_full, int prompts, int delayeds, int refused[$], int taken);
    pcp_coinc_model_pkg::coinc_model model;
    item_t it;
    model = new();
    model.settings[0] = '0;
    model.settings[0].window = WINDOW_W'(250);
    model.settings[0].delay = DELAY_W'(64000);
    model.settings[0].policy = POLICY_ALL;
    for (int row = 0; row < MAX_SECTORS; row++)
      for (int column = row; column < MAX_SECTORS; column++)
        model.settings[0].fov_mask[row][column] = 1'b1;
    model.settings[1] = model.settings[0];
    model.old_tag = 0;
    model.has_commit = 0;
    foreach (stamps[i]) begin
      if (i == mark_before) begin
        longint mark_time;
        mark_time = stamps[i] - stamps[i] % MARK_PERIOD;
        it = '0;
        it.kind = ITEM_TIME_MARK;
        it.stamp = mark_time[47:0];
        model.stream.push_back(it);
      end
      it = '0;
      it.kind = ITEM_SINGLE;
      it.stamp = stamps[i][47:0];
      it.sector = sector_t'(i % 4);
      it.crystal_a = crystal_t'((i % 4) * 2048 + i % 500);
      it.energy = energy_t'(1000);
      model.stream.push_back(it);
    end
    model.run();
    expect_value({name, ": unit WINDOW_FULL"}, model.window_full_total, window_full);
    expect_value({name, ": unit DELAY_FULL"}, model.delay_full_total, delay_full);
    expect_value({name, ": unit prompts"}, model.n_prompts[0], prompts);
    expect_value({name, ": unit delayeds"}, model.n_delayeds[0], delayeds);
    foreach (refused[i])
      expect_value($sformatf("%s: unit single %0d refused", name, refused[i]),
                   model.delay_full_at[refused[i]], 1);
    expect_value($sformatf("%s: unit single %0d opens", name, taken), model.opened[taken], 1);
  endtask


  // full windows around a commit at T = 500,000,000: singles before T are in epoch 1
  // (W = 2000, D = 16000), the rest in epoch 2 (W = 250, D = 8000), policy ALL
  localparam longint NARROW_T = 500_000_000;

  task automatic narrow_top(string name, longint offsets[$], int window_full, int delay_full,
                            int prompts, int delayeds, int old_prompts, int old_delayeds);
    pcp_model model;
    longint request;
    int found_prompts;
    int found_delayeds;
    model = new(4, 512);
    model.add_apb_write(1, REG_WINDOW, 2000, 0);
    model.add_apb_write(2, REG_DELAY, 16000, 0);
    model.add_apb_write(3, REG_POLICY, POLICY_ALL, 0);
    model.add_apb_write(4, REG_ENERGY_WINDOW, 32'h0FFF_0000, 0);
    for (int row = 0; row < 4; row++)
      model.add_apb_write(5 + row, REG_FOV_MASK_BASE + 18'(4 * row), 32'h0000_FFFF, 0);
    model.add_apb_write(10, REG_COMMIT, 1, 0);
    request = first_edge_at(model, 300_000_000);
    model.add_apb_write(request, REG_WINDOW, 250, 0);
    model.add_apb_write(request + 1, REG_DELAY, 8000, 0);
    model.add_apb_write(request + 2, REG_COMMIT, 1, 0);
    foreach (offsets[i])
      model.add_beat(i % 4, request + 10 + i, single(i, 1000, NARROW_T + offsets[i]));
    idles(model, 4, request + 200, 600_000_000);
    model.end_edge = request + 400;
    model.run();
    expect_value({name, ": mark of the second commit"}, model.tm_time[1], NARROW_T);
    expect_value({name, ": singles"}, model.merged.size(), offsets.size());
    expect_value({name, ": WINDOW_FULL"}, model.window_full, window_full);
    expect_value({name, ": DELAY_FULL"}, model.delay_full, delay_full);
    expect_value({name, ": prompts"}, model.prompts, prompts);
    expect_value({name, ": delayeds"}, model.delayeds, delayeds);
    found_prompts  = 0;
    found_delayeds = 0;
    foreach (model.stream[i]) begin
      if (model.stream[i].kind == ITEM_P && model.stream[i].epoch == 1) found_prompts++;
      if (model.stream[i].kind == ITEM_D && model.stream[i].epoch == 1) found_delayeds++;
    end
    expect_value({name, ": prompts of epoch 1"}, found_prompts, old_prompts);
    expect_value({name, ": delayeds of epoch 1"}, found_delayeds, old_delayeds);
  endtask

  // the unit model on the same singles, tag 0 before T, with the flagged mark at T
  task automatic narrow_unit(string name, longint offsets[$], int window_full, int delay_full,
                             int prompts, int delayeds, int old_prompts, int old_delayeds,
                             int window_full_at[$], int delay_full_at[$], int dropped[$]);
    pcp_coinc_model_pkg::coinc_model model;
    item_t it;
    bit marked;
    int at[];
    model = new();
    model.settings[0] = '0;
    model.settings[0].window = WINDOW_W'(2000);
    model.settings[0].delay = DELAY_W'(16000);
    model.settings[0].policy = POLICY_ALL;
    for (int row = 0; row < MAX_SECTORS; row++)
      for (int column = row; column < MAX_SECTORS; column++)
        model.settings[0].fov_mask[row][column] = 1'b1;
    model.settings[1] = model.settings[0];
    model.settings[1].window = WINDOW_W'(250);
    model.settings[1].delay = DELAY_W'(8000);
    model.old_tag = 0;
    model.has_commit = 1;
    marked = 0;
    foreach (offsets[i]) begin
      if (!marked && offsets[i] >= 0) begin
        it = '0;
        it.kind = ITEM_TIME_MARK;
        it.stamp = NARROW_T[47:0];
        it.flag = 1'b1;
        model.stream.push_back(it);
        marked = 1;
      end
      it = '0;
      it.kind = ITEM_SINGLE;
      it.stamp = 48'(NARROW_T + offsets[i]);
      it.sector = sector_t'(i % 4);
      it.crystal_a = crystal_t'((i % 4) * 2048 + i);
      it.energy = energy_t'(1000);
      it.tag = offsets[i] >= 0;
      model.stream.push_back(it);
    end
    model.run();
    expect_value({name, ": unit WINDOW_FULL"}, model.window_full_total, window_full);
    expect_value({name, ": unit DELAY_FULL"}, model.delay_full_total, delay_full);
    expect_value({name, ": unit prompts"}, model.n_prompts[0] + model.n_prompts[1], prompts);
    expect_value({name, ": unit delayeds"}, model.n_delayeds[0] + model.n_delayeds[1], delayeds);
    expect_value({name, ": unit prompts of tag 0"}, model.n_prompts[0], old_prompts);
    expect_value({name, ": unit delayeds of tag 0"}, model.n_delayeds[0], old_delayeds);
    at = new[offsets.size()];
    foreach (window_full_at[i]) at[window_full_at[i]]++;
    foreach (at[i])
      expect_value($sformatf("%s: unit WINDOW_FULL at single %0d", name, i),
                   model.window_full_at[i], at[i]);
    at = new[offsets.size()];
    foreach (delay_full_at[i]) at[delay_full_at[i]]++;
    foreach (at[i])
      expect_value($sformatf("%s: unit DELAY_FULL at single %0d", name, i),
                   model.delay_full_at[i], at[i]);
    at = new[offsets.size()];
    foreach (dropped[i]) at[dropped[i]] = 1;
    foreach (at[i])
      expect_value($sformatf("%s: unit single %0d kept", name, i), model.kept[i], !at[i]);
  endtask

  // Beats at the flagged mark T = 500,000,000. An R-wave class commit takes the ECG source
  // at the mark 250,000,000, and a time-mark commit requested near 300,000,000 sets W = 250
  // and calibration bank 1, where crystals 10 to 15 of sectors 1 and 3 read 2048 LSBs early
  // and crystals 20 to 27 of sectors 0 and 2 are not moved. D stays 25,000 and the old W 1000.
  localparam longint HOLD_T = 500_000_000;
  localparam longint HOLD_UNIT = 65536;
  localparam int HOLD_GATE_DELAY = 100;
  localparam int HOLD_GATES = 16;
  localparam int HOLD_MISSED_LIMIT = 1000;
  localparam int HOLD_NO_MISS = 100_000;

  longint hold_request;
  longint hold_edge;

  task automatic hold_setup(pcp_model model, int missed_limit);
    model.add_apb_write(0, REG_TIME_STEP, 32'hF424_0000, 0);
    model.add_apb_write(1, REG_BEAT_SOURCE, 1, 0);
    model.add_apb_write(2, REG_GATE_DELAY, HOLD_GATE_DELAY, 0);
    model.add_apb_write(3, REG_GATE_COUNT, HOLD_GATES, 0);
    model.add_apb_write(4, REG_RR_NOMINAL, RR_NOMINAL_MIN, 0);
    model.add_apb_write(5, REG_RR_LOW, 1, 0);
    model.add_apb_write(6, REG_REFRACTORY, 1, 0);
    model.add_apb_write(7, REG_MISSED_LIMIT, missed_limit, 0);
    model.add_apb_write(8, REG_DETECT_LATENCY, 10, 0);
    model.add_apb_write(9, REG_COMMIT, 2, 0);
    for (int c = 10; c < 16; c++) begin
      model.add_apb_write(10 + 2 * c, REG_TABLE_BASE + 18'(TABLE_SECTOR_STRIDE + 4 * c),
                          {8'd0, 12'd2048, 12'h800}, 0);
      model.add_apb_write(11 + 2 * c, REG_TABLE_BASE + 18'(3 * TABLE_SECTOR_STRIDE + 4 * c),
                          {8'd0, 12'd2048, 12'h800}, 0);
    end
    for (int c = 20; c < 28; c++) begin
      model.add_apb_write(20 + 2 * c, REG_TABLE_BASE + 18'(4 * c), {8'd0, 12'd2048, 12'd0}, 0);
      model.add_apb_write(21 + 2 * c, REG_TABLE_BASE + 18'(2 * TABLE_SECTOR_STRIDE + 4 * c),
                          {8'd0, 12'd2048, 12'd0}, 0);
    end
    hold_request = first_edge_at(model, 300_000_000);
    model.add_apb_write(hold_request - 2, REG_WINDOW, WINDOW_MIN, 0);
    model.add_apb_write(hold_request - 1, REG_CAL_CTRL, 3, 0);
    model.add_apb_write(hold_request, REG_COMMIT, 1, 0);
    hold_edge = hold_request + 10;
  endtask

  // a pair sent after the request, by raw times
  task automatic hold_pair(pcp_model model, int sector_a, int crystal_a, longint raw_a,
                           int sector_b, int crystal_b, longint raw_b);
    model.add_beat(sector_a, hold_edge, single(crystal_a, 1000, raw_a));
    model.add_beat(sector_b, hold_edge + 1, single(crystal_b, 1000, raw_b));
    hold_edge += 2;
  endtask

  task automatic hold_run(pcp_model model, longint watermark);
    idles(model, 4, hold_request + 3000, watermark);
    model.end_edge = first_edge_at(model, 900_000_000);
    model.run();
  endtask

  // the list-mode word of a pair by corrected times, crystal A the lower ID
  function automatic logic [63:0] pair_word(int kind, int sector_a, int crystal_a, longint time_a,
                                            int sector_b, int crystal_b, longint time_b,
                                            int gate, int beat);
    int id_a;
    int id_b;
    id_a = sector_a * 2048 + crystal_a;
    id_b = sector_b * 2048 + crystal_b;
    if (id_b < id_a) return coincidence(kind, id_b, id_a, int'(time_a - time_b), gate, beat);
    return coincidence(kind, id_a, id_b, int'(time_b - time_a), gate, beat);
  endfunction

  function automatic int hold_gate(longint key, longint start, int gates);
    longint d;
    longint g;
    d = (key - start) >>> 16;
    g = (d * ((longint'(gates) << GATE_RECIP_SHIFT) / RR_NOMINAL_MIN)) >>> GATE_RECIP_SHIFT;
    return g >= gates ? GATE_OVERTIME : int'(g);
  endfunction

  function automatic logic [63:0] counts(int prompts, int delayeds);
    return {WORD_EPOCH_COUNTS, 30'(prompts), 30'(delayeds)};
  endfunction

  function automatic logic [63:0] tm_epoch(int epoch);
    return {WORD_EPOCH, EPOCH_CLASS_TIME_MARK, 26'd0, 32'(epoch)};
  endfunction

  // the opening words of every case: the R-wave class commit at the first mark
  function automatic void hold_head(ref logic [63:0] words[$]);
    words = '{mark(250_000_000, 0), rclass_epoch(1), counts(0, 0)};
  endfunction

  initial begin
    pcp_model model;
    logic [63:0] words[$];
    int none[$];

    // prompt and delayed pairs, one mark
    model = new(4, 512);
    model.add_beat(0, 10, single(5, 1000, 100000));
    model.add_beat(2, 12, single(7, 900, 100500));
    model.add_beat(1, 13, single(3, 900, 125500));
    idles(model, 4, 20, 300_000_000);
    model.end_edge = 100;
    model.run();
    // the window of sector 2 at 100500 also holds sector 1 at 125500
    words = '{
        coincidence(1, 5, 4103, 500, 63, 0),
        coincidence(2, 5, 2051, 500, 63, 0),
        coincidence(2, 2051, 4103, 0, 63, 0),
        mark(250_000_000, 0)
    };
    expect_words("pairs", model, words);

    // window full: nine singles inside one window, the ninth is dropped
    model = new(4, 512);
    for (int i = 0; i < 9; i++) model.add_beat(i % 2, 10 + i, single(i, 100, 1000 + 10 * i));
    idles(model, 4, 30, 300_000_000);
    model.end_edge = 100;
    model.run();
    checks++;
    if (model.window_full != 1 || model.prompts != 16) begin
      failures++;
      $display("window full: %0d dropped, %0d prompts", model.window_full, model.prompts);
    end

    // discard policy and an out-of-range crystal, energy filter and a late single
    model = new(4, 512);
    model.add_apb_write(5, REG_POLICY, 0, 0);
    model.add_apb_write(6, REG_WINDOW, 2000, 0);
    model.add_apb_write(7, REG_ENERGY_WINDOW, 32'h0FFF_0064, 0);
    model.add_apb_write(8, REG_COMMIT, 1, 0);
    model.add_beat(0, 10, single(1, 500, 200_000));
    model.add_beat(1, 11, single(2, 500, 200_500));
    model.add_beat(0, 12, single(600, 500, 210_000));
    model.add_beat(1, 13, single(4, 50, 250_002_000));
    model.add_beat(2, 14, single(5, 500, 249_999_000));
    model.add_beat(3, 15, single(6, 500, 250_000_500));
    model.add_beat(2, 16, single(9, 500, 250_001_000));
    model.add_beat(3, 17, single(8, 500, 250_003_400));
    idles(model, 4, 30, 300_000_000);
    model.add_beat(0, 31, single(1, 500, 100));
    model.end_edge = 100;
    model.run();
    // epoch 0 is ALL with W=1000, epoch 1 from 250e6 is DISCARD with W=2000
    words = '{
        coincidence(1, 1, 2050, 500, 63, 0),
        mark(250_000_000, 1),
        coincidence(6, 1, 0, 0, 0, 0),
        64'h7000_0000_4000_0000,
        coincidence(1, 4105, 6150, -500, 63, 0)
    };
    words[2] = {WORD_EPOCH, EPOCH_CLASS_TIME_MARK, 26'd0, 32'd1};
    expect_words("discard", model, words);
    checks++;
    if (model.sector_count[0][SECTOR_COUNT_INVALID] != 1 ||
        model.sector_count[1][SECTOR_COUNT_FILTERED] != 1 ||
        model.sector_count[0][SECTOR_COUNT_LATE] != 1) begin
      failures++;
      $display("discard: counters %0d %0d %0d", model.sector_count[0][SECTOR_COUNT_INVALID],
               model.sector_count[1][SECTOR_COUNT_FILTERED],
               model.sector_count[0][SECTOR_COUNT_LATE]);
    end

    // a single raw before T takes the new tag once the horizon of the beats accepted
    // five or more clocks earlier is past T + 2048, and the old one until then
    model = new(4, 512);
    model.add_apb_write(5, REG_ENERGY_WINDOW, 32'h0FFF_0064, 0);
    model.add_apb_write(8, REG_COMMIT, 1, 0);
    model.add_beat(0, 10, idle(249_990_000));
    model.add_beat(0, 11, single(1, 50, 249_995_000));
    model.add_beat(0, 12, idle(250_005_000));
    model.add_beat(0, 16, single(2, 50, 249_999_900));
    model.add_beat(0, 17, single(4, 50, 249_999_910));
    model.add_beat(1, 14, idle(250_002_000));
    model.add_beat(1, 15, single(3, 50, 249_999_990));
    idles(model, 4, 30, 300_000_000);
    model.end_edge = 100;
    model.run();
    checks++;
    if (model.sector_count[0][SECTOR_COUNT_SINGLES] != 1 ||
        model.sector_count[0][SECTOR_COUNT_LATE] != 1 ||
        model.sector_count[0][SECTOR_COUNT_FILTERED] != 1 ||
        model.sector_count[1][SECTOR_COUNT_SINGLES] != 1) begin
      failures++;
      $display(
          "tag after horizon: sector 0 singles %0d late %0d filtered %0d, sector 1 singles %0d",
          model.sector_count[0][SECTOR_COUNT_SINGLES], model.sector_count[0][SECTOR_COUNT_LATE],
          model.sector_count[0][SECTOR_COUNT_FILTERED],
          model.sector_count[1][SECTOR_COUNT_SINGLES]);
    end


    // adaptive band: 16 intervals of 45,000 units in bin 1 give M = 45,777 and, with
    // BELOW = 10 and ABOVE = 0, the band [41,199, 50,354]
    begin
      longint stamp;
      model = new(4, 512);
      model.add_apb_write(1, REG_BEAT_SOURCE, 1, 0);
      model.add_apb_write(2, REG_BAND_MODE, 1, 0);
      model.add_apb_write(3, REG_BAND_PERCENT, 10, 0);
      model.add_apb_write(4, REG_RR_LOW, 20000, 0);
      model.add_apb_write(5, REG_RR_HIGH, 90000, 0);
      model.add_apb_write(6, REG_REFRACTORY, 1000, 0);
      model.add_apb_write(7, REG_COMMIT, 2, 0);
      stamp = 300_000_000;
      for (int k = 0; k <= 18; k++) begin
        if (k > 0) stamp += longint'(k == 17 ? 52000 : (k == 18 ? 48000 : 45000)) * 65536;
        model.add_ecg_rwave(1000 * (k + 1), stamp);
      end
      idles(model, 4, 30, 200_000_000_000);
      model.end_edge = 30000;
      model.run();
      expect_value("adaptive: low band of interval 17", model.band_low_used[16], 41199);
      expect_value("adaptive: high band of interval 17", model.band_high_used[16], 50354);
      expect_value("adaptive: low band of interval 16", model.band_low_used[15], 20000);
      expect_value("adaptive: accepted", model.beat_count[BEAT_COUNT_ACCEPTED], 17);
      expect_value("adaptive: rejected", model.beat_count[BEAT_COUNT_REJECTED], 1);
      expect_value("adaptive: reciprocal of beat 18", model.spans[17].recip,
                   (longint'(8) << 40) / 45777);
      expect_value("adaptive: reciprocal of beat 17", model.spans[16].recip,
                   (longint'(8) << 40) / 3814697);
    end

    // lead-off: closes beat 2 at t_L + GATE_DELAY and applies the pending commit, a second
    // lead-off with no beat open writes nothing, and beat 3 starts without a verdict
    begin
      longint t1;
      longint t2;
      longint t3;
      longint t4;
      longint lead_off;
      model = new(4, 512);
      model.add_apb_write(1, REG_BEAT_SOURCE, 1, 0);
      model.add_apb_write(2, REG_GATE_DELAY, 1000, 0);
      model.add_apb_write(3, REG_RR_LOW, 20000, 0);
      model.add_apb_write(4, REG_RR_HIGH, 90000, 0);
      model.add_apb_write(5, REG_REFRACTORY, 1000, 0);
      model.add_apb_write(6, REG_COMMIT, 2, 0);
      model.add_apb_write(2500, REG_GATE_COUNT, 4, 0);
      model.add_apb_write(2501, REG_COMMIT, 2, 0);
      t1 = 300_000_000;
      t2 = t1 + longint'(45000) * 65536;
      lead_off = t2 + longint'(10000) * 65536;
      t3 = lead_off + longint'(30000) * 65536;
      t4 = t3 + longint'(45000) * 65536;
      model.add_ecg_rwave(1000, t1);
      model.add_ecg_rwave(2000, t2);
      model.add_leadoff(3000, lead_off);
      model.add_leadoff(3500, lead_off + longint'(5000) * 65536);
      model.add_ecg_rwave(4000, t3);
      model.add_ecg_rwave(5000, t4);
      // records are placed before later items, so the marks run past the last beat start
      idles(model, 4, 30, 10_000_000_000);
      model.end_edge = 6000;
      model.run();
      words = '{
          rclass_epoch(1),
          rwave(1, t1),
          rwave(2, t2),
          verdict(VERDICT_ACCEPTED, 45000, 1),
          verdict(VERDICT_LEAD_OFF, 0, 2),
          rclass_epoch(2),
          rwave(3, t3),
          rwave(4, t4),
          verdict(VERDICT_ACCEPTED, 45000, 3)
      };
      expect_beat_words("lead-off", model, words);
      expect_value("lead-off: close time", model.spans[1].stop, lead_off + longint'(1000) * 65536);
      expect_value("lead-off: LEADOFF verdicts", model.beat_count[MODEL_BEAT_COUNT_LEADOFF], 1);
      expect_value("lead-off: entries", model.leadoff_entries, 2);
      expect_value("lead-off: gate count of beat 3", model.spans[2].gates, 4);
      expect_value("lead-off: intervals held", model.rr_history.size(), 2);
    end

    // commit after a decided miss: beat 1 has no R-wave after it, so its miss is decided at
    // t1 + 11,886 units and its close is keyed at t1 + 12,490, past the mark at 1.25e9.
    // Commit 2, requested while beat 1 is open, applies at that close. Commit 3, requested
    // 118 clocks after the decision with no beat open, applies at the mark, and its marker
    // follows the mark, ahead of the missed verdict and of the marker of commit 2.
    begin
      longint t1;
      longint decision;
      longint rwave_edge;
      longint request_edge;
      model = new(4, 512);
      model.add_apb_write(0, REG_TIME_STEP, 32'hF424_0000, 0);
      model.add_apb_write(1, REG_BEAT_SOURCE, 1, 0);
      model.add_apb_write(2, REG_GATE_DELAY, 770, 0);
      model.add_apb_write(3, REG_MISSED_LIMIT, 11720, 0);
      model.add_apb_write(4, REG_DETECT_LATENCY, 166, 0);
      model.add_apb_write(5, REG_COMMIT, 2, 0);
      t1 = 460_654_549;
      decision = t1 + longint'(11886) * 65536;
      rwave_edge = first_edge_at(model, t1) + 100;
      request_edge = first_edge_at(model, decision) + 118;
      model.add_ecg_rwave(rwave_edge, t1);
      model.add_apb_write(rwave_edge + 50, REG_GATE_COUNT, 4, 0);
      model.add_apb_write(rwave_edge + 51, REG_COMMIT, 2, 0);
      model.add_apb_write(request_edge, REG_GATE_COUNT, 6, 0);
      model.add_apb_write(request_edge + 1, REG_COMMIT, 2, 0);
      idles(model, 4, 30, 1_600_000_000);
      model.end_edge = request_edge + 1000;
      model.run();
      words = '{
          mark(250_000_000, 0),
          rclass_epoch(1),
          mark(500_000_000, 0),
          rwave(1, t1),
          mark(750_000_000, 0),
          mark(1_000_000_000, 0),
          mark(1_250_000_000, 0),
          rclass_epoch(2),
          verdict(VERDICT_MISSED, 0, 1),
          rclass_epoch(3),
          mark(1_500_000_000, 0)
      };
      expect_mark_words("commit after a decided miss", model, words);
      expect_value("commit after a decided miss: mark of commit 3", model.r_mark[2],
                   1_250_000_000);
      expect_value("commit after a decided miss: close time", model.spans[0].stop,
                   t1 + longint'(12490) * 65536);
      expect_value("commit after a decided miss: commits applied", model.r_commits_applied, 3);
    end

    // Dropped R-wave records: beats 1, 3 and 4 are dropped. Pair A in beat 1 has no region
    // before it and gets 63. Beat 2 runs on to X_5, so C, D and E take beat 2 with gates
    // from X_2 (d = 45,000, 85,000 and 110,000 units of gate width 25,000, E past 4 gates).
    // The verdict of beat 2 went with record 3, so beat 2 counts with the rejected verdict
    // of beat 4 that record 5 carries. F in beat 5 counts with its own accepted verdict,
    // and G in beat 6 waits for one.
    begin
      longint t[6];
      longint x[6];
      longint keys[$];
      logic [63:0] coincidences[$];
      localparam longint UNIT = 65536;
      model = new(4, 512);
      model.add_apb_write(1, REG_BEAT_SOURCE, 1, 0);
      model.add_apb_write(2, REG_GATE_DELAY, 1000, 0);
      model.add_apb_write(3, REG_RR_LOW, 20000, 0);
      model.add_apb_write(4, REG_RR_HIGH, 50000, 0);
      model.add_apb_write(5, REG_REFRACTORY, 1000, 0);
      model.add_apb_write(6, REG_GATE_COUNT, 4, 0);
      model.add_apb_write(7, REG_RR_NOMINAL, 100000, 0);
      model.add_apb_write(8, REG_COMMIT, 2, 0);
      t[0] = 300_000_000;
      t[1] = t[0] + 40000 * UNIT;
      t[2] = t[1] + 40000 * UNIT;
      t[3] = t[2] + 40000 * UNIT;
      t[4] = t[3] + 60000 * UNIT;
      t[5] = t[4] + 40000 * UNIT;
      foreach (t[n]) begin
        x[n] = t[n] + 1000 * UNIT;
        model.add_ecg_rwave(1000 * (n + 1), t[n]);
      end
      keys = '{x[0] + 15000 * UNIT, x[1] + 5000 * UNIT, x[2] + 5000 * UNIT, x[3] + 5000 * UNIT,
               x[3] + 30000 * UNIT, x[4] + 5000 * UNIT, x[5] + 5000 * UNIT};
      foreach (keys[k]) begin
        model.add_beat(0, 10 + 2 * k, single(10 + k, 1000, keys[k] - 100));
        model.add_beat(2, 11 + 2 * k, single(20 + k, 1000, keys[k]));
      end
      idles(model, 4, 40, 30_000_000_000);
      model.add_dropped_rwave(1);
      model.add_dropped_rwave(3);
      model.add_dropped_rwave(4);
      model.end_edge = 7000;
      model.run();
      words = '{
          rclass_epoch(1),
          rwave(2, t[1]),
          verdict(VERDICT_ACCEPTED, 40000, 1),
          rwave(5, t[4]),
          verdict(VERDICT_REJECTED, 60000, 4),
          rwave(6, t[5]),
          verdict(VERDICT_ACCEPTED, 40000, 5)
      };
      expect_beat_words("dropped records", model, words);
      foreach (model.expected[i])
        if (model.expected[i][63:60] == WORD_PROMPT) coincidences.push_back(model.expected[i]);
      words = '{
          coincidence(1, 10, 4116, 100, 63, 0),
          coincidence(1, 11, 4117, 100, 0, 2),
          coincidence(1, 12, 4118, 100, 1, 2),
          coincidence(1, 13, 4119, 100, 3, 2),
          coincidence(1, 14, 4120, 100, 62, 2),
          coincidence(1, 15, 4121, 100, 0, 5),
          coincidence(1, 16, 4122, 100, 0, 6)
      };
      checks++;
      if (coincidences != words) begin
        failures++;
        foreach (coincidences[i]) $display("dropped records: prompt %0d is %s", i,
                                           word_text(coincidences[i]));
      end
      expect_value("dropped records: RWAVE_DROPPED", model.records_dropped, 3);
      expect_value("dropped records: BEATS", model.beat_count[BEAT_COUNT_BEATS], 3);
      expect_value("dropped records: ACCEPTED", model.beat_count[BEAT_COUNT_ACCEPTED], 2);
      expect_value("dropped records: REJECTED", model.beat_count[BEAT_COUNT_REJECTED], 1);
      expect_value("dropped records: NOBEAT_PROMPTS", model.beat_count[BEAT_COUNT_NOBEAT_PROMPTS],
                   1);
      expect_value("dropped records: OVERTIME_PROMPTS",
                   model.beat_count[BEAT_COUNT_OVERTIME_PROMPTS], 1);
      for (int g = 0; g < 4; g++) begin
        expect_value($sformatf("dropped records: accepted prompts of gate %0d", g),
                     model.gate_total[g][GATE_COUNT_ACC_PROMPTS], g == 0);
        expect_value($sformatf("dropped records: rejected prompts of gate %0d", g),
                     model.gate_total[g][GATE_COUNT_REJ_PROMPTS], g != 2);
      end
      expect_value("dropped records: model notes", model.errors, 0);
    end

    // refractory: a trigger 300 clocks after the last is inside RR_SETTLE, one 1,000
    // clocks after it (about 60 units) is inside REFRACTORY = 100, one 2,000 clocks after
    // it is taken
    model = new(4, 512);
    model.add_apb_write(1, REG_REFRACTORY, 100, 0);
    model.add_apb_write(2, REG_COMMIT, 2, 0);
    model.add_rtrig(1000);
    model.add_rtrig(1300);
    model.add_rtrig(2000);
    model.add_rtrig(3000);
    idles(model, 4, 30, 200_000_000_000);
    model.end_edge = 4000;
    model.run();
    expect_value("refractory: count", model.refractory_count, 2);
    expect_value("refractory: beats", model.beat_count[BEAT_COUNT_BEATS], 2);

    // credits: x (64) passes the first window and gives its entry back, so x and the five
    // singles after it (65 to 69) are refused and 70 takes the entry. The probe (71) passes
    // the other 63 windows and is refused, and only 70's window holds it, since 69 opened
    // none. 64 to 70 lie 120 apart, so each pairs with the two before it (11 prompts).
    // Mark M_2 falls between 65 and 66 and takes no place.
    begin
      longint stamps[$];
      longint base;
      base = 500_000_000 - 64_400;
      credit_openers(stamps, base);
      for (int k = 0; k < 7; k++) stamps.push_back(base + 64_260 + 120 * k);
      stamps.push_back(base + 129_000);
      credit_top("credit six places on", stamps, 600_000_000, 0, 7, 11, 1, 70, 71);
      credit_unit("credit six places on", stamps, 66, 0, 7, 11, 1, '{64, 65, 66, 67, 68, 69, 71},
                  70);
    end

    // a dropped single among the places: 64 to 70 fall in the first window and are refused,
    // 71 passes it and is refused, 72 has 8 earlier partners and is dropped, 73 to 76 are
    // refused, 77 is six places after 71 and opens, and 78 finds the line full again. The
    // probe (79) lies in the windows of 77 and 78 but not of 76, and is refused. Prompts are
    // 21 among 64 to 70, 7 of 71, 5 of 73 and 0 to 4 of 74 to 78 (43); delayeds are the first
    // window with 64 to 70, and 77 with 79.
    begin
      longint stamps[$];
      longint base;
      base = 250_100_000;
      credit_openers(stamps, base);
      for (int k = 0; k < 7; k++) stamps.push_back(base + 64_200 + 8 * k);
      stamps.push_back(base + 64_260);
      stamps.push_back(base + 64_270);
      stamps.push_back(base + 64_470);
      for (int k = 0; k < 5; k++) stamps.push_back(base + 64_730 + 60 * k);
      stamps.push_back(base + 129_130);
      credit_top("credit past a dropped single", stamps, 300_000_000, 1, 14, 43, 8, 77, 79);
      credit_unit("credit past a dropped single", stamps, -1, 1, 14, 43, 8,
                  '{64, 65, 66, 67, 68, 69, 70, 71, 73, 74, 75, 76, 78, 79}, 77);
    end

    // a dropped single first past the stop closes nothing: 64 to 71 fall in the first window
    // and are refused, 72 is dropped, 73 closes the window and is refused, 74 to 78 are
    // refused, 79 opens and 80 is refused. The probe (81) lies in the windows of 79 and 80 but
    // not of 78. Prompts are 28 among 64 to 71, 6 of 73 and 0 to 6 of 74 to 80 (55); delayeds
    // are the first window with 64 to 71, and 79 with 81.
    begin
      longint stamps[$];
      longint base;
      base = 250_100_000;
      credit_openers(stamps, base);
      for (int k = 0; k < 8; k++) stamps.push_back(base + 64_200 + 7 * k);
      stamps.push_back(base + 64_260);
      stamps.push_back(base + 64_460);
      for (int k = 0; k < 7; k++) stamps.push_back(base + 64_720 + 40 * k);
      stamps.push_back(base + 129_150);
      credit_top("credit after a dropped single", stamps, 300_000_000, 1, 16, 55, 9, 79, 81);
      credit_unit("credit after a dropped single", stamps, -1, 1, 16, 55, 9,
                  '{64, 65, 66, 67, 68, 69, 70, 71, 73, 74, 75, 76, 77, 78, 80, 81}, 79);
    end


    // A full prompt window: the single at T - 1 (epoch 1) has the later singles 42 apart
    // (epoch 2) in its span. Singles 1 to 8 take it, 9 finds it full and counts it once, and
    // 10 to 12 leave it out uncounted. Single k has min(k - 1, 5) new partners, 45 in all.
    begin
      longint offsets[$];
      offsets.push_back(-1);
      for (int k = 1; k <= 12; k++) offsets.push_back(-1 + 42 * k);
      narrow_top("full prompt window", offsets, 1, 0, 53, 0, 8, 0);
      narrow_unit("full prompt window", offsets, 1, 0, 53, 0, 8, 0, '{9}, none, none);
    end

    // A full prompt window lets a single escape the drop: 1 at 200 and the cluster 2 to 8
    // at 1000 to 1060 take the window of 0 and fill it. 9 at 1070 has 2 to 8 as partners,
    // seven, where the window of 0 would have made eight; it counts that window once. 10 at
    // 1080 has 2 to 9, eight, and is dropped, the full window left out and not counted
    // again. Prompts: 8 of 0, 21 among 2 to 8 and 7 of 9.
    begin
      longint offsets[$];
      offsets = '{-1, 200};
      for (int k = 0; k < 7; k++) offsets.push_back(1000 + 10 * k);
      offsets.push_back(1070);
      offsets.push_back(1080);
      narrow_top("escape past a full window", offsets, 2, 0, 36, 0, 8, 0);
      narrow_unit("escape past a full window", offsets, 2, 0, 36, 0, 8, 0, '{9, 10}, none, '{10});
    end

    // A full delayed window: the window of 0 is [T + 15999, T + 17999]. Singles 1 to 9 lie
    // in it 240 apart, each a prompt pair with the one before. 1 to 8 pair with it, and 9
    // leaves it out, closes it and counts it as DELAY_FULL.
    begin
      longint offsets[$];
      offsets.push_back(-1);
      for (int k = 0; k < 9; k++) offsets.push_back(15_999 + 240 * k);
      narrow_top("full delayed window", offsets, 0, 1, 8, 8, 0, 8);
      narrow_unit("full delayed window", offsets, 0, 1, 8, 8, 0, 8, none, '{9}, none);
    end

    // A full window is left out before the earliest eight are chosen: 1 to 8 at T + 9000 to
    // 9070 open windows from T + 17000 to 17070, and 9 to 16, 125 apart, fill the delayed
    // window of 0. 17 at T + 17250 lies in those eight and in the full window of 0, which
    // starts earliest. It closes the full window and pairs with all eight others. Prompts:
    // 28 among 1 to 8 and 13 among 9 to 16.
    begin
      longint offsets[$];
      offsets.push_back(-1);
      for (int k = 0; k < 8; k++) offsets.push_back(9000 + 10 * k);
      for (int k = 0; k < 8; k++) offsets.push_back(15_999 + 125 * k);
      offsets.push_back(17_250);
      narrow_top("full delayed window left out first", offsets, 0, 1, 41, 16, 0, 8);
      narrow_unit("full delayed window left out first", offsets, 0, 1, 41, 16, 0, 8, none, '{17},
                  none);
    end

    // Records at a flagged mark. The old pair (T - 30e6) lies in beat 1. The early pair is
    // new-epoch, raw at T and keyed T - 2048, and the later pair keyed T - 1008. The crossing
    // pair is an old-epoch prompt, opener raw T - 300, keyed T + 300, anchored after the mark
    // and so written before it.
    begin
      longint x[4];
      longint t[4];
      logic [63:0] old_pair;
      int rr;
      for (int variant = 0; variant < 4; variant++) begin
        string name;
        logic [63:0] crossing;
        name = variant == 0 ? "start at T - 2048" :
               variant == 1 ? "start at T - 2048 with a crossing pair" :
               variant == 2 ? "start at T - 2047 waits" : "waiting record with a commit";
        model = new(4, 512);
        hold_setup(model, HOLD_NO_MISS);
        x[0] = HOLD_T - 100_000_000;
        x[1] = variant < 2 ? HOLD_T - 2048 : HOLD_T - 2047;
        foreach (x[n]) t[n] = x[n] - HOLD_GATE_DELAY * HOLD_UNIT;
        model.add_ecg_rwave(hold_request + 100, t[0]);
        if (variant == 3) begin
          model.add_apb_write(hold_request + 599, REG_GATE_COUNT, 4, 0);
          model.add_apb_write(hold_request + 600, REG_COMMIT, 2, 0);
        end
        model.add_ecg_rwave(hold_request + 1100, t[1]);
        hold_pair(model, 0, 20, HOLD_T - 30_000_000, 2, 21, HOLD_T - 30_000_000 + 200);
        hold_pair(model, 1, 10, HOLD_T, 3, 11, HOLD_T);
        hold_pair(model, 1, 12, HOLD_T + 1000, 3, 13, HOLD_T + 1040);
        if (variant > 0) hold_pair(model, 0, 22, HOLD_T - 300, 2, 23, HOLD_T + 300);
        if (variant == 3) hold_pair(model, 0, 24, HOLD_T + 100_000_000, 2, 25,
                                    HOLD_T + 100_000_100);
        hold_run(model, 800_000_000);
        rr = int'((t[1] - t[0]) >>> 16);
        old_pair = pair_word(1, 0, 20, HOLD_T - 30_000_000, 2, 21, HOLD_T - 30_000_000 + 200,
                             hold_gate(HOLD_T - 30_000_000 + 200, x[0], HOLD_GATES), 1);
        crossing = pair_word(1, 0, 22, HOLD_T - 300, 2, 23, HOLD_T + 300, 0, 2);
        hold_head(words);
        words.push_back(rwave(1, t[0]));
        words.push_back(old_pair);

        // at T - 2048 the record does not wait, so the crossing pair places it ahead of
        // the mark, and without it the new-epoch pair keyed T - 2048 does
        if (variant == 1) begin
          words.push_back(rwave(2, t[1]));
          words.push_back(verdict(VERDICT_ACCEPTED, rr, 1));
        end
        if (variant > 0) words.push_back(crossing);
        words.push_back(mark(HOLD_T, 1));
        words.push_back(tm_epoch(2));
        words.push_back(counts(variant > 0 ? 2 : 1, 0));
        if (variant == 0) begin
          words.push_back(rwave(2, t[1]));
          words.push_back(verdict(VERDICT_ACCEPTED, rr, 1));
          words.push_back(pair_word(1, 1, 10, HOLD_T - 2048, 3, 11, HOLD_T - 2048, 0, 2));
        end

        // at T - 2047 it waits: the crossing pair takes beat 2 ahead of the record, the pair
        // keyed T - 2048 stays in beat 1, and the pair keyed T - 1008 places the record
        if (variant >= 2) begin
          words.push_back(pair_word(1, 1, 10, HOLD_T - 2048, 3, 11, HOLD_T - 2048,
                                    hold_gate(HOLD_T - 2048, x[0], HOLD_GATES), 1));
          words.push_back(rwave(2, t[1]));
          words.push_back(verdict(VERDICT_ACCEPTED, rr, 1));
          if (variant == 3) begin
            words.push_back(rclass_epoch(3));
            words.push_back(counts(1, 0));
          end
        end
        if (variant == 1)
          words.push_back(pair_word(1, 1, 10, HOLD_T - 2048, 3, 11, HOLD_T - 2048, 0, 2));
        words.push_back(pair_word(1, 1, 12, HOLD_T - 1048, 3, 13, HOLD_T - 1008, 0, 2));
        if (variant == 3)
          words.push_back(pair_word(1, 0, 24, HOLD_T + 100_000_000, 2, 25, HOLD_T + 100_000_100,
                                    hold_gate(HOLD_T + 100_000_100, x[1], 4), 2));
        words.push_back(mark(750_000_000, 0));
        expect_words(name, model, words);
        expect_value({name, ": records held"}, model.records_held, variant >= 2);
        expect_value({name, ": records waiting"}, model.records_waiting, 0);
        expect_value({name, ": model notes"}, model.errors, 0);
      end
    end

    // Several waiting records: beat 2 starts at T - 1500 and R-wave 3, with a commit that
    // lowers GATE_DELAY by one unit and sets 4 gates, starts beat 3 at T - 500. The crossing
    // pair takes beat 3, the pair keyed T - 1008 places record 2 only, and the pair keyed
    // T + 1e8 places record 3 with its epoch marker.
    begin
      longint x[3];
      longint t[3];
      model = new(4, 512);
      hold_setup(model, HOLD_NO_MISS);
      x[0] = HOLD_T - 100_000_000;
      x[1] = HOLD_T - 1500;
      t[0] = x[0] - HOLD_GATE_DELAY * HOLD_UNIT;
      t[1] = x[1] - HOLD_GATE_DELAY * HOLD_UNIT;
      t[2] = t[1] + HOLD_UNIT + 1000;
      x[2] = t[2] + (HOLD_GATE_DELAY - 1) * HOLD_UNIT;
      model.add_ecg_rwave(hold_request + 100, t[0]);
      model.add_ecg_rwave(hold_request + 1100, t[1]);
      model.add_apb_write(hold_request + 1598, REG_GATE_DELAY, HOLD_GATE_DELAY - 1, 0);
      model.add_apb_write(hold_request + 1599, REG_GATE_COUNT, 4, 0);
      model.add_apb_write(hold_request + 1600, REG_COMMIT, 2, 0);
      model.add_ecg_rwave(hold_request + 2100, t[2]);
      hold_pair(model, 0, 20, HOLD_T - 30_000_000, 2, 21, HOLD_T - 30_000_000 + 200);
      hold_pair(model, 1, 10, HOLD_T, 3, 11, HOLD_T);
      hold_pair(model, 1, 12, HOLD_T + 1000, 3, 13, HOLD_T + 1040);
      hold_pair(model, 0, 22, HOLD_T - 300, 2, 23, HOLD_T + 300);
      hold_pair(model, 0, 24, HOLD_T + 100_000_000, 2, 25, HOLD_T + 100_000_100);
      hold_run(model, 800_000_000);
      hold_head(words);
      words.push_back(rwave(1, t[0]));
      words.push_back(pair_word(1, 0, 20, HOLD_T - 30_000_000, 2, 21, HOLD_T - 30_000_000 + 200,
                                hold_gate(HOLD_T - 30_000_000 + 200, x[0], HOLD_GATES), 1));
      words.push_back(pair_word(1, 0, 22, HOLD_T - 300, 2, 23, HOLD_T + 300, 0, 3));
      words.push_back(mark(HOLD_T, 1));
      words.push_back(tm_epoch(2));
      words.push_back(counts(2, 0));
      words.push_back(pair_word(1, 1, 10, HOLD_T - 2048, 3, 11, HOLD_T - 2048,
                                hold_gate(HOLD_T - 2048, x[0], HOLD_GATES), 1));
      words.push_back(rwave(2, t[1]));
      words.push_back(verdict(VERDICT_ACCEPTED, int'((t[1] - t[0]) >>> 16), 1));
      words.push_back(pair_word(1, 1, 12, HOLD_T - 1048, 3, 13, HOLD_T - 1008, 0, 2));
      words.push_back(rwave(3, t[2]));
      words.push_back(verdict(VERDICT_ACCEPTED, 1, 2));
      words.push_back(rclass_epoch(3));
      words.push_back(counts(2, 0));
      words.push_back(pair_word(1, 0, 24, HOLD_T + 100_000_000, 2, 25, HOLD_T + 100_000_100,
                                hold_gate(HOLD_T + 100_000_100, x[2], 4), 3));
      words.push_back(mark(750_000_000, 0));
      expect_words("several waiting records", model, words);
      expect_value("several waiting records: start of beat 3", x[2], HOLD_T - 500);
      expect_value("several waiting records: records held", model.records_held, 2);
      expect_value("several waiting records: model notes", model.errors, 0);
    end

    // A missed close keyed T + 20,000 waits. An old-epoch delayed pair keyed T + 25,000, of
    // the opener raw T - 300, gets no beat ahead of it. No new-epoch pair is keyed at or
    // after the close, so the next mark places it. With the marks ending at T the close is
    // still waiting at the end. With an R-wave class commit requested after the miss
    // decision and applied at T, its marker follows the time-mark class marker.
    begin
      longint x1;
      longint t1;
      longint close_time;
      for (int variant = 0; variant < 3; variant++) begin
        string name;
        name = variant == 0 ? "waiting close" :
               variant == 1 ? "close waiting at the end" : "waiting close and a commit at T";
        model = new(4, 512);
        hold_setup(model, HOLD_MISSED_LIMIT);
        close_time = HOLD_T + 20_000;
        x1 = close_time - HOLD_MISSED_LIMIT * HOLD_UNIT;
        t1 = x1 - HOLD_GATE_DELAY * HOLD_UNIT;
        model.add_ecg_rwave(hold_request + 100, t1);
        hold_pair(model, 0, 20, HOLD_T - 30_000_000, 2, 21, HOLD_T - 30_000_000 + 200);
        hold_pair(model, 1, 10, HOLD_T, 3, 11, HOLD_T);
        hold_pair(model, 0, 22, HOLD_T - 300, 2, 23, HOLD_T + 25_000);
        if (variant == 2) begin
          longint request;
          request = first_edge_at(model, 496_000_000);
          model.add_apb_write(request, REG_COMMIT, 2, 0);
        end
        hold_run(model, variant == 1 ? 700_000_000 : 800_000_000);
        hold_head(words);
        words.push_back(rwave(1, t1));
        words.push_back(pair_word(1, 0, 20, HOLD_T - 30_000_000, 2, 21,
                                  HOLD_T - 30_000_000 + 200,
                                  hold_gate(HOLD_T - 30_000_000 + 200, x1, HOLD_GATES), 1));
        words.push_back(pair_word(2, 0, 22, HOLD_T + 24_700, 2, 23, HOLD_T + 25_000, GATE_NONE,
                                  0));
        words.push_back(mark(HOLD_T, 1));
        words.push_back(tm_epoch(2));
        words.push_back(counts(1, 1));
        if (variant == 2) begin
          words.push_back(rclass_epoch(3));
          words.push_back(counts(0, 0));
        end
        words.push_back(pair_word(1, 1, 10, HOLD_T - 2048, 3, 11, HOLD_T - 2048,
                                  hold_gate(HOLD_T - 2048, x1, HOLD_GATES), 1));
        if (variant != 1) begin
          words.push_back(verdict(VERDICT_MISSED, 0, 1));
          words.push_back(mark(750_000_000, 0));
        end
        expect_words(name, model, words);
        expect_value({name, ": records held"}, model.records_held, 1);
        expect_value({name, ": records waiting"}, model.records_waiting, variant == 1);
        expect_value({name, ": MISSED"}, model.beat_count[BEAT_COUNT_MISSED], variant != 1);
        expect_value({name, ": R-wave class commits applied"}, model.r_commits_applied,
                     variant == 2 ? 2 : 1);
        expect_value({name, ": model notes"}, model.errors, 0);
      end
    end

    // A missed close keyed T - 10,000 reaches the queue after the tagger took the flagged
    // mark, so it follows the mark and its epoch words. R-wave 2, later than the limit,
    // starts beat 2 at T - 1000 and waits for the pair keyed T + 2e7. Beat 2 is missed too,
    // and its close goes ahead of the next mark.
    begin
      longint x[2];
      longint t[2];
      longint close_time;
      model = new(4, 512);
      hold_setup(model, HOLD_MISSED_LIMIT);
      close_time = HOLD_T - 10_000;
      x[0] = close_time - HOLD_MISSED_LIMIT * HOLD_UNIT;
      x[1] = HOLD_T - 1000;
      foreach (x[n]) t[n] = x[n] - HOLD_GATE_DELAY * HOLD_UNIT;
      model.add_ecg_rwave(hold_request + 100, t[0]);
      model.add_ecg_rwave(hold_request + 1100, t[1]);
      hold_pair(model, 0, 20, HOLD_T - 30_000_000, 2, 21, HOLD_T - 30_000_000 + 200);
      hold_pair(model, 1, 10, HOLD_T, 3, 11, HOLD_T);
      hold_pair(model, 1, 12, HOLD_T + 1000, 3, 13, HOLD_T + 1040);
      hold_pair(model, 0, 24, HOLD_T + 20_000_000, 2, 25, HOLD_T + 20_000_100);
      model.add_mark_taken(HOLD_T, 5000);
      model.add_close_queued(close_time, 5001);
      hold_run(model, 800_000_000);
      hold_head(words);
      words.push_back(rwave(1, t[0]));
      words.push_back(pair_word(1, 0, 20, HOLD_T - 30_000_000, 2, 21, HOLD_T - 30_000_000 + 200,
                                hold_gate(HOLD_T - 30_000_000 + 200, x[0], HOLD_GATES), 1));
      words.push_back(mark(HOLD_T, 1));
      words.push_back(tm_epoch(2));
      words.push_back(counts(1, 0));
      words.push_back(verdict(VERDICT_MISSED, 0, 1));
      words.push_back(pair_word(1, 1, 10, HOLD_T - 2048, 3, 11, HOLD_T - 2048, GATE_NONE, 0));
      words.push_back(pair_word(1, 1, 12, HOLD_T - 1048, 3, 13, HOLD_T - 1008, GATE_NONE, 0));
      words.push_back(rwave(2, t[1]));
      words.push_back(pair_word(1, 0, 24, HOLD_T + 20_000_000, 2, 25, HOLD_T + 20_000_100,
                                hold_gate(HOLD_T + 20_000_100, x[1], HOLD_GATES), 2));
      words.push_back(verdict(VERDICT_MISSED, 0, 2));
      words.push_back(mark(750_000_000, 0));
      expect_words("late close at a flagged mark", model, words);
      expect_value("late close at a flagged mark: late closes", model.late_closes, 1);
      expect_value("late close at a flagged mark: model notes", model.errors, 0);
    end

    if (failures == 0 && checks > 0) $display("TEST PASSED");
    else $error("%0d of %0d model checks failed", failures, checks);
    $finish;
  end

endmodule
