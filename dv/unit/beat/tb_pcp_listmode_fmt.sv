module tb_pcp_listmode_fmt #(
    parameter int unsigned N_PAIRS = 3000,
    parameter int unsigned EPOCH_PERCENT = 6
);
  import pcp_pkg::*;
  import pcp_tb_pkg::*;

  logic clk, clk_rst_n, rst_n, tb_rst_n;
  item_t items[LANES];
  logic [LANES-1:0] valid;
  logic ready;
  logic [LANES-1:0][WORD_W-1:0] words;
  logic [LANES-1:0] word_valid;
  logic word_ready;
  logic [31:0] epoch;
  logic [1:0][31:0] counts;

  pcp_tb_clk #(
      .MAX_CYCLES(N_PAIRS * 12 + 2000)
  ) u_clk (
      .o_clk  (clk),
      .o_rst_n(clk_rst_n)
  );

  assign rst_n = clk_rst_n && tb_rst_n;

  pcp_listmode_fmt dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_items     (items),
      .i_valid     (valid),
      .o_ready     (ready),
      .o_words     (words),
      .o_word_valid(word_valid),
      .i_word_ready(word_ready),
      .o_epoch     (epoch),
      .o_counts    (counts)
  );

  // word model
  logic [63:0] expected[$];
  longint unsigned model_epoch, model_prompts, model_delayeds;
  longint unsigned epoch_prompts, epoch_delayeds;
  longint unsigned sum_epoch_prompts, sum_epoch_delayeds;
  int unsigned n_words, n_epochs;
  int unsigned ready_percent;

  function automatic logic [63:0] model_word(item_t it);
    logic [63:0] w;
    w = '0;
    case (it.kind)
      ITEM_PROMPT, ITEM_DELAYED: begin
        w[63:60] = (it.kind == ITEM_PROMPT) ? 4'd1 : 4'd2;
        w[59:45] = it.crystal_a;
        w[44:30] = it.crystal_b;
        w[29:17] = it.tof;
        w[16:11] = it.gate;
        w[10:0]  = it.beat[10:0];
      end
      ITEM_TIME_MARK: begin
        w[63:60] = 4'd3;
        w[48] = it.flag;
        w[47:0] = it.stamp;
      end
      ITEM_RWAVE: begin
        w[63:60] = 4'd4;
        w[59] = it.flag;
        w[58:48] = it.beat[10:0];
        w[47:0] = it.stamp;
      end
      ITEM_VERDICT: begin
        w[63:60] = 4'd5;
        w[59:58] = it.code[1:0];
        w[57:34] = it.value[23:0];
        w[31:0]  = it.beat;
      end
      ITEM_STALE, ITEM_RECOVER: begin
        w[63:60] = (it.kind == ITEM_STALE) ? 4'd8 : 4'd9;
        w[59:56] = it.sector;
        w[47:0]  = it.stamp;
      end
      ITEM_LOSS: begin
        w[63:60] = 4'd10;
        w[59:56] = it.code;
        w[55:52] = it.sector;
        w[31:0]  = it.value;
      end
      default: w = '0;
    endcase
    return w;
  endfunction

  task automatic model_item(item_t it);
    logic [63:0] w;
    if (it.kind == ITEM_EPOCH) begin
      model_epoch++;
      w = '0;
      w[63:60] = 4'd6;
      w[59:58] = it.code[1:0];
      w[31:0] = model_epoch[31:0];
      expected.push_back(w);
      w = '0;
      w[63:60] = 4'd7;
      w[59:30] = epoch_prompts[29:0];
      w[29:0] = epoch_delayeds[29:0];
      expected.push_back(w);
      epoch_prompts  = 0;
      epoch_delayeds = 0;
      n_epochs++;
    end else begin
      expected.push_back(model_word(it));
      if (it.kind == ITEM_PROMPT) begin
        model_prompts++;
        epoch_prompts++;
      end
      if (it.kind == ITEM_DELAYED) begin
        model_delayeds++;
        epoch_delayeds++;
      end
    end
  endtask

  function automatic item_t random_item();
    item_t it;
    int unsigned pick;
    it   = '0;
    pick = $urandom_range(99);
    if (pick < EPOCH_PERCENT) begin
      it.kind = ITEM_EPOCH;
      it.code = 4'($urandom_range(1, 2));
      return it;
    end
    // all fields random, so the layout must drop the unused ones
    it.tag = 1'($urandom);
    it.stamp = {$urandom, $urandom};
    it.crystal_a = 15'($urandom);
    it.crystal_b = 15'($urandom);
    it.energy = 12'($urandom);
    it.tof = 13'($urandom);
    it.gate = 6'($urandom);
    it.beat = $urandom;
    it.flag = 1'($urandom);
    it.sector = 4'($urandom);
    it.code = 4'($urandom);
    it.value = $urandom;
    pick = $urandom_range(99);
    if (pick < 35) it.kind = ITEM_PROMPT;
    else if (pick < 60) it.kind = ITEM_DELAYED;
    else if (pick < 68) it.kind = ITEM_TIME_MARK;
    else if (pick < 74) it.kind = ITEM_STALE;
    else if (pick < 80) it.kind = ITEM_RECOVER;
    else if (pick < 86) it.kind = ITEM_LOSS;
    else if (pick < 92) it.kind = ITEM_RWAVE;
    else it.kind = ITEM_VERDICT;
    if (it.kind == ITEM_VERDICT || it.kind == ITEM_LOSS) begin
      // only defined codes reach the formatter
      it.code = (it.kind == ITEM_VERDICT) ? 4'($urandom_range(3)) : 4'($urandom_range(10));
    end
    return it;
  endfunction

  task automatic model_reset();
    expected.delete();
    model_epoch = 0;
    model_prompts = 0;
    model_delayeds = 0;
    epoch_prompts = 0;
    epoch_delayeds = 0;
    sum_epoch_prompts = 0;
    sum_epoch_delayeds = 0;
  endtask

  // output checker
  logic checking;
  always @(posedge clk) begin
    if (rst_n && checking && word_ready) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (word_valid[lane]) begin
          if (expected.size() == 0) begin
            check(0, $sformatf("unexpected word %h", words[lane]));
          end else begin
            logic [63:0] exp;
            exp = expected.pop_front();
            check(words[lane] === exp, $sformatf(
                  "word %0d lane %0d: got %h expected %h", n_words, lane, words[lane], exp));
            if (words[lane][63:60] == 4'd7) begin
              sum_epoch_prompts += words[lane][59:30];
              sum_epoch_delayeds += words[lane][29:0];
            end
            n_words++;
          end
        end
      end
      check(!(word_valid[1] && !word_valid[0]), "lane 1 without lane 0");
    end
  end

  always @(posedge clk) begin
    word_ready <= ($urandom_range(99) < ready_percent);
  end

  task automatic drive(int unsigned n_pairs, int unsigned gap_percent);
    int unsigned sent = 0;
    while (sent < n_pairs) begin
      item_t a, b;
      logic two;
      a   = random_item();
      b   = random_item();
      two = ($urandom_range(99) < 70);
      items[0] <= a;
      items[1] <= two ? b : random_item();
      valid <= {two, 1'b1};
      @(posedge clk);
      while (!ready) @(posedge clk);
      model_item(a);
      if (two) model_item(b);
      sent++;
      valid <= '0;
      items[0] <= random_item();
      items[1] <= random_item();
      while ($urandom_range(99) < gap_percent) @(posedge clk);
    end
  endtask

  task automatic drain();
    int unsigned wait_cycles = 0;
    ready_percent = 100;
    while (expected.size() != 0 && wait_cycles < 1000) begin
      @(posedge clk);
      wait_cycles++;
    end
    repeat (4) @(posedge clk);
    check(expected.size() == 0, $sformatf("%0d words never came", expected.size()));
  endtask

  task automatic check_totals();
    check(epoch === model_epoch[31:0], $sformatf("epoch %0d expected %0d", epoch, model_epoch));
    check(counts[0] === model_prompts[31:0], $sformatf(
          "prompts %0d expected %0d", counts[0], model_prompts));
    check(counts[1] === model_delayeds[31:0], $sformatf(
          "delayeds %0d expected %0d", counts[1], model_delayeds));
    // per-epoch counts plus the open epoch add up to the totals
    check(sum_epoch_prompts + epoch_prompts == model_prompts, "epoch prompt counts do not sum");
    check(sum_epoch_delayeds + epoch_delayeds == model_delayeds, "epoch delayed counts do not sum");
  endtask

  initial begin
    tb_rst_n = 1'b1;
    valid = '0;
    items[0] = '0;
    items[1] = '0;
    checking = 1'b0;
    ready_percent = 100;
    n_words = 0;
    n_epochs = 0;
    model_reset();
    @(posedge clk_rst_n);
    @(posedge clk);
    checking = 1'b1;

    // directed: one of every kind, then both lanes EPOCH
    begin
      item_t it;
      for (int k = ITEM_PROMPT; k <= ITEM_EPOCH; k++) begin
        it = random_item();
        it.kind = item_kind_e'(k);
        if (k == ITEM_VERDICT) it.code = 4'd2;
        if (k == ITEM_LOSS) it.code = 4'd7;
        if (k == ITEM_EPOCH) it = '{kind: ITEM_EPOCH, code: 4'd1, default: '0};
        items[0] <= it;
        valid <= 2'b01;
        @(posedge clk);
        while (!ready) @(posedge clk);
        model_item(it);
        valid <= '0;
      end
      items[0] <= '{kind: ITEM_EPOCH, code: 4'd2, default: '0};
      items[1] <= '{kind: ITEM_EPOCH, code: 4'd1, default: '0};
      valid <= 2'b11;
      @(posedge clk);
      while (!ready) @(posedge clk);
      model_item('{kind: ITEM_EPOCH, code: 4'd2, default: '0});
      model_item('{kind: ITEM_EPOCH, code: 4'd1, default: '0});
      valid <= '0;
      drain();
      check_totals();
    end

    // random traffic at full rate, then with backpressure
    drive(N_PAIRS / 3, 0);
    drain();
    check_totals();
    ready_percent = 40;
    drive(N_PAIRS / 3, 20);
    drain();
    check_totals();

    // reset in mid-traffic
    ready_percent = 60;
    fork
      drive(200, 10);
      begin
        repeat (150) @(posedge clk);
        tb_rst_n <= 1'b0;
      end
    join_any
    disable fork;
    valid <= '0;
    checking = 1'b0;
    repeat (3) @(posedge clk);
    tb_rst_n <= 1'b1;
    model_reset();
    @(posedge clk);
    check(epoch == 0 && counts[0] == 0 && counts[1] == 0 && word_valid == '0,
          "state not cleared by reset");
    checking = 1'b1;
    ready_percent = 70;
    drive(N_PAIRS / 3, 5);
    drain();
    check_totals();

    $display("%0d words checked, %0d epochs", n_words, n_epochs);
    finish(N_PAIRS);
  end

endmodule
