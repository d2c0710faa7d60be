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
  localparam int OUT_W = LANES * WORD_W + LANES;
  localparam int OUT_DEPTH = 2;
  localparam int MAX_WORDS = 4;
  localparam int EPOCH_COUNT_W = 30;
  localparam int WORD_CW = 3;

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [EPOCH_COUNT_W-1:0] epoch_count_t;
  typedef logic [1:0] increment_t;

  // a pair taken from the input, with what its words need
  typedef struct packed {
    item_t [LANES-1:0]  item;
    logic [LANES-1:0]   present;
    logic [LANES-1:0]   epoch;
    logic [LANES-1:0]   prompt;
    logic [LANES-1:0]   delayed;
    logic [WORD_CW-1:0] count;
  } pair_t;

  logic pair_push;
  logic pair_full;
  logic pair_pop;
  logic pair_empty;
  logic [PAIR_W-1:0] pair_data_in;
  logic [PAIR_W-1:0] pair_data;
  logic [$clog2(PAIR_DEPTH+1)-1:0] pair_count;
  logic out_push;
  logic out_full;
  logic out_pop;
  logic out_empty;
  logic [OUT_W-1:0] out_data_in;
  logic [OUT_W-1:0] out_data;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;
  logic unused_bits;

  pair_t pair_nxt;
  pair_t pair_r;
  logic pair_valid_r;
  logic pair_done;
  logic part_r;

  // running counts, each kept beside the value one above it (and the epoch
  // also two above), so the words take no sum
  logic [31:0] epoch_r[3];
  epoch_count_t epoch_prompts_r[2];
  epoch_count_t epoch_delayeds_r[2];
  logic [31:0] prompts_r;
  logic [31:0] delayeds_r;
  increment_t prompts_add_r;
  increment_t delayeds_add_r;

  word_t list[MAX_WORDS];
  word_t words_out[LANES];
  logic [LANES-1:0] words_valid;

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

  // pair decode
  always_comb begin
    pair_nxt.present = {pair_data[2*ITEM_W], 1'b1};
    pair_nxt.item[0] = pair_data[ITEM_W-1:0];
    pair_nxt.item[1] = pair_data[2*ITEM_W-1:ITEM_W];
    pair_nxt.count   = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      pair_nxt.epoch[lane] = pair_nxt.present[lane] && (pair_nxt.item[lane].kind == ITEM_EPOCH);
      pair_nxt.prompt[lane] = pair_nxt.present[lane] && (pair_nxt.item[lane].kind == ITEM_PROMPT);
      pair_nxt.delayed[lane] = pair_nxt.present[lane] && (pair_nxt.item[lane].kind == ITEM_DELAYED);
      if (pair_nxt.epoch[lane]) begin
        pair_nxt.count = pair_nxt.count + WORD_CW'(2);
      end else if (pair_nxt.present[lane] && (pair_nxt.item[lane].kind != ITEM_SINGLE)) begin
        pair_nxt.count = pair_nxt.count + WORD_CW'(1);
      end
    end
  end

  assign pair_pop  = !pair_empty && (!pair_valid_r || pair_done);

  // two words a clock, a second clock for pairs of three or four
  assign pair_done = pair_valid_r && !out_full && (part_r || (pair_r.count <= WORD_CW'(2)));

  // words of the pair
  // An epoch marker numbers the epoch it opens, and its counts word closes the
  // epoch before it, with the coincidences of lane 0 when the marker is in lane 1.
  always_comb begin
    logic [LANES-1:0][31:0] marker_epoch;
    logic [LANES-1:0][EPOCH_COUNT_W-1:0] closed_prompts;
    logic [LANES-1:0][EPOCH_COUNT_W-1:0] closed_delayeds;
    logic [WORD_CW-1:0] filled;
    epoch_word_t marker;
    epoch_counts_word_t counts;
    marker_epoch[0] = epoch_r[1];
    marker_epoch[1] = pair_r.epoch[0] ? epoch_r[2] : epoch_r[1];
    closed_prompts[0] = epoch_prompts_r[0];
    closed_delayeds[0] = epoch_delayeds_r[0];
    closed_prompts[1] = pair_r.prompt[0] ? epoch_prompts_r[1] : epoch_prompts_r[0];
    closed_delayeds[1] = pair_r.delayed[0] ? epoch_delayeds_r[1] : epoch_delayeds_r[0];
    if (pair_r.epoch[0]) begin
      closed_prompts[1]  = '0;
      closed_delayeds[1] = '0;
    end
    for (int i = 0; i < MAX_WORDS; i++) begin
      list[i] = '0;
    end
    filled = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      marker = '0;
      counts = '0;
      if (pair_r.epoch[lane]) begin
        marker.word_type = WORD_EPOCH;
        marker.epoch_class = epoch_class_e'(pair_r.item[lane].code[1:0]);
        marker.epoch = marker_epoch[lane];
        counts.word_type = WORD_EPOCH_COUNTS;
        counts.prompts = closed_prompts[lane];
        counts.delayeds = closed_delayeds[lane];
        list[filled[1:0]] = marker;
        list[filled[1:0]+1'b1] = counts;
        filled = filled + WORD_CW'(2);
      end else if (pair_r.present[lane] && (pair_r.item[lane].kind != ITEM_SINGLE)) begin
        list[filled[1:0]] = single_word(pair_r.item[lane]);
        filled = filled + WORD_CW'(1);
      end
    end
    words_out[0]   = part_r ? list[2] : list[0];
    words_out[1]   = part_r ? list[3] : list[1];
    words_valid[0] = 1'b1;
    words_valid[1] = part_r ? (pair_r.count == WORD_CW'(4)) : (pair_r.count >= WORD_CW'(2));
  end

  assign out_push = pair_valid_r && !out_full && (pair_r.count != '0);
  assign out_data_in = {words_valid, words_out[1], words_out[0]};

  pcp_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_words (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (out_push),
      .i_data (out_data_in),
      .o_full (out_full),
      .i_pop  (out_pop),
      .o_data (out_data),
      .o_empty(out_empty),
      .o_count(out_count)
  );

  assign out_pop = i_word_ready && !out_empty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_valid_r <= 1'b0;
      part_r <= 1'b0;
    end else begin
      if (pair_pop) begin
        pair_valid_r <= 1'b1;
      end else if (pair_done) begin
        pair_valid_r <= 1'b0;
      end
      if (pair_done) begin
        part_r <= 1'b0;
      end else if (pair_valid_r && !out_full) begin
        part_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pair_pop) begin
      pair_r <= pair_nxt;
    end
  end

  // counts after the pair
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r[0] <= 32'd0;
      epoch_r[1] <= 32'd1;
      epoch_r[2] <= 32'd2;
      epoch_prompts_r[0] <= '0;
      epoch_prompts_r[1] <= epoch_count_t'(1);
      epoch_delayeds_r[0] <= '0;
      epoch_delayeds_r[1] <= epoch_count_t'(1);
      prompts_add_r <= '0;
      delayeds_add_r <= '0;
      prompts_r <= '0;
      delayeds_r <= '0;
    end else begin
      prompts_add_r  <= '0;
      delayeds_add_r <= '0;
      if (pair_done) begin
        increment_t epochs;
        increment_t prompts;
        increment_t delayeds;
        epochs   = {pair_r.epoch[0] && pair_r.epoch[1], pair_r.epoch[0] ^ pair_r.epoch[1]};
        prompts  = {pair_r.prompt[0] && pair_r.prompt[1], pair_r.prompt[0] ^ pair_r.prompt[1]};
        delayeds = {pair_r.delayed[0] && pair_r.delayed[1], pair_r.delayed[0] ^ pair_r.delayed[1]};
        for (int i = 0; i < 3; i++) begin
          epoch_r[i] <= epoch_r[i] + 32'(epochs);
        end
        for (int i = 0; i < 2; i++) begin
          if (pair_r.epoch[1]) begin
            epoch_prompts_r[i]  <= epoch_count_t'(i);
            epoch_delayeds_r[i] <= epoch_count_t'(i);
          end else if (pair_r.epoch[0]) begin
            epoch_prompts_r[i]  <= epoch_count_t'(i) + epoch_count_t'(pair_r.prompt[1]);
            epoch_delayeds_r[i] <= epoch_count_t'(i) + epoch_count_t'(pair_r.delayed[1]);
          end else begin
            epoch_prompts_r[i]  <= epoch_prompts_r[i] + epoch_count_t'(prompts);
            epoch_delayeds_r[i] <= epoch_delayeds_r[i] + epoch_count_t'(delayeds);
          end
        end
        prompts_add_r  <= prompts;
        delayeds_add_r <= delayeds;
      end
      // the formatted counts take their increments a clock later
      prompts_r  <= prompts_r + 32'(prompts_add_r);
      delayeds_r <= delayeds_r + 32'(delayeds_add_r);
    end
  end

  assign unused_bits = ^{pair_count, out_count};

  assign o_words[0] = out_data[WORD_W-1:0];
  assign o_words[1] = out_data[2*WORD_W-1:WORD_W];
  assign o_word_valid = out_empty ? '0 : out_data[OUT_W-1:LANES*WORD_W];
  assign o_epoch = epoch_r[0];
  assign o_counts[0] = prompts_r;
  assign o_counts[1] = delayeds_r;

`ifndef SYNTHESIS
  a_lane1_with_lane0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_word_valid[1] |-> o_word_valid[0])
  else $error("pcp_listmode_fmt: word lane 1 without lane 0");

  a_words_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n && o_word_valid[0] && !i_word_ready |=> $stable(
      o_words
  ) && $stable(
      o_word_valid
  ))
  else $error("pcp_listmode_fmt: words changed under backpressure");
`endif

endmodule
