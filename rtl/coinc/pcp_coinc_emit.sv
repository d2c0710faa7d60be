module pcp_coinc_emit
  import pcp_pkg::*;
  import pcp_coinc_pkg::*;
(
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  lane_t                                           i_lanes      [    LANES],
    input  logic     [    LANES-1:0]                        i_lane_valid,
    output logic                                            o_token_room,
    input  time_t                                           i_proven,
    input  info_t                                           i_info       [BUF_DEPTH],
    input  score_t                                          i_score      [BUF_DEPTH],
    input  logic     [BUF_DEPTH-1:0][PART_N-1:0]            i_partners,
    input  logic     [BUF_DEPTH-1:0][PART_N-1:0][SEQ_W-1:0] i_partner_seq,
    input  seq_t                                            i_last_ref   [BUF_DEPTH],
    input  time_t                                           i_decide     [BUF_DEPTH],
    input  logic     [BUF_DEPTH-1:0]                        i_complete,
    input  logic     [BUF_DEPTH-1:0]                        i_valid,
    input  delayed_t                                        i_delayed    [BUF_DEPTH],
    input  opener_t                                         i_opener     [        2][LINE_DEPTH],
    input  score_t                                          i_line_score [        2][LINE_DEPTH],
    output logic     [BUF_DEPTH-1:0]                        o_decided,
    output logic     [BUF_DEPTH-1:0]                        o_free,
    output seq_t                                            o_head,
    output seq_t                                            o_emit,
    input  logic     [         31:0]                        i_hold_closed,
    output item_t                                           o_items      [    LANES],
    output logic     [    LANES-1:0]                        o_valid,
    input  logic                                            i_ready,
    output logic                                            o_busy
);

  localparam int TOKEN_W = $bits(token_t);
  localparam int TOKEN_CW = $clog2(TOKEN_DEPTH + 1);
  localparam int MARK_W = $bits(mark_count_t);
  localparam int MARK_CW = $clog2(MARK_DEPTH + 1);

  seq_t decide_r, decide_nxt;
  seq_t emit_r, emit_nxt;
  seq_t built_r;

  // picked items: a pair by its anchor and bit, or a token or loss report as is
  typedef struct packed {
    logic             pair;
    logic [BUF_W-1:0] index;
    logic [PICK_W-1:0] bit_index;
    item_t            item;
  } pick_t;

  pick_t pick[LANES];
  logic [LANES-1:0] pick_valid;
  pick_t stage_r[LANES];
  logic [LANES-1:0] stage_valid_r;
  logic advance;
  seq_t head_r, head_nxt;
  logic [BUF_DEPTH-1:0][PART_N-1:0] prompt_r, prompt_nxt;
  logic [BUF_DEPTH-1:0][OPEN_MAX-1:0] delayed_r, delayed_nxt;
  logic [BUF_DEPTH-1:0][  PART_N-1:0] prompt_nxt_left;
  logic [BUF_DEPTH-1:0][OPEN_MAX-1:0] delayed_nxt_left;
  logic [2:0] loss_r, loss_nxt;
  time_t loss_stamp_r, loss_stamp_nxt;
  logic [2:0][31:0] loss_value_r, loss_value_nxt;
  logic [31:0] hold_reported_r, hold_reported_nxt;

  // token queue
  logic [1:0] token_push;
  logic [TOKEN_W-1:0] token_in[2];
  logic [1:0] token_pop;
  logic [TOKEN_W-1:0] token_out[2];
  logic [TOKEN_CW-1:0] token_count;
  token_t token[2];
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
    item_t item;
    token_push  = '0;
    token_in[0] = '0;
    token_in[1] = '0;
    mark_push   = '0;
    mark_in[0]  = '0;
    mark_in[1]  = '0;
    for (int i = LANES - 1; i >= 0; i--) begin
      item = i_lanes[i].match.item;
      made.kind = item.kind;
      made.tag = item.tag;
      made.stamp = item.stamp;
      made.flag = item.flag;
      made.sector = item.sector;
      made.code = item.code;
      made.value = item.value;
      made.pos = i_lanes[i].match.seq;
      counts.window_full = i_lanes[i].match.window_full;
      counts.delay_full = i_lanes[i].delay_full;
      if (i_lane_valid[i] && !i_lanes[i].match.single) begin
        token_in[1] = token_in[0];
        token_in[0] = made;
        token_push  = {token_push[0], 1'b1};
        if (item.kind == ITEM_TIME_MARK) begin
          mark_in[1] = mark_in[0];
          mark_in[0] = counts;
          mark_push  = {mark_push[0], 1'b1};
        end
      end
    end
  end
  // verilator lint_on UNUSEDSIGNAL

  // the place of a token is not part of its item
  // verilator lint_off UNUSEDSIGNAL
  function automatic item_t token_item(token_t value);
    item_t item;
    item = '0;
    item.kind = value.kind;
    item.tag = value.tag;
    item.stamp = value.stamp;
    item.flag = value.flag;
    item.sector = value.sector;
    item.code = value.code;
    item.value = value.value;
    return item;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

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

  // room for a batch in each stage ahead of the queues
  assign o_token_room = (token_count <= TOKEN_CW'(TOKEN_DEPTH - 3 * LANES))
      && (mark_count <= MARK_CW'(MARK_DEPTH - 3 * LANES));
  assign mark = mark_count_t'(mark_out[0]);
  assign token[0] = token_t'(token_out[0]);
  assign token[1] = token_t'(token_out[1]);

  // decision of up to two anchors in stream order
  // each check reads only the fields of an entry that it needs
  // verilator lint_off UNUSEDSIGNAL
  always_comb begin
    logic ready;
    decide_nxt = decide_r;
    prompt_nxt = prompt_r;
    delayed_nxt = delayed_r;
    o_decided = '0;
    ready = 1'b1;
    for (int n = 0; n < 2; n++) begin
      seq_t seq;
      logic [BUF_W-1:0] index;
      info_t own;
      score_t own_score;
      delayed_t own_delayed;
      seq = decide_r + seq_t'(n);
      index = BUF_W'(seq);
      own = i_info[index];
      own_score = i_score[index];
      own_delayed = i_delayed[index];
      ready = ready && i_complete[index] && time_at_or_before(i_decide[index], i_proven);
      if (ready) begin
        o_decided[index] = 1'b1;
        decide_nxt = seq + 1'b1;
        for (int k = 0; k < PART_N; k++) begin
          seq_t   partner_seq;
          info_t  partner;
          score_t partner_score;
          logic   ok;
          partner_seq = i_partner_seq[index][k];
          partner = i_info[BUF_W'(partner_seq)];
          partner_score = i_score[BUF_W'(partner_seq)];
          case (partner.policy)
            POLICY_ALL: ok = 1'b1;
            POLICY_DISCARD: ok = partner_score.mult == 2'd1 && own_score.mult == 2'd1;
            POLICY_BEST:
            ok = partner_score.best_valid && partner_score.best_seq == seq
                && own_score.best_valid && own_score.best_seq == partner_seq;
            default: ok = 1'b0;
          endcase
          prompt_nxt[index][k] = i_partners[index][k] && partner.pass[own.sector] && ok;
        end
        for (int s = 0; s < OPEN_MAX; s++) begin
          wid_t wid;
          opener_t opener;
          score_t window_score;
          logic ok;
          wid = own_delayed.wid[s];
          opener = i_opener[wid[WID_W-1]][wid[LINE_W-1:0]];
          window_score = i_line_score[wid[WID_W-1]][wid[LINE_W-1:0]];
          case (opener.policy)
            POLICY_ALL: ok = 1'b1;
            POLICY_DISCARD: ok = window_score.mult == 2'd1 && own_delayed.mult == 2'd1;
            POLICY_BEST:
            ok = window_score.best_valid && window_score.best_seq == seq
                && own_delayed.best_valid && own_delayed.best == wid;
            default: ok = 1'b0;
          endcase
          delayed_nxt[index][s] = own_delayed.valid[s] && opener.pass[own.sector] && ok;
        end
      end
    end
  end
  // verilator lint_on UNUSEDSIGNAL

  function automatic item_t loss_item(time_t stamp, loss_cause_e cause, logic [31:0] value);
    item_t item;
    item = '0;
    item.kind = ITEM_LOSS;
    item.stamp = stamp;
    item.code = cause;
    item.value = value;
    return item;
  endfunction

  // pair item of bit k of an anchor: prompts first, then delayeds
  // verilator lint_off UNUSEDSIGNAL
  function automatic item_t anchor_item(logic [BUF_W-1:0] index, logic [PICK_W-1:0] k);
    info_t own;
    own = i_info[index];
    if (k < PICK_W'(PART_N)) begin
      info_t partner;
      partner = i_info[BUF_W'(i_partner_seq[index][k[3:0]])];
      return pair_item(
          1'b0, partner.tag, partner.stamp[TOF_W-1:0], partner.crystal, own.stamp, own.crystal
      );
    end else begin
      wid_t wid;
      opener_t opener;
      wid = i_delayed[index].wid[3'(k-PICK_W'(PART_N))];
      opener = i_opener[wid[WID_W-1]][wid[LINE_W-1:0]];
      return pair_item(
          1'b1, wid[WID_W-1], opener.start[TOF_W-1:0], opener.crystal, own.stamp, own.crystal
      );
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // the pick stage moves on when the build stage is empty or is taken
  assign advance = !(|stage_valid_r) || i_ready;

  // two items a clock: loss reports, tokens, then the pairs of the next anchors
  always_comb begin
    logic [EMIT_N-1:0] anchor_ok;
    logic [BUF_W-1:0] index[EMIT_N];
    logic [EMIT_N-1:0][PICK_N-1:0] bits;
    logic [EMIT_N-1:0][PICK_N-1:0] left;
    logic [EMIT_N-1:0] done;
    logic chain;
    seq_t seq;
    int taken;

    emit_nxt = emit_r;
    loss_nxt = loss_r;
    loss_stamp_nxt = loss_stamp_r;
    loss_value_nxt = loss_value_r;
    hold_reported_nxt = hold_reported_r;
    token_pop = '0;
    mark_pop = 1'b0;
    pick[0] = '0;
    pick[1] = '0;
    pick_valid = '0;
    taken = 0;
    done = '0;

    chain = 1'b1;
    for (int n = 0; n < EMIT_N; n++) begin
      seq = emit_r + seq_t'(n);
      index[n] = BUF_W'(seq);
      bits[n] = {delayed_r[index[n]], prompt_r[index[n]]};
      chain = chain && seq_before(seq, decide_r) &&
          !(n != 0 && token_count != '0 && token[0].pos == seq);
      anchor_ok[n] = chain;
    end
    left = bits;

    if (loss_r != '0) begin
      // loss reports of the time mark just sent
      for (int c = 0; c < 3; c++) begin
        if (loss_r[c] && taken < 2) begin
          pick[taken].item =
              loss_item(loss_stamp_r, loss_cause_e'(4'(LOSS_WINDOW_FULL) + 4'(c)), loss_value_r[c]);
          pick_valid[taken] = 1'b1;
          if (advance) loss_nxt[c] = 1'b0;
          taken++;
        end
      end
    end else if (token_count != '0 && token[0].pos == emit_r) begin
      pick[0].item = token_item(token[0]);
      pick_valid[0] = 1'b1;
      if (token[0].kind == ITEM_TIME_MARK) begin
        if (advance) begin
          token_pop = 2'd1;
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
        if (token_count >= TOKEN_CW'(2) && token[1].pos == emit_r
            && token[1].kind != ITEM_TIME_MARK) begin
          pick[1].item = token_item(token[1]);
          pick_valid[1] = 1'b1;
        end
        if (advance) token_pop = pick_valid[1] ? 2'd2 : 2'd1;
      end
    end else begin
      for (int n = 0; n < EMIT_N; n++) begin
        for (int k = 0; k < PICK_N; k++) begin
          if (taken < 2 && bits[n][k] && anchor_ok[n]) begin
            pick[taken].pair = 1'b1;
            pick[taken].index = index[n];
            pick[taken].bit_index = PICK_W'(k);
            pick_valid[taken] = 1'b1;
            left[n][k] = 1'b0;
            taken++;
          end
        end
      end
      chain = 1'b1;
      for (int n = 0; n < EMIT_N; n++) begin
        chain   = chain && anchor_ok[n] && (left[n] == '0);
        done[n] = chain;
        if (advance && done[n]) emit_nxt = emit_r + seq_t'(n + 1);
      end
    end

    if (!advance) left = bits;
    prompt_nxt_left  = prompt_nxt;
    delayed_nxt_left = delayed_nxt;
    for (int n = 0; n < EMIT_N; n++) begin
      if (anchor_ok[n]) begin
        prompt_nxt_left[index[n]]  = left[n][PART_N-1:0];
        delayed_nxt_left[index[n]] = left[n][PICK_N-1:PART_N];
      end
    end
  end

  // entries leave once they and every anchor that names them are out
  always_comb begin
    head_nxt = head_r;
    o_free   = '0;
    for (int n = 0; n < 2; n++) begin
      logic [BUF_W-1:0] index;
      index = BUF_W'(head_nxt);
      if (i_valid[index] && seq_before(
              head_nxt, built_r
          ) && seq_before(
              i_last_ref[index], built_r
          )) begin
        o_free[index] = 1'b1;
        head_nxt = head_nxt + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decide_r <= '0;
      emit_r <= '0;
      built_r <= '0;
      stage_valid_r <= '0;
      head_r <= '0;
      loss_r <= '0;
      hold_reported_r <= '0;
    end else begin
      decide_r <= decide_nxt;
      emit_r <= emit_nxt;
      if (advance) begin
        built_r <= emit_r;
        stage_valid_r <= pick_valid;
      end
      head_r <= head_nxt;
      loss_r <= loss_nxt;
      hold_reported_r <= hold_reported_nxt;
    end
  end

  // masks are qualified by the decide and emit pointers
  always_ff @(posedge i_clk) begin
    prompt_r <= prompt_nxt_left;
    delayed_r <= delayed_nxt_left;
    loss_stamp_r <= loss_stamp_nxt;
    loss_value_r <= loss_value_nxt;
  end

  assign o_head = head_r;
  // picked items, qualified by stage_valid_r
  always_ff @(posedge i_clk) begin
    if (advance) stage_r <= pick;
  end

  // build stage: pair fields are read one clock after the pick, while the entries
  // are still held by built_r
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      o_items[i] = stage_r[i].pair ? anchor_item(stage_r[i].index, stage_r[i].bit_index)
          : stage_r[i].item;
    end
  end

  assign o_valid = stage_valid_r;
  assign o_emit = built_r;
  assign o_busy = (token_count != '0) || (loss_r != '0) || (emit_r != decide_r)
      || (stage_valid_r != '0);

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid[1] |-> o_valid[0]);

  // the emitter never passes the decision
  assert property (@(posedge i_clk) disable iff (!i_rst_n) emit_r == decide_r || seq_before(
      emit_r, decide_r
  ));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_valid[1] |-> pick_valid[0]);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_r == built_r || seq_before(
      head_r, built_r
  ));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      {1'b0, token_count} + (TOKEN_CW + 1)'(token_push[0]) + (TOKEN_CW + 1)'(token_push[1])
      <= (TOKEN_CW + 1)'(TOKEN_DEPTH) + (TOKEN_CW + 1)'(token_pop));
`endif

endmodule
