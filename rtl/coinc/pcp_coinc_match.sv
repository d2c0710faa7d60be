module pcp_coinc_match
  import pcp_pkg::*;
  import pcp_coinc_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  item_t                  i_items      [LANES],
    input  logic       [LANES-1:0] i_valid,
    output logic                   o_ready,
    input  pairing_t               i_settings   [    2],
    input  seq_t                   i_head,
    input  logic                   i_token_room,
    input  logic       [      1:0] i_take,
    output match_t                 o_lanes      [LANES],
    output lane_head_t             o_heads      [LANES],
    output logic       [LANES-1:0] o_lane_valid,
    output logic       [      1:0] o_window_full,
    output logic                   o_bound_valid,
    output time_t                  o_bound
);

  // input queue, oldest entry first, so that the next two entries need no read port
  stream_t in_r[IN_DEPTH];
  logic [IN_W:0] in_count_r;
  logic [1:0] in_push;
  logic [1:0] in_pop;
  stream_t in_entry[LANES];

  // Open prompt windows, oldest first, by the low bits of their ends. Each holds
  // the last single looked at, ref_r, so a single less than 2^NEAR_SHIFT after it
  // is compared on the low bits alone, and a later one falls in none of them.
  localparam int NEAR_SHIFT = WINDOW_W;
  localparam int NEAR_W = WINDOW_W + 2;

  logic [OPEN_MAX-1:0] list_valid_r, list_valid_nxt;
  logic [NEAR_W-1:0] list_end_r[OPEN_MAX], list_end_nxt[OPEN_MAX];
  seq_t list_seq_r[OPEN_MAX], list_seq_nxt[OPEN_MAX];

  time_t ref_r, ref_nxt;
  logic [TIME_W-1:NEAR_SHIFT] ref_next_r, ref_next_nxt;
  seq_t tail_r, tail_nxt;
  logic [31:0] window_full_r, window_full_nxt;

  // hand-over queue to the delayed match
  match_t hand_r[HAND_DEPTH];
  logic [HAND_W-1:0] hand_wr_r, hand_rd_r;
  logic [HAND_W:0] hand_count_r;
  logic [1:0] hand_push;
  match_t hand_in[LANES];
  lane_head_t head_r[LANES], head_nxt[LANES];

  stream_t item[LANES];
  logic [LANES-1:0] have;
  logic [LANES-1:0] single;
  logic [WINDOW_W-1:0] window[LANES];
  logic [LANES-1:0][OPEN_MAX-1:0] contains;
  logic pair;
  logic [LANES-1:0] keep;
  logic [3:0] count_second;
  logic room;
  logic load;
  logic pending_valid_r, pending_valid_nxt;
  time_t pending_r, pending_nxt;

  // only the fields that the unit reads are queued
  // verilator lint_off UNUSEDSIGNAL
  function automatic stream_t stream_entry(item_t value);
    stream_t entry;
    entry.kind = value.kind;
    entry.tag = value.tag;
    entry.stamp = value.stamp;
    entry.sector = value.sector;
    entry.crystal = value.crystal_a;
    entry.energy = value.energy;
    entry.flag = value.flag;
    entry.code = value.code;
    entry.value = value.value;
    return entry;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // queue, two in and up to two out
  assign o_ready = in_count_r <= (IN_W + 1)'(IN_DEPTH - LANES);
  assign in_push = o_ready ? {i_valid[1] && i_valid[0], i_valid[0]} : 2'b00;
  assign in_entry[0] = stream_entry(i_items[0]);
  assign in_entry[1] = stream_entry(i_items[1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_count_r <= '0;
    end else begin
      in_count_r <= in_count_r + (IN_W + 1)'(in_push[0]) + (IN_W + 1)'(in_push[1])
          - (IN_W + 1)'(in_pop[0]) - (IN_W + 1)'(in_pop[1]);
    end
  end

  // entries move up by the number taken; new ones land behind the rest
  always_ff @(posedge i_clk) begin
    logic [IN_W:0] kept;
    kept = in_count_r - (IN_W + 1)'(in_pop[0]) - (IN_W + 1)'(in_pop[1]);
    for (int j = 0; j < IN_DEPTH; j++) begin
      if (in_pop == 2'b11) begin
        if (j + 2 < IN_DEPTH) in_r[j] <= in_r[j+2];
      end else if (in_pop == 2'b01) begin
        if (j + 1 < IN_DEPTH) in_r[j] <= in_r[j+1];
      end
      if (in_push[0] && (IN_W + 1)'(j) == kept) in_r[j] <= in_entry[0];
      if (in_push[1] && (IN_W + 1)'(j) == kept + 1'b1) in_r[j] <= in_entry[1];
    end
  end

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      item[i]   = in_r[i];
      have[i]   = in_count_r > (IN_W + 1)'(i);
      single[i] = have[i] && item[i].kind == ITEM_SINGLE;
      window[i] = i_settings[item[i].tag].window;
    end
  end

  // partners among the open windows
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      logic near;
      near = (item[i].stamp[TIME_W-1:NEAR_SHIFT] == ref_r[TIME_W-1:NEAR_SHIFT])
          || (item[i].stamp[TIME_W-1:NEAR_SHIFT] == ref_next_r
          && above(16'(ref_r[NEAR_SHIFT-1:0]), 16'(item[i].stamp[NEAR_SHIFT-1:0])));
      for (int j = 0; j < OPEN_MAX; j++) begin
        logic [NEAR_W-1:0] left;
        left = NEAR_W'(time_sub(TIME_W'(list_end_r[j]), TIME_W'(item[i].stamp[NEAR_W-1:0])));
        contains[i][j] = list_valid_r[j] && near && !left[NEAR_W-1];
      end
    end
    pair = in_window(item[0].stamp, item[1].stamp, window[0]);
    keep[0] = single[0] && !(&contains[0]);
    count_second = count8(contains[1]) + 4'(keep[0] && pair);
    keep[1] = single[1] && (count_second < 4'(OPEN_MAX));
  end

  assign room   = (seq_t'(tail_r - i_head) <= seq_t'(BUF_DEPTH - LANES)) && i_token_room;
  assign load   = (hand_count_r <= (HAND_W + 1)'(HAND_DEPTH - LANES)) && have[0] && room;
  assign in_pop = load ? have : 2'b00;

  // windows still open after the batch, compacted oldest first by their rank
  always_comb begin
    logic [OPEN_MAX+1:0] survive;
    logic [NEAR_W-1:0] stop[OPEN_MAX+2];
    seq_t seq[OPEN_MAX+2];
    logic [3:0] rank[OPEN_MAX+2];

    for (int j = 0; j < OPEN_MAX; j++) begin
      survive[j] = single[1] ? contains[1][j] : single[0] ? contains[0][j] : list_valid_r[j];
      stop[j] = list_end_r[j];
      seq[j] = list_seq_r[j];
    end
    survive[OPEN_MAX]   = keep[0] && (!single[1] || pair);
    survive[OPEN_MAX+1] = keep[1];
    for (int i = 0; i < LANES; i++) begin
      stop[OPEN_MAX+i] = NEAR_W'(time_add(TIME_W'(item[i].stamp[NEAR_W-1:0]), TIME_W'(window[i])));
    end
    seq[OPEN_MAX]   = tail_r;
    seq[OPEN_MAX+1] = tail_r + seq_t'(keep[0]);

    for (int j = 0; j < OPEN_MAX + 2; j++) begin
      logic [OPEN_MAX+1:0] ahead;
      ahead   = survive & ((OPEN_MAX + 2)'(1) << j) - 1'b1;
      rank[j] = 4'(ones(16'(ahead)));
    end

    list_valid_nxt = '0;
    for (int r = 0; r < OPEN_MAX; r++) begin
      list_end_nxt[r] = '0;
      list_seq_nxt[r] = '0;
      for (int j = r; j < OPEN_MAX + 2; j++) begin
        if (survive[j] && rank[j] == 4'(r)) begin
          list_valid_nxt[r] = 1'b1;
          list_end_nxt[r]   = list_end_nxt[r] | stop[j];
          list_seq_nxt[r]   = list_seq_nxt[r] | seq[j];
        end
      end
    end
  end

  // lanes into the delayed match; dropped singles leave here
  always_comb begin
    match_t made[LANES];
    logic [LANES-1:0] made_valid;
    logic [LANES-1:0] drop;
    logic [LANES-1:0] mark;

    tail_nxt = tail_r;
    window_full_nxt = window_full_r;
    o_window_full = '0;
    hand_push = '0;

    for (int i = 0; i < LANES; i++) begin
      drop[i] = single[i] && !keep[i];
      mark[i] = have[i] && item[i].kind == ITEM_TIME_MARK;
      made[i] = '0;
      made[i].entry = item[i];
      made[i].single = single[i];
      made[i].seq = tail_r + seq_t'(i == 1 && keep[0]);
      made[i].partners[OPEN_MAX-1:0] = contains[i];
      for (int j = 0; j < OPEN_MAX; j++) made[i].partner_seq[j] = list_seq_r[j];
      made[i].partner_seq[OPEN_MAX] = tail_r;
      made_valid[i] = have[i] && (!single[i] || keep[i]);
    end
    made[1].partners[OPEN_MAX] = keep[0] && pair;

    // losses up to each time mark; a time mark is never a single
    made[0].window_full = window_full_r;
    made[1].window_full = mark[0] ? '0 : count_add(window_full_r, 4'(drop[0]));
    hand_in[0] = made_valid[0] ? made[0] : made[1];
    hand_in[1] = made[1];

    ref_nxt = ref_r;
    ref_next_nxt = ref_next_r;
    if (load && single[1]) begin
      ref_nxt = item[1].stamp;
      ref_next_nxt = item[1].stamp[TIME_W-1:NEAR_SHIFT] + 1'b1;
    end else if (load && single[0]) begin
      ref_nxt = item[0].stamp;
      ref_next_nxt = item[0].stamp[TIME_W-1:NEAR_SHIFT] + 1'b1;
    end

    if (load) begin
      tail_nxt = tail_r + seq_t'(keep[0]) + seq_t'(keep[1]);
      window_full_nxt = mark[1] ? '0 :
          mark[0] ? 32'(drop[1]) : count_add(window_full_r, 4'(drop[0]) + 4'(drop[1]));
      o_window_full = 2'(drop[0]) + 2'(drop[1]);
      hand_push = {made_valid[0] && made_valid[1], made_valid[0] || made_valid[1]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_valid_r <= '0;
      tail_r <= '0;
      window_full_r <= '0;
      hand_wr_r <= '0;
      hand_rd_r <= '0;
      hand_count_r <= '0;
    end else begin
      if (load) list_valid_r <= list_valid_nxt;
      tail_r <= tail_nxt;
      window_full_r <= window_full_nxt;
      hand_wr_r <= hand_wr_r + HAND_W'(hand_push[0]) + HAND_W'(hand_push[1]);
      hand_rd_r <= hand_rd_r + HAND_W'(i_take);
      hand_count_r <= hand_count_r + (HAND_W + 1)'(hand_push[0]) + (HAND_W + 1)'(hand_push[1])
          - (HAND_W + 1)'(i_take);
    end
  end

  // qualified by list_valid_r and the hand-over pointers
  always_ff @(posedge i_clk) begin
    ref_r <= ref_nxt;
    ref_next_r <= ref_next_nxt;
    if (load) begin
      list_end_r <= list_end_nxt;
      list_seq_r <= list_seq_nxt;
    end
    if (hand_push[0]) hand_r[hand_wr_r] <= hand_in[0];
    if (hand_push[1]) hand_r[hand_wr_r+1'b1] <= hand_in[1];
  end

  // only the time, tag and kind of a lane are read here
  // verilator lint_off UNUSEDSIGNAL
  function automatic lane_head_t head_of(match_t lane);
    lane_head_t head;
    head.stamp = lane.entry.stamp;
    head.tag = lane.entry.tag;
    head.single = lane.single;
    return head;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // The first two lanes of the queue after this clock's take, for each take, so
  // that the take only selects. The delayed match reads these registers rather
  // than the queue, whose read pointer fans out to every field.
  always_comb begin
    lane_head_t candidate[3][LANES];
    for (int t = 0; t < 3; t++) begin
      for (int p = 0; p < LANES; p++) begin
        logic [HAND_W:0] k;
        logic [HAND_W:0] q;
        k = (HAND_W + 1)'(t + p);
        q = k - hand_count_r;
        candidate[t][p] = '0;
        if (k < hand_count_r) candidate[t][p] = head_of(hand_r[hand_rd_r+HAND_W'(k)]);
        else if (q == '0 && hand_push[0]) candidate[t][p] = head_of(hand_in[0]);
        else if (q == (HAND_W + 1)'(1) && hand_push[1]) candidate[t][p] = head_of(hand_in[1]);
      end
    end
    for (int p = 0; p < LANES; p++) head_nxt[p] = candidate[i_take][p];
  end

  // qualified by the hand-over count
  always_ff @(posedge i_clk) begin
    head_r <= head_nxt;
  end

  assign o_heads = head_r;
  assign o_lanes[0] = hand_r[hand_rd_r];
  assign o_lanes[1] = hand_r[hand_rd_r+1'b1];
  assign o_lane_valid = {hand_count_r >= (HAND_W + 1)'(2), hand_count_r != '0};

  // Every single not yet through this stage is at or after o_bound, the oldest
  // one, the hand-over queue first. It is registered, which is safe because a
  // single that entered since was sent after the horizon of that clock.
  always_comb begin
    logic [IN_DEPTH-1:0] in_single;
    logic [HAND_DEPTH-1:0] hand_single;
    logic [HAND_W-1:0] hand_age[HAND_DEPTH];
    logic [IN_DEPTH-1:0] in_first;
    logic [HAND_DEPTH-1:0] hand_first;
    time_t in_stamp;
    time_t hand_stamp;

    for (int j = 0; j < IN_DEPTH; j++) begin
      in_single[j] = (IN_W + 1)'(j) < in_count_r && in_r[j].kind == ITEM_SINGLE;
    end
    for (int j = 0; j < HAND_DEPTH; j++) begin
      hand_age[j] = HAND_W'(j) - hand_rd_r;
      hand_single[j] = (HAND_W + 1)'(hand_age[j]) < hand_count_r && hand_r[j].single;
    end
    in_stamp = '0;
    for (int j = 0; j < IN_DEPTH; j++) begin
      in_first[j] = in_single[j] && (in_single & IN_DEPTH'((1 << j) - 1)) == '0;
      in_stamp = in_stamp | (in_r[j].stamp & {TIME_W{in_first[j]}});
    end
    hand_stamp = '0;
    for (int j = 0; j < HAND_DEPTH; j++) begin
      hand_first[j] = hand_single[j];
      for (int m = 0; m < HAND_DEPTH; m++) begin
        if (hand_single[m] && hand_age[m] < hand_age[j]) hand_first[j] = 1'b0;
      end
      hand_stamp = hand_stamp | (hand_r[j].entry.stamp & {TIME_W{hand_first[j]}});
    end
    pending_valid_nxt = (hand_single != '0) || (in_single != '0);
    pending_nxt = (hand_single != '0) ? hand_stamp : in_stamp;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_valid_r <= 1'b0;
    end else begin
      pending_valid_r <= pending_valid_nxt;
    end
  end

  // qualified by pending_valid_r
  always_ff @(posedge i_clk) begin
    pending_r <= pending_nxt;
  end

  assign o_bound_valid = pending_valid_r;
  assign o_bound = pending_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid[1] |-> i_valid[0]);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_count_r <= (IN_W + 1)'(IN_DEPTH));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hand_count_r <= (HAND_W + 1)'(HAND_DEPTH));

  // at most OPEN_MAX windows are open after any single
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> count8(
      contains[0]
  ) + 4'(keep[0]) <= 4'(OPEN_MAX));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load && single[1] |-> count_second + 4'(keep[1]) <= 4'(OPEN_MAX));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take <= 2'd2);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (HAND_W + 1)'(i_take) <= hand_count_r);

  // the head registers follow the queue
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lane_valid[0] |-> head_r[0] == head_of(
      hand_r[hand_rd_r]
  ));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lane_valid[1] |-> head_r[1] == head_of(
      hand_r[hand_rd_r+1'b1]
  ));
`endif

endmodule
