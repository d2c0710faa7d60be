module pcp_coinc_emit
  import pcp_pkg::*;
  import pcp_coinc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input pairing_t i_settings[2],
    input lane_t i_lanes[LANES],
    input logic [LANES-1:0] i_lane_valid,
    output logic o_token_room,
    input time_t i_proven_next,
    input logic i_proven_next_strict,
    input info_t i_info[BUF_DEPTH],
    input score_t i_score[BUF_DEPTH],
    input logic [BUF_DEPTH-1:0][PART_N-1:0] i_partners,
    input logic [BUF_DEPTH-1:0][PART_N-1:0] i_pass,
    input logic [BUF_DEPTH-1:0][PART_N-1:0][SEQ_W-1:0] i_partner_seq,
    input seq_t i_last_ref[BUF_DEPTH],
    input time_t i_decide[BUF_DEPTH],
    input logic [BUF_DEPTH-1:0] i_complete,
    input logic [BUF_DEPTH-1:0] i_valid,
    input delayed_t i_delayed[BUF_DEPTH],
    input crystal_t i_crystal[2][LINE_ROWS][LINE_BANKS],
    input logic [TOF_W-1:0] i_start_tof[2][LINE_ROWS][LINE_BANKS],
    input score_t i_line_score[2][LINE_ROWS][LINE_BANKS],
    output logic [BUF_DEPTH-1:0] o_decided,
    output logic [BUF_DEPTH-1:0] o_free,
    output seq_t o_head,
    output seq_t o_emit,
    input logic [31:0] i_hold_closed,
    output out_t o_items[LANES],
    output logic [LANES-1:0] o_valid,
    input logic i_ready,
    output logic o_busy
);

  localparam int COUNT_W = $clog2(PICK_N + 1);
  localparam int TOKEN_W = $bits(token_t);
  localparam int TOKEN_CW = $clog2(TOKEN_DEPTH + 1);
  localparam int MARK_W = $bits(mark_count_t);
  localparam int MARK_CW = $clog2(MARK_DEPTH + 1);

  seq_t decide_r, decide_nxt;
  seq_t emit_r, emit_nxt;
  seq_t emit_seq_r[EMIT_N], emit_seq_nxt[EMIT_N];
  seq_t head_r, head_nxt;
  seq_t out_r;
  logic [BUF_DEPTH-1:0][PART_N-1:0] prompt_r, prompt_nxt;
  logic [BUF_DEPTH-1:0][OPEN_MAX-1:0] delayed_r, delayed_nxt;
  logic [1:0] ready;
  logic [BUF_DEPTH-1:0] due_r;
  logic [1:0][PART_N-1:0] verdict_prompt;
  logic [1:0][OPEN_MAX-1:0] verdict_delayed;
  logic [EMIT_N-1:0] anchor_ok;
  logic [EMIT_N-1:0][PICK_N-1:0] left;
  logic [EMIT_N-1:0][PICK_N-1:0] window_r, window_nxt;
  logic [EMIT_N-1:0] window_ok_r, window_ok_nxt;
  logic [COUNT_W-1:0] window_count_r[EMIT_N], window_count_nxt[EMIT_N];
  logic [2:0] loss_r, loss_nxt;
  time_t loss_stamp_r, loss_stamp_nxt;
  logic [2:0][31:0] loss_value_r, loss_value_nxt;
  logic [31:0] hold_reported_r, hold_reported_nxt;

  // picks of the next items, built into items one clock later
  logic [LANES-1:0] pick_valid_r, pick_valid_nxt;
  logic [LANES-1:0] pick_pair_r, pick_pair_nxt;
  logic [BUF_W-1:0] pick_index_r[LANES], pick_index_nxt[LANES];
  logic [PICK_W-1:0] pick_k_r[LANES], pick_k_nxt[LANES];
  out_t pick_item_r[LANES], pick_item_nxt[LANES];
  logic advance;
  seq_t out_nxt;

  // token queue and the next two tokens in registers
  logic [1:0] token_push;
  logic [TOKEN_W-1:0] token_in[2];
  logic [1:0] token_pop;
  logic [TOKEN_W-1:0] token_out[2];
  logic [TOKEN_CW-1:0] token_count;
  token_t token[2];
  logic [1:0] token_valid, token_valid_nxt;
  token_t token_next[2];
  logic [1:0] token_take;
  logic [31:0] delay_full_r, delay_full_nxt;
  logic [31:0] mark_full[LANES];
  logic [1:0] mark_push;
  logic [MARK_W-1:0] mark_in[2];
  logic mark_pop;
  logic [MARK_W-1:0] mark_out[2];
  logic [MARK_CW-1:0] mark_count;
  mark_count_t mark;

  // only the token fields of an item are kept
  // verilator lint_off UNUSEDSIGNAL
  always_comb begin
    token_t made;
    mark_count_t counts;
    stream_t entry;
    token_push  = '0;
    token_in[0] = '0;
    token_in[1] = '0;
    mark_push   = '0;
    mark_in[0]  = '0;
    mark_in[1]  = '0;
    for (int i = LANES - 1; i >= 0; i--) begin
      entry = i_lanes[i].match.entry;
      made.kind = entry.kind;
      made.tag = entry.tag;
      made.stamp = entry.stamp;
      made.flag = entry.flag;
      made.sector = entry.sector;
      made.code = entry.code;
      made.value = entry.value;
      made.pos = i_lanes[i].match.seq;
      counts.window_full = i_lanes[i].match.window_full;
      counts.delay_full = mark_full[i];
      if (i_lane_valid[i] && !i_lanes[i].match.single) begin
        token_in[1] = token_in[0];
        token_in[0] = made;
        token_push  = {token_push[0], 1'b1};
        if (entry.kind == ITEM_TIME_MARK) begin
          mark_in[1] = mark_in[0];
          mark_in[0] = counts;
          mark_push  = {mark_push[0], 1'b1};
        end
      end
    end
  end
  // verilator lint_on UNUSEDSIGNAL

  // DELAY_FULL losses up to each time mark, which has none of its own
  always_comb begin
    logic [31:0] count;
    count = delay_full_r;
    for (int i = 0; i < LANES; i++) begin
      mark_full[i] = count;
      if (i_lane_valid[i]) begin
        count = (i_lanes[i].match.entry.kind == ITEM_TIME_MARK) ? '0 :
            count_add(count, i_lanes[i].full);
      end
    end
    delay_full_nxt = count;
  end

  pcp_coinc_fifo2 #(
      .WIDTH(TOKEN_W),
      .DEPTH(TOKEN_DEPTH)
  ) u_tokens (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (token_push),
      .i_data     (token_in),
      .i_pop_count(token_pop),
      .o_data     (token_out),
      .o_count    (token_count)
  );

  pcp_coinc_fifo2 #(
      .WIDTH(MARK_W),
      .DEPTH(MARK_DEPTH)
  ) u_marks (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (mark_push),
      .i_data     (mark_in),
      .i_pop_count({1'b0, mark_pop}),
      .o_data     (mark_out),
      .o_count    (mark_count)
  );

  // room for the batches in flight ahead of the queues
  assign o_token_room = (token_count <= TOKEN_CW'(TOKEN_DEPTH - FLIGHT))
      && (mark_count <= MARK_CW'(MARK_DEPTH - FLIGHT));
  assign mark = mark_count_t'(mark_out[0]);

  // the head registers keep what is left of them and fill up from the queue
  always_comb begin
    logic [1:0] left_count;
    token_t next[2];
    logic [1:0] next_valid;
    left_count = 2'(token_valid[0]) + 2'(token_valid[1]) - token_take;
    next[0] = (token_take == 2'd1) ? token[1] : token[0];
    next[1] = token[1];
    next_valid = (left_count == 2'd2) ? 2'b11 : (left_count == 2'd1) ? 2'b01 : 2'b00;
    token_pop = '0;
    if (left_count == 2'd0) begin
      next[0] = token_t'(token_out[0]);
      next[1] = token_t'(token_out[1]);
      next_valid = {token_count >= TOKEN_CW'(2), token_count != '0};
      token_pop = (token_count >= TOKEN_CW'(2)) ? 2'd2 : 2'(token_count != '0);
    end else if (left_count == 2'd1) begin
      next[1] = token_t'(token_out[0]);
      next_valid[1] = token_count != '0;
      token_pop = 2'(token_count != '0);
    end
    token_next = next;
    token_valid_nxt = next_valid;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      token_valid  <= '0;
      delay_full_r <= '0;
    end else begin
      token_valid  <= token_valid_nxt;
      delay_full_r <= delay_full_nxt;
    end
  end

  // qualified by token_valid
  always_ff @(posedge i_clk) begin
    token <= token_next;
  end

  // decision of up to two anchors in stream order; it reads the counts and best
  // partners of the scores, not their sums
  // verilator lint_off UNUSEDSIGNAL
  always_comb begin
    logic chain;
    decide_nxt = decide_r;
    chain = 1'b1;
    for (int n = 0; n < 2; n++) begin
      seq_t seq;
      logic [BUF_W-1:0] index;
      score_t own_score;
      delayed_t own_delayed;
      seq = decide_r + seq_t'(n);
      index = BUF_W'(seq);
      own_score = i_score[index];
      own_delayed = i_delayed[index];
      chain = chain && i_complete[index] && due_r[index];
      ready[n] = chain;
      if (ready[n]) decide_nxt = seq + 1'b1;
      for (int k = 0; k < PART_N; k++) begin
        seq_t   partner_seq;
        score_t partner_score;
        logic   ok;
        partner_seq   = i_partner_seq[index][k];
        partner_score = i_score[BUF_W'(partner_seq)];
        case (i_settings[i_info[BUF_W'(partner_seq)].tag].policy)
          POLICY_ALL: ok = 1'b1;
          POLICY_DISCARD: ok = partner_score.mult == 2'd1 && own_score.mult == 2'd1;
          POLICY_BEST:
          ok = partner_score.best_valid && partner_score.best_seq == seq
              && own_score.best_valid && own_score.best_seq == partner_seq;
          default: ok = 1'b0;
        endcase
        verdict_prompt[n][k] = i_partners[index][k] && i_pass[index][k] && ok;
      end
      for (int s = 0; s < OPEN_MAX; s++) begin
        wid_t   wid;
        score_t window_score;
        logic   ok;
        wid = own_delayed.wid[s];
        window_score = '0;
        if (wid[BANK_W-1:0] < BANK_W'(LINE_BANKS)) begin
          window_score = i_line_score[wid[WID_W-1]][wid[LINE_W-1:BANK_W]][wid[BANK_W-1:0]];
        end
        case (i_settings[wid[WID_W-1]].policy)
          POLICY_ALL: ok = 1'b1;
          POLICY_DISCARD: ok = window_score.mult == 2'd1 && own_delayed.mult == 2'd1;
          POLICY_BEST:
          ok = window_score.best_valid && window_score.best_seq == seq
              && own_delayed.best_valid && own_delayed.best == wid;
          default: ok = 1'b0;
        endcase
        verdict_delayed[n][s] = own_delayed.valid[s] && own_delayed.pass[s] && ok;
      end
    end
  end
  // verilator lint_on UNUSEDSIGNAL

  function automatic out_t loss_out(time_t stamp, loss_cause_e cause, logic [31:0] value);
    return out_token(ITEM_LOSS, 1'b0, stamp, 1'b0, '0, cause, value);
  endfunction

  // the place of a token is not part of its item
  // verilator lint_off UNUSEDSIGNAL
  function automatic out_t token_item(token_t value);
    return out_token(value.kind, value.tag, value.stamp, value.flag, value.sector, value.code,
                     value.value);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // the pick register moves on when it is empty or its items are taken
  assign advance = !pick_valid_r[0] || i_ready;

  function automatic logic [COUNT_W-1:0] count_bits(logic [PICK_N-1:0] mask);
    logic [COUNT_W-1:0] count;
    count = '0;
    for (int k = 0; k < PICK_N; k++) count = count + COUNT_W'(mask[k]);
    return count;
  endfunction

  // lowest set bit of a mask, and its place
  // lowest set bit, from groups of four so that no long chain forms
  function automatic logic [PICK_N-1:0] lowest(logic [PICK_N-1:0] mask);
    logic [19:0] bits;
    logic [4:0] group_any;
    logic [PICK_N-1:0] result;
    bits = 20'(mask);
    for (int g = 0; g < 5; g++) group_any[g] = bits[4*g+:4] != '0;
    for (int k = 0; k < PICK_N; k++) begin
      logic ahead;
      ahead = (group_any & 5'((1 << (k / 4)) - 1)) != '0;
      ahead = ahead || (bits[4*(k/4)+:4] & 4'((1 << (k % 4)) - 1)) != '0;
      result[k] = bits[k] && !ahead;
    end
    return result;
  endfunction

  function automatic logic [PICK_W-1:0] place_of(logic [PICK_N-1:0] one);
    logic [PICK_W-1:0] place;
    place = '0;
    for (int k = 0; k < PICK_N; k++) place = place | (PICK_W'(k) & {PICK_W{one[k]}});
    return place;
  endfunction

  // Two items a clock: loss reports, tokens, then the pairs of the next anchors.
  // The pairs are the first two set bits of the anchors in order, found from
  // per-anchor counts rather than by a scan of every bit.
  always_comb begin
    logic [BUF_W-1:0] index[EMIT_N];
    logic [EMIT_N-1:0][PICK_N-1:0] bits;
    logic [EMIT_N-1:0][PICK_N-1:0] cand;
    logic [EMIT_N-1:0][PICK_N-1:0] first;
    logic [EMIT_N-1:0][PICK_N-1:0] second;
    logic [EMIT_N-1:0] any;
    logic [EMIT_N-1:0] many;
    logic [EMIT_N-1:0] three;
    logic [1:0] ahead[EMIT_N];
    logic [EMIT_N-1:0] done;
    logic [EMIT_N-1:0] first_anchor;
    logic [EMIT_N-1:0] second_anchor;
    logic chain;
    logic [2:0] shown;
    logic later;
    seq_t ahead_seq[2*EMIT_N];
    logic [2:0] shift;
    logic [EMIT_N-1:0][PICK_N-1:0] kept;
    logic [EMIT_N-1:0][PICK_N-1:0] fill;
    logic [EMIT_N-1:0] kept_ok;
    logic [EMIT_N-1:0] fill_ok;
    logic [COUNT_W-1:0] left_count[EMIT_N];
    logic [COUNT_W-1:0] kept_count[EMIT_N];
    logic [COUNT_W-1:0] fill_count[EMIT_N];

    // the emit pointer and the anchor numbers after it, for every advance
    for (int m = 0; m < 2 * EMIT_N; m++) ahead_seq[m] = emit_r + seq_t'(m);
    emit_nxt = emit_r;
    out_nxt = emit_r;
    shift = '0;
    for (int n = 0; n < EMIT_N; n++) emit_seq_nxt[n] = emit_seq_r[n];
    shown = '0;
    later = 1'b0;
    loss_nxt = loss_r;
    loss_stamp_nxt = loss_stamp_r;
    loss_value_nxt = loss_value_r;
    hold_reported_nxt = hold_reported_r;
    token_take = '0;
    mark_pop = 1'b0;
    pick_valid_nxt = '0;
    pick_pair_nxt = '0;
    for (int p = 0; p < LANES; p++) begin
      pick_index_nxt[p] = '0;
      pick_k_nxt[p] = '0;
      pick_item_nxt[p] = '0;
    end

    // anchors decided and ahead of the next token, by equal compares alone
    chain = 1'b1;
    for (int n = 0; n < EMIT_N; n++) begin
      index[n] = BUF_W'(emit_seq_r[n]);
      bits[n] = window_r[n];
      chain = chain && window_ok_r[n]
          && !(n != 0 && token_valid[0] && token[0].pos == emit_seq_r[n]);
      anchor_ok[n] = chain;
    end

    // set bits of each anchor, the first two of them, and those of the anchors ahead
    for (int n = 0; n < EMIT_N; n++) begin
      cand[n] = bits[n] & {PICK_N{anchor_ok[n]}};
      first[n] = lowest(cand[n]);
      second[n] = lowest(cand[n] & ~first[n]);
      // the set bits of each window entry are counted as it is loaded
      any[n] = anchor_ok[n] && window_count_r[n] != '0;
      many[n] = anchor_ok[n] && window_count_r[n] >= COUNT_W'(2);
      three[n] = anchor_ok[n] && window_count_r[n] >= COUNT_W'(3);
    end
    ahead[0] = '0;
    for (int n = 1; n < EMIT_N; n++) begin
      ahead[n] = (ahead[n-1] == 2'd2 || many[n-1] || (ahead[n-1] == 2'd1 && any[n-1])) ? 2'd2
          : (ahead[n-1] == 2'd1 || any[n-1]) ? 2'd1 : 2'd0;
    end
    chain = advance;
    for (int n = 0; n < EMIT_N; n++) begin
      first_anchor[n] = any[n] && ahead[n] == 2'd0;
      second_anchor[n] = any[n] && ahead[n] == 2'd1;
      chain = chain && anchor_ok[n] && (ahead[n] == 2'd0 ? !three[n]
          : ahead[n] == 2'd1 ? !many[n] : !any[n]);
      done[n] = chain;
    end
    left = bits;
    for (int n = 0; n < EMIT_N; n++) left_count[n] = window_count_r[n];

    if (loss_r != '0) begin
      // loss reports of the time mark just sent, two a clock
      shown = {loss_r[2] && !(loss_r[1] && loss_r[0]), loss_r[1:0]};
      later = 1'b0;
      for (int c = 0; c < 3; c++) begin
        if (shown[c]) begin
          if (later) begin
            pick_valid_nxt[1] = 1'b1;
            pick_item_nxt[1] = loss_out(loss_stamp_r, loss_cause_e'(4'(LOSS_WINDOW_FULL) + 4'(c)),
                                        loss_value_r[c]);
          end else begin
            pick_valid_nxt[0] = 1'b1;
            pick_item_nxt[0] = loss_out(loss_stamp_r, loss_cause_e'(4'(LOSS_WINDOW_FULL) + 4'(c)),
                                        loss_value_r[c]);
          end
          later = 1'b1;
          if (advance) loss_nxt[c] = 1'b0;
        end
      end
    end else if (token_valid[0] && token[0].pos == emit_r) begin
      pick_valid_nxt[0] = 1'b1;
      pick_item_nxt[0]  = token_item(token[0]);
      if (token[0].kind == ITEM_TIME_MARK) begin
        if (advance) begin
          token_take = 2'd1;
          mark_pop = 1'b1;
          loss_stamp_nxt = token[0].stamp;
          loss_value_nxt[0] = mark.window_full;
          loss_value_nxt[1] = mark.delay_full;
          loss_value_nxt[2] = i_hold_closed - hold_reported_r;
          hold_reported_nxt = i_hold_closed;
          loss_nxt = {
            i_hold_closed != hold_reported_r, mark.delay_full != '0, mark.window_full != '0
          };
        end
      end else begin
        if (token_valid[1] && token[1].pos == emit_r && token[1].kind != ITEM_TIME_MARK) begin
          pick_valid_nxt[1] = 1'b1;
          pick_item_nxt[1]  = token_item(token[1]);
        end
        if (advance) token_take = pick_valid_nxt[1] ? 2'd2 : 2'd1;
      end
    end else begin
      pick_valid_nxt = {(first_anchor & many) != '0 || second_anchor != '0, any != '0};
      pick_pair_nxt  = pick_valid_nxt;
      for (int n = 0; n < EMIT_N; n++) begin
        if (first_anchor[n]) begin
          pick_index_nxt[0] = pick_index_nxt[0] | index[n];
          pick_k_nxt[0] = pick_k_nxt[0] | place_of(first[n]);
          if (many[n]) begin
            pick_index_nxt[1] = pick_index_nxt[1] | index[n];
            pick_k_nxt[1] = pick_k_nxt[1] | place_of(second[n]);
          end
          if (advance) begin
            left[n] = bits[n] & ~first[n] & ~second[n];
            left_count[n] = window_count_r[n] - (many[n] ? COUNT_W'(2) : COUNT_W'(1));
          end
        end
        if (second_anchor[n]) begin
          pick_index_nxt[1] = pick_index_nxt[1] | index[n];
          pick_k_nxt[1] = pick_k_nxt[1] | place_of(first[n]);
          if (advance) begin
            left[n] = bits[n] & ~first[n];
            left_count[n] = window_count_r[n] - COUNT_W'(1);
          end
        end
      end
      for (int d = 1; d <= EMIT_N; d++) begin
        if (done[d-1] && (d == EMIT_N || !done[d])) begin
          emit_nxt = ahead_seq[d];
          for (int n = 0; n < EMIT_N; n++) emit_seq_nxt[n] = ahead_seq[d+n];
          shift = 3'(d);
        end
      end

      // anchors ahead of the first pick are out once it is registered
      out_nxt = emit_nxt;
      for (int n = 0; n < EMIT_N; n++) begin
        if (first_anchor[n]) out_nxt = emit_seq_r[n];
      end
    end

    // The window holds the masks of the next anchors, less the pairs picked. An
    // anchor is loaded from the registered masks once its decision is in them, so
    // the decision of this clock never reaches the window in the same clock.
    for (int n = 0; n < EMIT_N; n++) begin
      logic [BUF_W-1:0] own;
      logic [BUF_W-1:0] next;
      own = BUF_W'(emit_seq_r[n]);
      next = BUF_W'(ahead_seq[EMIT_N+n]);
      kept[n] = window_ok_r[n] ? left[n] : {delayed_r[own], prompt_r[own]};
      kept_ok[n] = window_ok_r[n] || seq_before(emit_seq_r[n], decide_r);
      kept_count[n] = window_ok_r[n] ? left_count[n] : count_bits({delayed_r[own], prompt_r[own]});
      fill[n] = {delayed_r[next], prompt_r[next]};
      fill_ok[n] = seq_before(ahead_seq[EMIT_N+n], decide_r);
      fill_count[n] = count_bits(fill[n]);
    end
    for (int n = 0; n < EMIT_N; n++) begin
      window_nxt[n] = '0;
      window_ok_nxt[n] = 1'b0;
      window_count_nxt[n] = '0;
      for (int d = 0; d <= EMIT_N; d++) begin
        if (shift == 3'(d)) begin
          window_nxt[n] = (n + d < EMIT_N) ? kept[(n+d)%EMIT_N] : fill[(n+d)%EMIT_N];
          window_ok_nxt[n] = (n + d < EMIT_N) ? kept_ok[(n+d)%EMIT_N] : fill_ok[(n+d)%EMIT_N];
          window_count_nxt[n] = (n + d < EMIT_N) ? kept_count[(n+d)%EMIT_N]
              : fill_count[(n+d)%EMIT_N];
        end
      end
    end
  end

  // entries whose decision time the proven bound covers, found beside the bound's
  // register from its next value; an entry is complete a clock after its time is written
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < BUF_DEPTH; j++) begin
      due_r[j] <= bound_covers(i_proven_next, i_proven_next_strict, i_decide[j]);
    end
  end

  // masks of the decided anchors
  always_comb begin
    for (int j = 0; j < BUF_DEPTH; j++) begin
      prompt_nxt[j]  = prompt_r[j];
      delayed_nxt[j] = delayed_r[j];
      o_decided[j]   = 1'b0;
      for (int n = 0; n < 2; n++) begin
        if (ready[n] && BUF_W'(decide_r) == BUF_W'(j - n)) begin
          prompt_nxt[j]  = verdict_prompt[n];
          delayed_nxt[j] = verdict_delayed[n];
          o_decided[j]   = 1'b1;
        end
      end
    end
  end

  // pair items from the picks of the last clock, which read the times and crystals
  // verilator lint_off UNUSEDSIGNAL
  always_comb begin
    for (int p = 0; p < LANES; p++) begin
      logic [BUF_W-1:0] index;
      logic [PICK_W-1:0] k;
      info_t own;
      info_t partner;
      wid_t wid;
      crystal_t crystal;
      logic [TOF_W-1:0] start;
      index = pick_index_r[p];
      k = pick_k_r[p];
      own = i_info[index];
      partner = '0;
      for (int m = 0; m < PART_N; m++) begin
        if (k == PICK_W'(m)) partner = i_info[BUF_W'(i_partner_seq[index][m])];
      end
      wid = i_delayed[index].wid[3'(k-PICK_W'(PART_N))];
      crystal = '0;
      start = '0;
      if (wid[BANK_W-1:0] < BANK_W'(LINE_BANKS)) begin
        crystal = i_crystal[wid[WID_W-1]][wid[LINE_W-1:BANK_W]][wid[BANK_W-1:0]];
        start   = i_start_tof[wid[WID_W-1]][wid[LINE_W-1:BANK_W]][wid[BANK_W-1:0]];
      end
      o_items[p] = pick_item_r[p];
      if (pick_pair_r[p]) begin
        o_items[p] = (k < PICK_W'(PART_N)) ? out_pair(1'b0, partner.tag, partner.stamp[TOF_W-1:0],
                                                      partner.crystal, own.stamp, own.crystal) :
            out_pair(1'b1, wid[WID_W-1], start, crystal, own.stamp, own.crystal);
      end
    end
  end
  // verilator lint_on UNUSEDSIGNAL

  assign o_valid = pick_valid_r;

  // entries leave once they and every anchor that names them are out of the picks
  always_comb begin
    head_nxt = head_r;
    o_free   = '0;
    for (int n = 0; n < 2; n++) begin
      logic [BUF_W-1:0] index;
      index = BUF_W'(head_nxt);
      if (i_valid[index] && seq_before(
              head_nxt, out_r
          ) && seq_before(
              i_last_ref[index], out_r
          )) begin
        o_free[index] = 1'b1;
        head_nxt = head_nxt + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decide_r <= '0;
      emit_r   <= '0;
      for (int n = 0; n < EMIT_N; n++) emit_seq_r[n] <= seq_t'(n);
      window_r <= '0;
      window_ok_r <= '0;
      window_count_r <= '{default: '0};
      head_r <= '0;
      out_r <= '0;
      loss_r <= '0;
      hold_reported_r <= '0;
      pick_valid_r <= '0;
    end else begin
      decide_r <= decide_nxt;
      emit_r <= emit_nxt;
      emit_seq_r <= emit_seq_nxt;
      window_r <= window_nxt;
      window_ok_r <= window_ok_nxt;
      window_count_r <= window_count_nxt;
      head_r <= head_nxt;
      if (advance) out_r <= out_nxt;
      loss_r <= loss_nxt;
      hold_reported_r <= hold_reported_nxt;
      if (advance) pick_valid_r <= pick_valid_nxt;
    end
  end

  // masks are qualified by the decide and emit pointers, picks by pick_valid_r
  always_ff @(posedge i_clk) begin
    prompt_r <= prompt_nxt;
    delayed_r <= delayed_nxt;
    loss_stamp_r <= loss_stamp_nxt;
    loss_value_r <= loss_value_nxt;
    if (advance) begin
      pick_pair_r  <= pick_pair_nxt;
      pick_index_r <= pick_index_nxt;
      pick_k_r     <= pick_k_nxt;
      pick_item_r  <= pick_item_nxt;
    end
  end

  assign o_head = head_r;
  assign o_emit = out_r;
  assign o_busy = (token_count != '0) || (token_valid != '0) || (loss_r != '0) || (emit_r != decide_r)
      || (pick_valid_r != '0);

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid[1] |-> o_valid[0]);

  // the registered counts follow the window masks
  for (genvar n = 0; n < EMIT_N; n++) begin : g_count_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        window_ok_r[n] |-> window_count_r[n] == count_bits(
        window_r[n]
    ));
  end

  // the emitter never passes the decision
  assert property (@(posedge i_clk) disable iff (!i_rst_n) emit_r == decide_r || seq_before(
      emit_r, decide_r
  ));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_r == out_r || seq_before(
      head_r, out_r
  ));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      emit_seq_r[0] == emit_r && emit_seq_r[EMIT_N-1] == emit_r + seq_t'(EMIT_N - 1));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_r == emit_r || seq_before(
      out_r, emit_r
  ));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      {1'b0, token_count} + (TOKEN_CW + 1)'(token_push[0]) + (TOKEN_CW + 1)'(token_push[1])
      <= (TOKEN_CW + 1)'(TOKEN_DEPTH) + (TOKEN_CW + 1)'(token_pop));
`endif

endmodule
