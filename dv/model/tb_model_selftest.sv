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

  task automatic idles(pcp_model model, int sectors, longint edge_n, longint watermark);
    for (int s = 0; s < sectors; s++) model.add_beat(s, edge_n, idle(watermark));
  endtask

  initial begin
    pcp_model model;
    logic [63:0] words[$];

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

    // a single raw before T takes the new tag once the horizon is past T + 2048
    model = new(4, 512);
    model.add_apb_write(5, REG_ENERGY_WINDOW, 32'h0FFF_0064, 0);
    model.add_apb_write(8, REG_COMMIT, 1, 0);
    model.add_beat(0, 10, idle(249_990_000));
    model.add_beat(0, 11, single(1, 50, 249_995_000));
    model.add_beat(0, 12, idle(250_005_000));
    model.add_beat(0, 13, single(2, 50, 249_999_900));
    model.add_beat(1, 14, idle(250_002_000));
    model.add_beat(1, 15, single(3, 50, 249_999_990));
    idles(model, 4, 30, 300_000_000);
    model.end_edge = 100;
    model.run();
    checks++;
    if (model.sector_count[0][SECTOR_COUNT_SINGLES] != 1 ||
        model.sector_count[0][SECTOR_COUNT_FILTERED] != 1 ||
        model.sector_count[1][SECTOR_COUNT_SINGLES] != 1) begin
      failures++;
      $display("tag after horizon: sector 0 singles %0d filtered %0d, sector 1 singles %0d",
               model.sector_count[0][SECTOR_COUNT_SINGLES],
               model.sector_count[0][SECTOR_COUNT_FILTERED],
               model.sector_count[1][SECTOR_COUNT_SINGLES]);
    end

    if (failures == 0 && checks > 0) $display("TEST PASSED");
    else $error("%0d of %0d model checks failed", failures, checks);
    $finish;
  end

endmodule
