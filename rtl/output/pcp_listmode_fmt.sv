module pcp_listmode_fmt
  import pcp_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  item_t                         i_items     [LANES],
    input  logic  [LANES-1:0]             i_valid,
    output logic                          o_ready,
    output logic  [LANES-1:0][WORD_W-1:0] o_words,
    output logic  [LANES-1:0]             o_word_valid,
    input  logic                          i_word_ready,
    output logic  [     31:0]             o_epoch,
    output logic  [      1:0][      31:0] o_counts
);

  localparam int ITEM_W = $bits(item_t);
  localparam int PAIR_W = 2 * ITEM_W + 1;
  localparam int PAIR_DEPTH = 2;
  localparam int MAX_WORDS = 4;
  localparam int EPOCH_COUNT_W = 30;
  localparam int WORD_CW = 3;

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [EPOCH_COUNT_W-1:0] epoch_count_t;

  logic pair_push;
  logic pair_full;
  logic pair_pop;
  logic pair_empty;
  logic [PAIR_W-1:0] pair_data_in;
  logic [PAIR_W-1:0] pair_data;
  logic [$clog2(PAIR_DEPTH+1)-1:0] pair_count;
  logic unused_bits;
  item_t item[LANES];
  logic [LANES-1:0] item_valid;

  logic part_r, part_nxt;
  logic [31:0] epoch_r, epoch_nxt;
  epoch_count_t epoch_prompts_r, epoch_prompts_nxt;
  epoch_count_t epoch_delayeds_r, epoch_delayeds_nxt;
  logic [31:0] prompts_r, prompts_nxt;
  logic [31:0] delayeds_r, delayeds_nxt;
  word_t words_r[LANES], words_nxt[LANES];
  logic [LANES-1:0] word_valid_r, word_valid_nxt;

  word_t list[MAX_WORDS];
  logic [WORD_CW-1:0] list_count;
  logic advance;

  // the word builders take whole items and use the fields of one kind
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic word_t coinc_word(item_t source, word_type_e word_type);
    coinc_word_t word;
    word = '0;
    word.word_type = word_type;
    word.crystal_a = source.crystal_a;
    word.crystal_b = source.crystal_b;
    word.tof = source.tof;
    word.gate = source.gate;
    word.beat_low = source.beat[10:0];
    return word;
  endfunction

  function automatic word_t single_word(item_t source);
    word_t result;
    result = '0;
    unique case (source.kind)
      ITEM_PROMPT: result = coinc_word(source, WORD_PROMPT);
      ITEM_DELAYED: result = coinc_word(source, WORD_DELAYED);
      ITEM_TIME_MARK: begin
        time_mark_word_t word;
        word = '0;
        word.word_type = WORD_TIME_MARK;
        word.commit = source.flag;
        word.stamp = source.stamp;
        result = word;
      end
      ITEM_RWAVE: begin
        rwave_word_t word;
        word = '0;
        word.word_type = WORD_RWAVE;
        word.late = source.flag;
        word.beat_low = source.beat[10:0];
        word.r_time = source.stamp;
        result = word;
      end
      ITEM_VERDICT: begin
        verdict_word_t word;
        word = '0;
        word.word_type = WORD_VERDICT;
        word.verdict = verdict_e'(source.code[1:0]);
        word.rr = source.value[COARSE_W-1:0];
        word.beat = source.beat;
        result = word;
      end
      ITEM_STALE, ITEM_RECOVER: begin
        sector_word_t word;
        word = '0;
        word.word_type = (source.kind == ITEM_STALE) ? WORD_STALE : WORD_RECOVER;
        word.sector = source.sector;
        word.stamp = source.stamp;
        result = word;
      end
      ITEM_LOSS: begin
        loss_word_t word;
        word = '0;
        word.word_type = WORD_LOSS;
        word.cause = loss_cause_e'(source.code);
        word.sector = source.sector;
        word.count = source.value;
        result = word;
      end
      default: result = '0;
    endcase
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // input pairs
  assign pair_push = i_valid[0] && !pair_full;
  assign pair_data_in = {i_valid[1], i_items[1], i_items[0]};

  pcp_fifo #(
      .WIDTH(PAIR_W),
      .DEPTH(PAIR_DEPTH)
  ) u_pairs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (pair_push),
      .i_data (pair_data_in),
      .o_full (pair_full),
      .i_pop  (pair_pop),
      .o_data (pair_data),
      .o_empty(pair_empty),
      .o_count(pair_count)
  );

  assign o_ready = !pair_full;
  assign item[0] = pair_data[ITEM_W-1:0];
  assign item[1] = pair_data[2*ITEM_W-1:ITEM_W];
  assign item_valid = {pair_data[2*ITEM_W], !pair_empty} & {!pair_empty, 1'b1};
  assign advance = i_word_ready || !word_valid_r[0];

  // words of the pair and the counts after it
  always_comb begin
    logic [31:0] epoch;
    epoch_count_t epoch_prompts;
    epoch_count_t epoch_delayeds;
    logic [31:0] prompts;
    logic [31:0] delayeds;
    epoch_word_t marker;
    epoch_counts_word_t counts;
    epoch = epoch_r;
    epoch_prompts = epoch_prompts_r;
    epoch_delayeds = epoch_delayeds_r;
    prompts = prompts_r;
    delayeds = delayeds_r;
    marker = '0;
    counts = '0;
    list_count = '0;
    for (int i = 0; i < MAX_WORDS; i++) begin
      list[i] = '0;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (item_valid[lane]) begin
        if (item[lane].kind == ITEM_EPOCH) begin
          epoch = epoch + 1'b1;
          marker = '0;
          marker.word_type = WORD_EPOCH;
          marker.epoch_class = epoch_class_e'(item[lane].code[1:0]);
          marker.epoch = epoch;
          counts = '0;
          counts.word_type = WORD_EPOCH_COUNTS;
          counts.prompts = epoch_prompts;
          counts.delayeds = epoch_delayeds;
          list[list_count[1:0]] = marker;
          list[list_count[1:0]+1'b1] = counts;
          list_count = list_count + WORD_CW'(2);
          epoch_prompts = '0;
          epoch_delayeds = '0;
        end else if (item[lane].kind != ITEM_SINGLE) begin
          list[list_count[1:0]] = single_word(item[lane]);
          list_count = list_count + 1'b1;
          if (item[lane].kind == ITEM_PROMPT) begin
            epoch_prompts = epoch_prompts + 1'b1;
            prompts = prompts + 1'b1;
          end
          if (item[lane].kind == ITEM_DELAYED) begin
            epoch_delayeds = epoch_delayeds + 1'b1;
            delayeds = delayeds + 1'b1;
          end
        end
      end
    end
    epoch_nxt = epoch;
    epoch_prompts_nxt = epoch_prompts;
    epoch_delayeds_nxt = epoch_delayeds;
    prompts_nxt = prompts;
    delayeds_nxt = delayeds;
  end

  // two words a clock, a second clock for pairs of three or four
  always_comb begin
    logic [WORD_CW-1:0] first;
    logic [WORD_CW-1:0] left;
    first = part_r ? WORD_CW'(2) : '0;
    left = list_count - first;
    words_nxt = words_r;
    word_valid_nxt = word_valid_r;
    part_nxt = part_r;
    pair_pop = 1'b0;
    if (advance) begin
      word_valid_nxt = '0;
      if (!pair_empty) begin
        words_nxt[0] = list[first[1:0]];
        words_nxt[1] = list[first[1:0]+1'b1];
        word_valid_nxt[0] = (left != '0);
        word_valid_nxt[1] = (left > WORD_CW'(1));
        if (left > WORD_CW'(2)) begin
          part_nxt = 1'b1;
        end else begin
          part_nxt = 1'b0;
          pair_pop = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      part_r <= 1'b0;
      epoch_r <= '0;
      epoch_prompts_r <= '0;
      epoch_delayeds_r <= '0;
      prompts_r <= '0;
      delayeds_r <= '0;
      words_r[0] <= '0;
      words_r[1] <= '0;
      word_valid_r <= '0;
    end else begin
      part_r <= part_nxt;
      words_r <= words_nxt;
      word_valid_r <= word_valid_nxt;
      if (pair_pop) begin
        epoch_r <= epoch_nxt;
        epoch_prompts_r <= epoch_prompts_nxt;
        epoch_delayeds_r <= epoch_delayeds_nxt;
        prompts_r <= prompts_nxt;
        delayeds_r <= delayeds_nxt;
      end
    end
  end

  assign unused_bits = ^pair_count;

  assign o_words[0] = words_r[0];
  assign o_words[1] = words_r[1];
  assign o_word_valid = word_valid_r;
  assign o_epoch = epoch_r;
  assign o_counts[0] = prompts_r;
  assign o_counts[1] = delayeds_r;

`ifndef SYNTHESIS
  a_lane1_with_lane0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_word_valid[1] |-> o_word_valid[0])
  else $error("pcp_listmode_fmt: word lane 1 without lane 0");

  a_words_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_word_valid[0] && !i_word_ready |=> $stable(
      o_words
  ) && $stable(
      o_word_valid
  ))
  else $error("pcp_listmode_fmt: words changed under backpressure");
`endif

endmodule
