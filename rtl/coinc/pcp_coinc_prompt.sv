module pcp_coinc_prompt
  import pcp_pkg::*;
  import pcp_coinc_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  item_t                             i_items        [LANES],
    input  logic     [ LANES-1:0]             i_valid,
    output logic                              o_ready,
    input  pairing_t                          i_settings     [    2],
    input  time_t                             i_horizon,
    input  logic                              i_slot_room,
    input  logic     [       2:0]             i_hand_count,
    output logic                              o_in_empty,
    output match_t                            o_lanes        [LANES],
    output logic     [ LANES-1:0]             o_lane_valid,
    output seq_t                              o_alloc_seq,
    output logic     [       1:0]             o_alloc,
    output time_t                             o_alloc_stamp  [    2],
    output crystal_t                          o_alloc_crystal[    2],
    output logic     [       1:0]             o_alloc_tag,
    output logic     [PROMPT_N:0]             o_close,
    output seq_t     [PROMPT_N:0]             o_close_seq,
    output score_t   [PROMPT_N:0]             o_close_score,
    output seq_t                              o_release,
    output logic     [       1:0]             o_open_tags,
    output logic     [       1:0][FULL_W-1:0] o_window_full
);

  localparam int IN_CW = $clog2(IN_DEPTH + 1);
  localparam int STREAM_W = $bits(stream_t);
  localparam int OPEN_W = $bits(open_t);
  localparam int SCORE_W = $bits(score_t);
  localparam int HIGH_W = TIME_W - WINDOW_W;
  localparam int HALF_W = TIME_W / 2;
  // list positions, then lane 0 and lane 1 of the list update
  localparam int SOURCE_N = OPEN_MAX + 2;
  // the sources, then lane 0 of the compares as an earlier partner of lane 1
  localparam int CAND_N = SOURCE_N + 1;

  logic [1:0] in_push;
  logic [STREAM_W-1:0] in_data[2];
  logic [1:0] in_pop;
  logic [STREAM_W-1:0] in_head[2];
  logic [IN_CW-1:0] in_count;
  stream_t head[LANES];
  logic [1:0] take;
  logic advance;

  // compare stage
  stream_t compare_r[LANES];
  logic [HIGH_W-1:0] compare_previous_r[LANES];
  logic [WINDOW_W:0] compare_end_r[LANES];
  logic [1:0][MAX_SECTORS-1:0] compare_pass_r[LANES];
  logic [LANES-1:0] compare_valid_r;
  time_t horizon_r;

  // list update stage
  prompt_lane_t lane_r[LANES];
  prompt_lane_t lane_nxt[LANES];
  prompt_lane_t lane_compare[LANES];
  open_t lane_open[LANES];
  score_t update_r[OPEN_MAX];
  score_t update_nxt[OPEN_MAX];
  logic [OPEN_MAX-1:0] remove_r, remove_nxt;
  logic remove_first_r, remove_first_nxt;
  logic bound_r, bound_nxt;
  logic steady_r;

  // horizon against each window, in two clocks
  logic [OPEN_MAX-1:0] horizon_borrow_r, horizon_borrow_nxt;
  logic [OPEN_MAX-1:0] horizon_middle_r, horizon_middle_nxt;
  logic [WINDOW_W-1:0] horizon_low_r  [OPEN_MAX];
  logic [WINDOW_W-1:0] horizon_low_nxt[OPEN_MAX];
  logic [OPEN_MAX-1:0][1:0] horizon_sign_r, horizon_sign_nxt;
  logic [OPEN_MAX-1:0][1:0] horizon_far_r, horizon_far_nxt;
  logic [OPEN_MAX-1:0] horizon_past_r, horizon_past_nxt;

  // compare results by source, before the list moves, for a dropped and a
  // kept lane 0
  logic [LANES-1:0] kept;
  score_t update_source[2][SOURCE_N];
  logic [1:0][SOURCE_N-1:0] remove_source;
  logic [1:0][LANES-1:0][SOURCE_N-1:0] partner_source;
  logic [LANES-1:0][SOURCE_N-1:0] pass_source;

  // windows that hold OPEN_MAX later singles as the list update leaves them, and
  // those that the update closes
  logic [SOURCE_N-1:0] full_source;
  logic [OPEN_MAX-1:0] list_closing;

  open_t list_r[OPEN_MAX];
  open_t list_nxt[OPEN_MAX];
  logic [OPEN_MAX-1:0] list_valid_r, list_valid_nxt;
  logic list_en;
  logic [SOURCE_N-1:0] keep;
  logic [OPEN_MAX-1:0][SOURCE_N-1:0] select;
  seq_t alloc_r, alloc_nxt;

  // final state on its way to the ring
  logic [PROMPT_N:0] close_r, close_nxt;
  seq_t [PROMPT_N:0] close_seq_r, close_seq_nxt;
  score_t [PROMPT_N:0] close_score_r, close_score_nxt;
  seq_t release_r;
  logic [1:0] close_tags_r, close_tags_nxt;

  // b lies in the window from a to a + W for a at or before b; the window end
  // is kept as its low bits and the carry into the high part, and previous is
  // the high part of b less one, so high parts are only tested for equality
  function automatic logic window_holds(time_t a, logic [WINDOW_W:0] end_low, time_t b,
                                        logic [HIGH_W-1:0] previous);
    logic [HIGH_W-1:0] start;
    logic same;
    logic low_in;
    start  = HIGH_W'(a >> WINDOW_W);
    same   = b[TIME_W-1:WINDOW_W] == start;
    low_in = !above(16'(b[WINDOW_W-1:0]), 16'(end_low[WINDOW_W-1:0]));
    if (end_low[WINDOW_W]) return same || (previous == start && low_in);
    return same && low_in;
  endfunction

  // less one in two halves with the borrow selected, which keeps the chain
  // after the queue read short
  function automatic logic [HIGH_W-1:0] high_less_one(logic [HIGH_W-1:0] high);
    localparam int LOW_HALF = HIGH_W / 2;
    logic [LOW_HALF-1:0] low;
    logic [HIGH_W-LOW_HALF-1:0] upper;
    low   = high[LOW_HALF-1:0] - 1'b1;
    upper = high[HIGH_W-1:LOW_HALF];
    if (high[LOW_HALF-1:0] == '0) upper = upper - 1'b1;
    return {upper, low};
  endfunction

  // the later partners of one clock, against the running score
  function automatic score_t merge_score(score_t score, score_t update);
    score_t merged;
    merged = score;
    merged.mult = mult_add(score.mult, update.mult);
    if (update.best_valid && (!score.best_valid || above(
            16'(update.best_sum), 16'(score.best_sum)
        ))) begin
      merged.best_valid = 1'b1;
      merged.best_sum = update.best_sum;
      merged.best = update.best;
    end
    return merged;
  endfunction

  // input queue
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      stream_t entry;
      entry.kind = i_items[i].kind;
      entry.tag = i_items[i].tag;
      entry.stamp = i_items[i].stamp;
      entry.sector = i_items[i].sector;
      entry.crystal = i_items[i].crystal_a;
      entry.energy = i_items[i].energy;
      entry.flag = i_items[i].flag;
      entry.code = i_items[i].code;
      entry.value = i_items[i].value;
      in_data[i] = entry;
    end
    in_push = o_ready ? {i_valid[0] && i_valid[1], i_valid[0]} : 2'b00;
  end

  assign o_ready = in_count <= IN_CW'(IN_DEPTH - 2);

  pcp_coinc_fifo2 #(
      .WIDTH(STREAM_W),
      .DEPTH(IN_DEPTH)
  ) u_in (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_push     (in_push),
      .i_data     (in_data),
      .i_pop_count(in_pop),
      .o_data     (in_head),
      .o_count    (in_count)
  );

  // The whole match moves on a room test of registered counts only, made for
  // the lanes of the list update, which push into the hand-over queue and take
  // their slots in the same clock.
  assign advance = i_slot_room && (i_hand_count <= 3'(HAND_DEPTH - 2));
  assign take = advance ? {in_count >= IN_CW'(2), in_count != '0} : 2'b00;
  assign in_pop = {1'b0, take[0]} + {1'b0, take[1]};
  assign head[0] = stream_t'(in_head[0]);
  assign head[1] = stream_t'(in_head[1]);
  assign o_in_empty = in_count == '0 && compare_valid_r == '0 && !lane_r[0].taken &&
      !lane_r[1].taken;

  // lanes of the list update as windows
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      lane_open[l].stamp = lane_r[l].entry.stamp;
      lane_open[l].tag = lane_r[l].entry.tag;
      lane_open[l].sector = lane_r[l].entry.sector;
      lane_open[l].energy = lane_r[l].entry.energy;
      lane_open[l].end_low = lane_r[l].end_low;
      lane_open[l].seq = lane_r[l].seq;
      lane_open[l].later = lane_r[l].later;
      lane_open[l].score = lane_r[l].score;
    end
  end

  // compares of both lanes against the list as the list update leaves it
  always_comb begin
    open_t source[SOURCE_N];
    logic [SOURCE_N-1:0] source_valid;
    energy_t energy[CAND_N];
    seq_t seq[CAND_N];
    logic [LANES-1:0] single;
    logic [LANES-1:0][SOURCE_N-1:0] contained;
    logic [LANES-1:0][SOURCE_N-1:0] pass;
    logic [LANES-1:0][SOURCE_N-1:0] covered;
    sum_t sum[LANES][CAND_N];
    logic [CAND_N-1:0][CAND_N-1:0] beats;
    logic [CAND_N-1:0] eligible;
    logic [CAND_N-1:0] winner;
    logic [SOURCE_N-1:0] later_above;
    logic later_over_first;
    logic pair_inside;
    logic pair_pass;
    logic [4:0] count;
    logic [SOURCE_N-1:0] last_place;
    logic [SOURCE_N-1:0] staying;
    logic [SOURCE_N-1:0] open_in;
    logic [SOURCE_N-1:0] filled;
    logic [SOURCE_N-1:0] first_hit;
    logic [FULL_W-1:0] first_hits;
    logic [1:0] earlier_kept;
    seq_t base;
    score_t score;
    logic later_best;
    logic [1:0][SOURCE_N-1:0] later_open;
    logic [1:0][SOURCE_N-1:0] later_hit;
    logic [1:0][SOURCE_N-1:0] later_closed;
    logic [1:0] later_pair;
    logic [1:0] later_kept;
    logic [1:0][CAND_N-1:0] later_eligible;
    logic [1:0][CAND_N-1:0] later_winner;
    logic [4:0] later_count;
    score_t later_score[2];
    logic [FULL_W-1:0] later_full[2];
    logic pair_kept;

    for (int i = 0; i < OPEN_MAX; i++) source[i] = list_r[i];
    for (int l = 0; l < LANES; l++) source[OPEN_MAX+l] = lane_open[l];
    source_valid = {lane_r[1].kept, lane_r[0].kept, list_valid_r};

    earlier_kept = {1'b0, lane_r[0].kept} + {1'b0, lane_r[1].kept};
    base = alloc_r + seq_t'(earlier_kept);

    for (int j = 0; j < SOURCE_N; j++) begin
      energy[j] = source[j].energy;
      seq[j] = source[j].seq;
    end
    energy[SOURCE_N] = compare_r[0].energy;
    seq[SOURCE_N] = base;

    // window tests
    for (int l = 0; l < LANES; l++) begin
      single[l] = compare_valid_r[l] && compare_r[l].kind == ITEM_SINGLE;
      for (int j = 0; j < SOURCE_N; j++) begin
        contained[l][j] = window_holds(source[j].stamp, source[j].end_low, compare_r[l].stamp,
                                       compare_previous_r[l]);
        pass[l][j] = compare_pass_r[l][source[j].tag][source[j].sector];
        covered[l][j] = source_valid[j] && single[l] && contained[l][j];
      end
      for (int j = 0; j < CAND_N; j++) sum[l][j] = energy_sum(compare_r[l].energy, energy[j]);
    end
    pair_inside = window_holds(compare_r[0].stamp, compare_end_r[0], compare_r[1].stamp,
                               compare_previous_r[1]);
    pair_pass = compare_pass_r[1][compare_r[0].tag][compare_r[0].sector];

    // Full windows, from the taken count and the update of the list stage. Only
    // list windows can be full, since a lane's window has taken at most lane 1.
    full_source = '0;
    last_place = '0;
    staying = '1;
    for (int i = 0; i < OPEN_MAX; i++) begin
      logic [TAKEN_W:0] later;
      later = (TAKEN_W + 1)'(list_r[i].later) + (TAKEN_W + 1)'(update_r[i].mult);
      full_source[i] = later >= (TAKEN_W + 1)'(OPEN_MAX);
      last_place[i] = later == (TAKEN_W + 1)'(OPEN_MAX - 1);
      staying[i] = !list_closing[i];
    end

    // A single inside a full window does not take it, and the first one closes
    // it and counts it.
    open_in = covered[0] & ~full_source;
    filled = last_place & open_in;
    first_hit = covered[0] & full_source & staying;
    first_hits = FULL_W'(ones(16'(first_hit)));
    count = ones(16'(open_in));
    kept[0] = single[0] && count < 5'(OPEN_MAX);

    // Energy order of the candidates, shared by both lanes because the lane's
    // own energy is on both sides of every sum. On a tie the earlier wins.
    for (int j = 0; j < CAND_N; j++) begin
      beats[j][j] = 1'b1;
      for (int i = 0; i < j; i++) begin
        beats[j][i] = above(16'(energy[j]), 16'(energy[i]));
        beats[i][j] = !beats[j][i];
      end
    end
    for (int j = 0; j < SOURCE_N; j++) begin
      later_above[j] = above(16'(compare_r[1].energy), 16'(energy[j]));
    end
    later_over_first = above(16'(compare_r[1].energy), 16'(compare_r[0].energy));

    // Lane 1 is formed both for a dropped (0) and a kept (1) lane 0, because
    // lane 0 can take the last place of a window that lane 1 also lies in. The
    // keep of lane 0 picks one only where the results are registered.
    later_open[0] = covered[1] & ~full_source;
    later_open[1] = covered[1] & ~full_source & ~filled;
    later_hit[0] = covered[1] & full_source & ~covered[0] & staying;
    later_hit[1] = later_hit[0] | (covered[1] & filled & staying);
    later_closed[0] = full_source;
    later_closed[1] = full_source | filled;
    later_pair = {single[1] && pair_inside, 1'b0};
    for (int k = 0; k < 2; k++) begin
      later_count = ones(16'(later_open[k]));
      later_kept[k] = single[1] && (later_count < 5'(OPEN_MAX - 1) ||
          (later_count == 5'(OPEN_MAX - 1) && !later_pair[k]));
      later_full[k] = FULL_W'(single[1] && !later_kept[k]) + FULL_W'(ones(16'(later_hit[k])));

      // best earlier partner of lane 1
      later_eligible[k] = {later_pair[k] && pair_pass, later_open[k] & pass[1]};
      for (int j = 0; j < CAND_N; j++) begin
        later_winner[k][j] = later_eligible[k][j] && ((~later_eligible[k] | beats[j]) == '1);
      end
      later_count = later_count + 5'(later_pair[k]);
      later_score[k] = '0;
      later_score[k].mult = (later_count > 5'(3)) ? 2'd3 : 2'(later_count);
      later_score[k].best_valid = later_eligible[k] != '0;
      for (int j = 0; j < CAND_N; j++) begin
        if (later_winner[k][j]) begin
          later_score[k].best_sum = later_score[k].best_sum | sum[1][j];
          later_score[k].best = later_score[k].best | seq[j];
        end
      end
      partner_source[k][1] = later_kept[k] ? later_open[k] : '0;
    end
    partner_source[0][0] = '0;
    partner_source[1][0] = open_in;
    kept[1] = later_kept[kept[0]];
    pair_kept = single[1] && pair_inside && later_kept[1];

    // best earlier partner of lane 0
    eligible = {1'b0, open_in & pass[0]};
    for (int j = 0; j < CAND_N; j++) begin
      winner[j] = eligible[j] && ((~eligible | beats[j]) == '1);
    end
    score = '0;
    score.mult = (count > 5'(3)) ? 2'd3 : 2'(count);
    score.best_valid = eligible != '0;
    for (int j = 0; j < CAND_N; j++) begin
      if (winner[j]) begin
        score.best_sum = score.best_sum | sum[0][j];
        score.best = score.best | seq[j];
      end
    end

    // lane 1 as the later partner of lane 0
    later_best = kept[0] && pair_kept && pair_pass &&
        (!score.best_valid || (winner[SOURCE_N-1:0] & later_above) != '0);
    if (kept[0] && pair_kept) score.mult = mult_add(score.mult, 2'd1);
    if (later_best) begin
      score.best_valid = 1'b1;
      score.best_sum = sum[1][SOURCE_N];
      score.best = base + seq_t'(1'b1);
    end

    for (int l = 0; l < LANES; l++) begin
      lane_compare[l] = '0;
      lane_compare[l].entry = compare_r[l];
      lane_compare[l].taken = compare_valid_r[l];
      lane_compare[l].single = single[l];
      lane_compare[l].kept = kept[l];
      lane_compare[l].dropped = single[l] && !kept[l];
      lane_compare[l].end_low = compare_end_r[l];
      lane_compare[l].seq = (l == 0) ? base : base + seq_t'(kept[0]);
      pass_source[l] = pass[l];
    end
    lane_compare[0].score = score;
    lane_compare[1].score = later_score[kept[0]];
    lane_compare[1].partners[OPEN_MAX] = kept[0] && pair_kept;
    lane_compare[1].pass[OPEN_MAX] = pair_pass;
    lane_compare[0].later = TAKEN_W'(kept[0] && pair_kept);
    lane_compare[0].full = FULL_W'(single[0] && !kept[0]) + first_hits;
    lane_compare[1].full = later_full[kept[0]];

    // both lanes as later partners of each source
    for (int k = 0; k < 2; k++) begin
      for (int j = 0; j < SOURCE_N; j++) begin
        logic first;
        logic second;
        logic second_wins;
        first = partner_source[k][0][j] && pass[0][j];
        second = partner_source[k][1][j] && pass[1][j];
        second_wins = second && (!first || later_over_first);
        update_source[k][j].mult =
            2'({1'b0, partner_source[k][0][j]} + {1'b0, partner_source[k][1][j]});
        update_source[k][j].best_valid = first || second;
        update_source[k][j].best_sum = second_wins ? sum[1][j] : sum[0][j];
        update_source[k][j].best = second_wins ? base + seq_t'(k) : base;
      end
    end

    // A window is passed by the later single when that single is not in it.
    // This holds because the stream is in time order, and it saves the sign of
    // the full difference.
    remove_first_nxt = single[1] && !pair_inside;
    for (int k = 0; k < 2; k++) begin
      for (int j = 0; j < SOURCE_N; j++) begin
        remove_source[k][j] = single[1] ? !contained[1][j] || later_closed[k][j] :
            single[0] && (!contained[0][j] || full_source[j]);
      end
    end
  end

  // list update
  always_comb begin
    open_t cand[SOURCE_N];
    logic [SOURCE_N-1:0] cand_valid;
    logic [SOURCE_N-1:0] remove;
    logic [SOURCE_N-1:0] closing;
    logic single;
    logic [4:0] rank;
    logic [OPEN_W-1:0] bits;

    for (int i = 0; i < OPEN_MAX; i++) begin
      cand[i] = list_r[i];
      cand[i].later = list_r[i].later + TAKEN_W'(update_r[i].mult);
      cand[i].score = merge_score(list_r[i].score, update_r[i]);
    end
    for (int l = 0; l < LANES; l++) cand[OPEN_MAX+l] = lane_open[l];
    cand_valid = {lane_r[1].kept, lane_r[0].kept, list_valid_r};

    // The horizon closes windows only after two clocks in which no single waits
    // anywhere before the list and the list has not moved, because its compare
    // takes two clocks.
    single = lane_r[0].single || lane_r[1].single;
    remove = '0;
    remove[OPEN_MAX-1:0] = single ? remove_r : (bound_r ? horizon_past_r : '0);
    remove[OPEN_MAX] = remove_first_r;
    closing = cand_valid & remove;
    list_closing = closing[OPEN_MAX-1:0];
    keep = cand_valid & ~remove;
    list_en = advance || !single;

    // packed in merge order, so a window may leave from any position
    for (int j = 0; j < SOURCE_N; j++) begin
      rank = ones(16'(keep) & ((16'd1 << j) - 16'd1));
      for (int p = 0; p < OPEN_MAX; p++) select[p][j] = keep[j] && rank == 5'(p);
    end
    for (int p = 0; p < OPEN_MAX; p++) begin
      bits = '0;
      for (int j = 0; j < SOURCE_N; j++) bits = bits | ({OPEN_W{select[p][j]}} & cand[j]);
      list_nxt[p] = open_t'(bits);
      list_valid_nxt[p] = select[p] != '0;
    end

    alloc_nxt = alloc_r;
    if (advance) alloc_nxt = alloc_r + seq_t'(lane_r[0].kept) + seq_t'(lane_r[1].kept);

    close_nxt = list_en ? closing : '0;
    close_tags_nxt = '0;
    for (int j = 0; j < SOURCE_N; j++) begin
      close_seq_nxt[j]   = cand[j].seq;
      close_score_nxt[j] = cand[j].score;
      if (close_nxt[j]) close_tags_nxt[cand[j].tag] = 1'b1;
    end

    bound_nxt = in_count == '0 && compare_valid_r == '0 && !single && closing == '0;
  end

  // horizon less window start, as a low half and both choices of the high half
  always_comb begin
    for (int p = 0; p < OPEN_MAX; p++) begin
      logic [HALF_W:0] low;
      logic [1:0][HALF_W-1:0] high;
      low = {1'b0, horizon_r[HALF_W-1:0]} - {1'b0, list_r[p].stamp[HALF_W-1:0]};
      high[0] = horizon_r[TIME_W-1:HALF_W] - list_r[p].stamp[TIME_W-1:HALF_W];
      high[1] = horizon_r[TIME_W-1:HALF_W] + ~list_r[p].stamp[TIME_W-1:HALF_W];
      horizon_borrow_nxt[p] = low[HALF_W];
      horizon_middle_nxt[p] = low[HALF_W-1:WINDOW_W] != '0;
      horizon_low_nxt[p] = low[WINDOW_W-1:0];
      for (int i = 0; i < 2; i++) begin
        horizon_sign_nxt[p][i] = high[i][HALF_W-1];
        horizon_far_nxt[p][i]  = high[i][HALF_W-2:0] != '0;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < OPEN_MAX; p++) begin
      logic borrow;
      borrow = horizon_borrow_r[p];
      horizon_past_nxt[p] = !horizon_sign_r[p][borrow] && (horizon_far_r[p][borrow] ||
          horizon_middle_r[p] || above(16'(horizon_low_r[p]),
                                       16'(i_settings[list_r[p].tag].window)));
    end
  end

  // compare results follow their windows to the new list positions
  always_comb begin
    logic [1:0][SCORE_W-1:0] bits;
    logic [1:0] removed;
    logic [1:0] partnered;
    for (int p = 0; p < OPEN_MAX; p++) begin
      bits = '0;
      removed = '0;
      for (int k = 0; k < 2; k++) begin
        for (int j = 0; j < SOURCE_N; j++) begin
          bits[k] = bits[k] | ({SCORE_W{select[p][j]}} & update_source[k][j]);
          removed[k] = removed[k] | (select[p][j] && remove_source[k][j]);
        end
      end
      update_nxt[p] = score_t'(bits[kept[0]]);
      remove_nxt[p] = removed[kept[0]];
    end
    for (int l = 0; l < LANES; l++) begin
      lane_nxt[l] = lane_compare[l];
      for (int p = 0; p < OPEN_MAX; p++) begin
        for (int k = 0; k < 2; k++) partnered[k] = (select[p] & partner_source[k][l]) != '0;
        lane_nxt[l].partners[p] = partnered[kept[0]];
        lane_nxt[l].pass[p] = (select[p] & pass_source[l]) != '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      compare_valid_r <= '0;
      for (int l = 0; l < LANES; l++) begin
        lane_r[l].taken <= 1'b0;
        lane_r[l].single <= 1'b0;
        lane_r[l].kept <= 1'b0;
        lane_r[l].dropped <= 1'b0;
      end
      list_valid_r <= '0;
      alloc_r <= '0;
      bound_r <= 1'b0;
      steady_r <= 1'b0;
      close_r <= '0;
      close_tags_r <= '0;
    end else begin
      if (advance) begin
        compare_valid_r <= take;
        lane_r <= lane_nxt;
      end
      if (list_en) list_valid_r <= list_valid_nxt;
      alloc_r <= alloc_nxt;
      steady_r <= bound_nxt;
      bound_r <= bound_nxt && steady_r;
      close_r <= close_nxt;
      close_tags_r <= close_tags_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      compare_r <= head;
      for (int l = 0; l < LANES; l++) begin
        compare_previous_r[l] <= high_less_one(head[l].stamp[TIME_W-1:WINDOW_W]);
        compare_end_r[l] <= {1'b0, head[l].stamp[WINDOW_W-1:0]} +
            {1'b0, i_settings[head[l].tag].window};
        for (int t = 0; t < 2; t++) begin
          for (int x = 0; x < MAX_SECTORS; x++) begin
            compare_pass_r[l][t][x] <=
                pass_bit(i_settings[t].fov_mask, sector_t'(x), head[l].sector);
          end
        end
      end
      update_r <= update_nxt;
      remove_r <= remove_nxt;
      remove_first_r <= remove_first_nxt;
    end
    if (list_en) list_r <= list_nxt;
    horizon_borrow_r <= horizon_borrow_nxt;
    horizon_middle_r <= horizon_middle_nxt;
    horizon_low_r <= horizon_low_nxt;
    horizon_sign_r <= horizon_sign_nxt;
    horizon_far_r <= horizon_far_nxt;
    horizon_past_r <= horizon_past_nxt;
    horizon_r <= i_horizon;
    close_seq_r <= close_seq_nxt;
    close_score_r <= close_score_nxt;
    release_r <= alloc_nxt;
  end

  // lanes to the hand-over queue and slots to the ring
  always_comb begin
    int slot;
    slot = 0;
    o_alloc = '0;
    o_alloc_stamp[0] = lane_r[0].entry.stamp;
    o_alloc_stamp[1] = lane_r[1].entry.stamp;
    o_alloc_crystal[0] = lane_r[0].entry.crystal;
    o_alloc_crystal[1] = lane_r[1].entry.crystal;
    o_alloc_tag = '0;
    for (int l = 0; l < LANES; l++) begin
      o_lanes[l] = '0;
      o_lanes[l].entry = lane_r[l].entry;
      o_lanes[l].single = lane_r[l].kept;
      o_lanes[l].dropped = lane_r[l].dropped;
      o_lanes[l].full = lane_r[l].full;
      o_lanes[l].seq = lane_r[l].seq;
      o_lanes[l].partners = lane_r[l].partners;
      o_lanes[l].pass = lane_r[l].pass;
      for (int p = 0; p < OPEN_MAX; p++) o_lanes[l].partner_seq[p] = list_r[p].seq;
      o_lanes[l].partner_seq[OPEN_MAX] = lane_r[0].seq;
      o_lane_valid[l] = advance && lane_r[l].taken;
      o_window_full[l] = (advance && lane_r[l].taken) ? lane_r[l].full : '0;
      if (advance && lane_r[l].kept) begin
        o_alloc[slot] = 1'b1;
        o_alloc_stamp[slot] = lane_r[l].entry.stamp;
        o_alloc_crystal[slot] = lane_r[l].entry.crystal;
        o_alloc_tag[slot] = lane_r[l].entry.tag;
        slot = slot + 1;
      end
    end
  end

  assign o_alloc_seq = alloc_r;
  assign o_close = close_r;
  assign o_close_seq = close_seq_r;
  assign o_close_score = close_score_r;
  assign o_release = release_r;

  // a window is open until its final state reaches the ring
  always_comb begin
    o_open_tags = close_tags_r;
    for (int i = 0; i < OPEN_MAX; i++) begin
      if (list_valid_r[i]) o_open_tags[list_r[i].tag] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  // the list never holds more than OPEN_MAX open windows
  assert property (@(posedge i_clk) disable iff (!i_rst_n) list_en |-> ones(
      16'(keep)
  ) <= 5'(OPEN_MAX));

  // the list stays packed
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((list_valid_r + 1'b1) & list_valid_r) == '0);

  // the horizon closes windows only while nothing is compared
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bound_r |-> compare_valid_r == '0);

  // the later lane of a clock is never passed by a single of that clock
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !close_r[PROMPT_N]);

  // a window takes at most OPEN_MAX later singles, and a full one is no partner
  for (genvar p = 0; p < OPEN_MAX; p++) begin : g_full
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        list_valid_r[p] |-> list_r[p].later <= TAKEN_W'(OPEN_MAX));

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        list_en && list_valid_r[p] && !list_closing[p] |->
        (TAKEN_W + 1)'(list_r[p].later) + (TAKEN_W + 1)'(update_r[p].mult) <=
        (TAKEN_W + 1)'(OPEN_MAX));

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        full_source[p] |-> !partner_source[0][1][p] && !partner_source[1][0][p] &&
        !partner_source[1][1][p]);
  end

  // a lane counts its own drop and at most the OPEN_MAX list windows
  for (genvar l = 0; l < LANES; l++) begin : g_full_count
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        lane_r[l].taken |-> lane_r[l].full <= FULL_W'(OPEN_MAX + 1));
  end
`endif

endmodule
