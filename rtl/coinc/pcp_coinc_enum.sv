module pcp_coinc_enum
  import pcp_pkg::*;
  import pcp_coinc_pkg::*;
(
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  anchor_t                                      i_anchor,
    input  logic                                         i_anchor_push,
    output logic                                         o_anchor_full,
    input  token_t                                       i_token,
    input  logic                                         i_token_push,
    output logic                                         o_token_full,
    input  time_t                                        i_proven,
    input  ring_entry_t                                  i_ring        [RING_DEPTH],
    input  logic        [RING_DEPTH-1:0]                 i_ring_valid,
    input  logic        [    RING_W-1:0]                 i_ring_head,
    input  line_entry_t                                  i_line        [         2][LINE_DEPTH],
    input  logic        [           1:0][LINE_DEPTH-1:0] i_line_valid,
    input  logic        [           1:0][    LINE_W-1:0] i_line_head,
    output logic        [RING_DEPTH-1:0]                 o_ring_release,
    output logic                                         o_done_valid,
    output logic        [    RING_W-1:0]                 o_done_slot,
    output logic        [           1:0][LINE_DEPTH-1:0] o_line_release,
    input  logic        [          31:0]                 i_hold_closed,
    output item_t                                        o_items       [     LANES],
    output logic        [     LANES-1:0]                 o_valid,
    input  logic                                         i_ready,
    output logic                                         o_busy
);

  localparam int ANCHOR_W = $bits(anchor_t);
  localparam int TOKEN_W = $bits(token_t);

  // queues
  logic [ANCHOR_W-1:0] anchor_data;
  logic anchor_empty;
  logic anchor_pop;
  anchor_t head;
  logic [TOKEN_W-1:0] token_data;
  logic token_empty;
  logic token_pop;
  token_t token;

  // the fill levels are not needed, the full flags stall the delay stage
  // verilator lint_off PINCONNECTEMPTY
  pcp_fifo #(
      .WIDTH(ANCHOR_W),
      .DEPTH(ANCHOR_DEPTH)
  ) u_anchors (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_anchor_push),
      .i_data (i_anchor),
      .o_full (o_anchor_full),
      .i_pop  (anchor_pop),
      .o_data (anchor_data),
      .o_empty(anchor_empty),
      .o_count()
  );

  pcp_fifo #(
      .WIDTH(TOKEN_W),
      .DEPTH(TOKEN_DEPTH)
  ) u_tokens (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_token_push),
      .i_data (i_token),
      .o_full (o_token_full),
      .i_pop  (token_pop),
      .o_data (token_data),
      .o_empty(token_empty),
      .o_count()
  );

  // verilator lint_on PINCONNECTEMPTY

  assign head  = anchor_t'(anchor_data);
  assign token = token_t'(token_data);

  // enumerator state
  logic busy_r, busy_nxt;
  anchor_t current_r, current_nxt;
  logic [RING_DEPTH-1:0] prompts_r, prompts_nxt;
  logic [1:0][LINE_DEPTH-1:0] delayeds_r, delayeds_nxt;
  logic [POS_W-1:0] next_r, next_nxt;
  logic [2:0] loss_r, loss_nxt;
  time_t loss_stamp_r, loss_stamp_nxt;
  logic [2:0][31:0] loss_value_r, loss_value_nxt;
  logic [31:0] hold_reported_r, hold_reported_nxt;

  // each step reads only the fields of an entry that it needs
  // verilator lint_off UNUSEDSIGNAL

  // emit masks of the head anchor
  ring_entry_t own;
  logic [RING_DEPTH-1:0] prompt_emit;
  logic [1:0][LINE_DEPTH-1:0] delayed_emit;
  logic decided;
  logic token_first;
  logic load;

  assign own = i_ring[head.slot];

  always_comb begin
    for (int j = 0; j < RING_DEPTH; j++) begin
      ring_entry_t opener;
      logic policy_ok;
      opener = i_ring[j];
      case (opener.info.policy)
        POLICY_ALL: policy_ok = 1'b1;
        POLICY_DISCARD: policy_ok = (opener.mult == MULT_W'(1)) && (own.mult == MULT_W'(1));
        POLICY_BEST:
        policy_ok = opener.best_valid && (opener.best_seq == head.info.seq)
            && own.best_valid && (own.best_seq == opener.info.seq);
        default: policy_ok = 1'b0;
      endcase
      prompt_emit[j] = head.partners[j] && opener.info.pass[head.info.sector] && policy_ok;
    end
    for (int l = 0; l < 2; l++) begin
      for (int j = 0; j < LINE_DEPTH; j++) begin
        line_entry_t opener;
        logic policy_ok;
        opener = i_line[l][j];
        case (opener.info.policy)
          POLICY_ALL: policy_ok = 1'b1;
          POLICY_DISCARD: policy_ok = (opener.mult == MULT_W'(1)) && (head.live_mult == MULT_W'(1));
          POLICY_BEST:
          policy_ok = opener.best_valid && (opener.best_seq == head.info.seq)
              && head.live_best_valid && (head.live_best_seq == opener.info.seq);
          default: policy_ok = 1'b0;
        endcase
        delayed_emit[l][j] = head.windows[l][j] && opener.info.pass[head.info.sector] && policy_ok;
      end
    end
  end

  assign decided = !anchor_empty && time_at_or_before(head.decide, i_proven);
  assign token_first = !token_empty && (token.pos == next_r);

  // pair picks of the current anchor, in output order
  logic [RING_W:0] prompt_first, prompt_second;
  logic [1:0][LINE_W:0] line_first_pick, line_second_pick;
  logic delayed_first_valid, delayed_second_valid;
  logic delayed_first_line, delayed_second_line;
  logic [LINE_W-1:0] delayed_first_index, delayed_second_index;

  function automatic logic [SEQ_W-1:0] line_seq(logic l, logic [LINE_W-1:0] index);
    return i_line[l][index].info.seq;
  endfunction

  always_comb begin
    logic [RING_DEPTH-1:0] rest;
    prompt_first = ring_first(prompts_r, i_ring_head);
    rest = prompts_r;
    rest[prompt_first[RING_W-1:0]] = 1'b0;
    prompt_second = ring_first(rest, i_ring_head);
    for (int l = 0; l < 2; l++) begin
      logic [LINE_DEPTH-1:0] line_rest;
      line_first_pick[l] = line_first(delayeds_r[l], i_line_head[l]);
      line_rest = delayeds_r[l];
      line_rest[line_first_pick[l][LINE_W-1:0]] = 1'b0;
      line_second_pick[l] = line_first(line_rest, i_line_head[l]);
    end

    // merge the two lines by opener order
    delayed_first_valid = line_first_pick[0][LINE_W] || line_first_pick[1][LINE_W];
    delayed_first_line = line_first_pick[1][LINE_W] &&
        (!line_first_pick[0][LINE_W] || seq_before(line_seq(1'b1, line_first_pick[1][LINE_W-1:0]),
                                                   line_seq(1'b0, line_first_pick[0][LINE_W-1:0])));
    delayed_first_index = line_first_pick[delayed_first_line][LINE_W-1:0];
    begin
      logic [LINE_W:0] same_next;
      logic [LINE_W:0] other_first;
      logic other;
      other = !delayed_first_line;
      same_next = line_second_pick[delayed_first_line];
      other_first = line_first_pick[other];
      delayed_second_valid = same_next[LINE_W] || other_first[LINE_W];
      delayed_second_line = delayed_first_line;
      if (other_first[LINE_W] && (!same_next[LINE_W] || seq_before(
              line_seq(
                  other, other_first[LINE_W-1:0]
              ),
              line_seq(
                  delayed_first_line, same_next[LINE_W-1:0])
          ))) begin
        delayed_second_line = other;
      end
      delayed_second_index = (delayed_second_line == delayed_first_line)
          ? same_next[LINE_W-1:0] : other_first[LINE_W-1:0];
    end
  end

  function automatic item_t prompt_item(opener_t opener, opener_t later);
    item_t item;
    logic  opener_is_a;
    item = '0;
    opener_is_a = opener.crystal <= later.crystal;
    item.kind = ITEM_PROMPT;
    item.tag = opener.tag;
    item.stamp = later.stamp;
    item.crystal_a = opener_is_a ? opener.crystal : later.crystal;
    item.crystal_b = opener_is_a ? later.crystal : opener.crystal;
    item.tof = TOF_W'(opener_is_a ? later.stamp - opener.stamp : opener.stamp - later.stamp);
    return item;
  endfunction

  function automatic item_t delayed_item(opener_t opener, opener_t live);
    item_t item;
    logic  opener_is_a;
    item = '0;
    opener_is_a = opener.crystal <= live.crystal;
    item.kind = ITEM_DELAYED;
    item.tag = opener.tag;
    item.stamp = live.stamp;
    item.crystal_a = opener_is_a ? opener.crystal : live.crystal;
    item.crystal_b = opener_is_a ? live.crystal : opener.crystal;
    item.tof = TOF_W'(opener_is_a ? live.stamp - opener.start : opener.start - live.stamp);
    return item;
  endfunction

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

  always_comb begin
    logic [LINE_DEPTH-1:0] first_bit;
    logic [LINE_DEPTH-1:0] second_bit;
    logic finishing;
    item_t first_delayed;
    item_t second_delayed;

    busy_nxt = busy_r;
    current_nxt = current_r;
    prompts_nxt = prompts_r;
    delayeds_nxt = delayeds_r;
    next_nxt = next_r;
    loss_nxt = loss_r;
    loss_stamp_nxt = loss_stamp_r;
    loss_value_nxt = loss_value_r;
    hold_reported_nxt = hold_reported_r;
    o_items[0] = '0;
    o_items[1] = '0;
    o_valid = '0;
    o_ring_release = '0;
    o_line_release = '0;
    o_done_valid = 1'b0;
    o_done_slot = current_r.slot;
    anchor_pop = 1'b0;
    token_pop = 1'b0;
    finishing = 1'b0;

    first_delayed =
        delayed_item(i_line[delayed_first_line][delayed_first_index].info, current_r.info);
    second_delayed =
        delayed_item(i_line[delayed_second_line][delayed_second_index].info, current_r.info);
    first_bit = '0;
    first_bit[delayed_first_index] = 1'b1;
    second_bit = '0;
    second_bit[delayed_second_index] = 1'b1;

    if (busy_r) begin
      // two pairs a clock: prompts first, then delayeds
      if (prompt_first[RING_W]) begin
        o_items[0] = prompt_item(i_ring[prompt_first[RING_W-1:0]].info, current_r.info);
        o_valid[0] = 1'b1;
        if (i_ready) prompts_nxt[prompt_first[RING_W-1:0]] = 1'b0;
        if (prompt_second[RING_W]) begin
          o_items[1] = prompt_item(i_ring[prompt_second[RING_W-1:0]].info, current_r.info);
          o_valid[1] = 1'b1;
          if (i_ready) prompts_nxt[prompt_second[RING_W-1:0]] = 1'b0;
        end else if (delayed_first_valid) begin
          o_items[1] = first_delayed;
          o_valid[1] = 1'b1;
          if (i_ready) delayeds_nxt[delayed_first_line] &= ~first_bit;
        end
      end else if (delayed_first_valid) begin
        o_items[0] = first_delayed;
        o_valid[0] = 1'b1;
        if (i_ready) delayeds_nxt[delayed_first_line] &= ~first_bit;
        if (delayed_second_valid) begin
          o_items[1] = second_delayed;
          o_valid[1] = 1'b1;
          if (i_ready) delayeds_nxt[delayed_second_line] &= ~second_bit;
        end
      end
      finishing = (prompts_nxt == '0) && (delayeds_nxt == '0);
      if (finishing) begin
        busy_nxt = 1'b0;
        o_ring_release = current_r.partners;
        o_line_release = current_r.windows;
        o_done_valid = 1'b1;
      end
    end else if (loss_r != '0) begin
      // loss reports of the time mark just sent
      for (int c = 2; c >= 0; c--) begin
        if (loss_r[c]) begin
          o_items[0] =
              loss_item(loss_stamp_r, loss_cause_e'(4'(LOSS_WINDOW_FULL) + 4'(c)), loss_value_r[c]);
        end
      end
      o_valid[0] = 1'b1;
      if (i_ready) begin
        if (loss_r[0]) loss_nxt[0] = 1'b0;
        else if (loss_r[1]) loss_nxt[1] = 1'b0;
        else loss_nxt[2] = 1'b0;
      end
    end else if (token_first) begin
      o_items[0] = token.item;
      o_valid[0] = 1'b1;
      if (i_ready) begin
        token_pop = 1'b1;
        if (token.item.kind == ITEM_TIME_MARK) begin
          loss_stamp_nxt = token.item.stamp;
          loss_value_nxt[0] = token.window_full;
          loss_value_nxt[1] = token.delay_full;
          loss_value_nxt[2] = i_hold_closed - hold_reported_r;
          hold_reported_nxt = i_hold_closed;
          loss_nxt = {
            i_hold_closed != hold_reported_r, token.delay_full != '0, token.window_full != '0
          };
        end
      end
    end

    // the next anchor starts when the enumerator is free
    load = decided && (!busy_r || finishing) && (loss_r == '0) && !token_first;
    if (load) begin
      anchor_pop = 1'b1;
      busy_nxt = 1'b1;
      current_nxt = head;
      prompts_nxt = prompt_emit;
      delayeds_nxt = delayed_emit;
      next_nxt = next_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      next_r <= '0;
      loss_r <= '0;
      hold_reported_r <= '0;
    end else begin
      busy_r <= busy_nxt;
      next_r <= next_nxt;
      loss_r <= loss_nxt;
      hold_reported_r <= hold_reported_nxt;
    end
  end

  // qualified by busy_r and loss_r
  always_ff @(posedge i_clk) begin
    current_r <= current_nxt;
    prompts_r <= prompts_nxt;
    delayeds_r <= delayeds_nxt;
    loss_stamp_r <= loss_stamp_nxt;
    loss_value_r <= loss_value_nxt;
  end

  assign o_busy = busy_r || !anchor_empty || !token_empty || (loss_r != '0);

`ifndef SYNTHESIS
  // each pair leaves once: a picked bit is never picked again
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r && !load |-> (prompts_nxt & ~prompts_r) == '0);

  // lane 1 only with lane 0
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid[1] |-> o_valid[0]);

  // an anchor is loaded only after its decision time has passed
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> time_at_or_before(
      head.decide, i_proven
  ));

  // emitted pairs only come from live entries
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r |-> (prompts_r & ~i_ring_valid) == '0 && (delayeds_r & ~i_line_valid) == '0);

  // emitted pairs only come from referenced entries
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r |-> (prompts_r & ~current_r.partners) == '0);
`endif

endmodule
