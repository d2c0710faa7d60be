module pcp_coinc_prompt
  import pcp_pkg::*;
  import pcp_coinc_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  item_t                 i_items        [LANES],
    input  logic     [ LANES-1:0] i_valid,
    output logic                  o_ready,
    input  pairing_t              i_settings     [    2],
    input  time_t                 i_horizon,
    input  logic                  i_slot_room,
    input  logic     [       2:0] i_hand_count,
    output logic                  o_in_empty,
    output match_t                o_lanes        [LANES],
    output logic     [ LANES-1:0] o_lane_valid,
    output seq_t                  o_alloc_seq,
    output logic     [       1:0] o_alloc,
    output time_t                 o_alloc_stamp  [    2],
    output crystal_t              o_alloc_crystal[    2],
    output logic     [       1:0] o_alloc_tag,
    output logic     [PROMPT_N:0] o_close,
    output seq_t     [PROMPT_N:0] o_close_seq,
    output score_t   [PROMPT_N:0] o_close_score,
    output seq_t                  o_release,
    output logic     [       1:0] o_open_tags,
    output logic     [       1:0] o_window_full
);

  localparam int IN_CW = $clog2(IN_DEPTH + 1);
  localparam int STREAM_W = $bits(stream_t);
  // list positions, then lane 0 and lane 1
  localparam int CAND_N = OPEN_MAX + 2;

  logic [1:0] in_push;
  logic [STREAM_W-1:0] in_data[2];
  logic [1:0] in_pop;
  logic [STREAM_W-1:0] in_head[2];
  logic [IN_CW-1:0] in_count;

  open_t list_r[OPEN_MAX];
  logic [OPEN_MAX-1:0] list_valid_r;
  open_t list_nxt[OPEN_MAX];
  logic [OPEN_MAX-1:0] list_valid_nxt;
  seq_t alloc_r, alloc_nxt;

  stream_t head[2];
  logic [1:0] take;
  logic room;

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

  assign head[0] = stream_t'(in_head[0]);
  assign head[1] = stream_t'(in_head[1]);
  assign room = i_slot_room && (i_hand_count <= 3'(HAND_DEPTH - 2));
  assign take = room ? {in_count >= IN_CW'(2), in_count != '0} : 2'b00;
  assign in_pop = {1'b0, take[0]} + {1'b0, take[1]};
  assign o_in_empty = in_count == '0;

  // match of both lanes against the list and each other
  always_comb begin
    open_t cand[CAND_N];
    logic [CAND_N-1:0] cand_valid;
    logic [CAND_N-1:0][CAND_N-1:0] covered;
    logic [CAND_N-1:0] keep;
    logic [CAND_N-1:0] remove;
    logic [1:0] single;
    logic [1:0] kept;
    logic [1:0] dropped;
    seq_t next;
    logic last_valid;
    time_t last_time;
    logic bound_valid;
    int slot;
    logic [4:0] count;
    score_t score;
    sum_t sum;
    int position;

    for (int i = 0; i < OPEN_MAX; i++) cand[i] = list_r[i];
    cand_valid = {2'b00, list_valid_r};
    covered = '0;
    kept = '0;
    dropped = '0;
    next = alloc_r;
    o_alloc = '0;
    o_alloc_stamp[0] = head[0].stamp;
    o_alloc_stamp[1] = head[1].stamp;
    o_alloc_crystal[0] = head[0].crystal;
    o_alloc_crystal[1] = head[1].crystal;
    o_alloc_tag = '0;
    slot = 0;
    count = '0;
    score = '0;
    sum = '0;
    position = 0;

    for (int l = 0; l < LANES; l++) begin
      single[l] = take[l] && head[l].kind == ITEM_SINGLE;
      o_lanes[l] = '0;
      o_lanes[l].entry = head[l];
      cand[OPEN_MAX+l] = '0;
      cand[OPEN_MAX+l].stamp = head[l].stamp;
      cand[OPEN_MAX+l].tag = head[l].tag;
      cand[OPEN_MAX+l].sector = head[l].sector;
      cand[OPEN_MAX+l].energy = head[l].energy;
      cand[OPEN_MAX+l].seq = next;
      if (single[l]) begin
        for (int j = 0; j < OPEN_MAX + l; j++) begin
          covered[OPEN_MAX+l][j] = cand_valid[j] &&
              in_window(cand[j].stamp, head[l].stamp, i_settings[cand[j].tag].window);
        end
        count = ones(16'(covered[OPEN_MAX+l]));
        dropped[l] = count >= 5'(OPEN_MAX);
        kept[l] = !dropped[l];
        if (dropped[l]) covered[OPEN_MAX+l] = '0;
      end

      // lane output: partners by list position, lane 0 at position OPEN_MAX
      o_lanes[l].single = kept[l];
      o_lanes[l].dropped = dropped[l];
      o_lanes[l].seq = next;
      for (int j = 0; j < PROMPT_N; j++) begin
        o_lanes[l].partners[j] = covered[OPEN_MAX+l][j];
        o_lanes[l].pass[j] =
            pass_bit(i_settings[cand[j].tag].fov_mask, cand[j].sector, head[l].sector);
        o_lanes[l].partner_seq[j] = cand[j].seq;
      end

      if (kept[l]) begin
        cand_valid[OPEN_MAX+l] = 1'b1;
        o_alloc[slot] = 1'b1;
        o_alloc_stamp[slot] = head[l].stamp;
        o_alloc_crystal[slot] = head[l].crystal;
        o_alloc_tag[slot] = head[l].tag;
        slot = slot + 1;
        next = next + 1'b1;
      end
    end
    alloc_nxt = next;
    o_lane_valid = take;

    // scores: each window sees its later partners in stream order
    for (int j = 0; j < CAND_N; j++) begin
      score = '0;
      if (j >= OPEN_MAX) begin
        // earlier partners, the first of an equal sum winning
        for (int k = 0; k < CAND_N; k++) begin
          if (covered[j][k]) begin
            score.mult = mult_add(score.mult, 2'd1);
            sum = energy_sum(cand[j].energy, cand[k].energy);
            if (pass_bit(
                    i_settings[cand[k].tag].fov_mask, cand[k].sector, cand[j].sector
                ) && (!score.best_valid || above(
                    16'(sum), 16'(score.best_sum)
                ))) begin
              score.best_valid = 1'b1;
              score.best_sum = sum;
              score.best = cand[k].seq;
            end
          end
        end
      end else begin
        score = cand[j].score;
      end
      for (int k = OPEN_MAX; k < CAND_N; k++) begin
        if (k > j && covered[k][j]) begin
          score.mult = mult_add(score.mult, 2'd1);
          sum = energy_sum(cand[j].energy, cand[k].energy);
          if (pass_bit(
                  i_settings[cand[j].tag].fov_mask, cand[j].sector, cand[k].sector
              ) && (!score.best_valid || above(
                  16'(sum), 16'(score.best_sum)
              ))) begin
            score.best_valid = 1'b1;
            score.best_sum = sum;
            score.best = cand[k].seq;
          end
        end
      end
      cand[j].score = score;
    end

    // windows passed by the later single, or by the horizon while nothing waits
    last_valid = take[0] && head[0].kind == ITEM_SINGLE;
    last_time  = head[0].stamp;
    if (take[1] && head[1].kind == ITEM_SINGLE) begin
      last_valid = 1'b1;
      last_time  = head[1].stamp;
    end
    bound_valid = in_count == '0;
    remove = '0;
    for (int j = 0; j < CAND_N; j++) begin
      if (cand_valid[j]) begin
        if (last_valid)
          remove[j] = past_window(cand[j].stamp, last_time, i_settings[cand[j].tag].window);
        else if (bound_valid)
          remove[j] = past_window(cand[j].stamp, i_horizon, i_settings[cand[j].tag].window);
      end
    end
    keep = cand_valid & ~remove;

    for (int j = 0; j <= PROMPT_N; j++) begin
      o_close[j] = remove[j];
      o_close_seq[j] = cand[j].seq;
      o_close_score[j] = cand[j].score;
    end
    o_release = alloc_nxt;

    // the list keeps its order when windows leave
    list_valid_nxt = '0;
    for (int i = 0; i < OPEN_MAX; i++) list_nxt[i] = list_r[i];
    begin
      position = 0;
      for (int j = 0; j < CAND_N; j++) begin
        if (keep[j] && position < OPEN_MAX) begin
          list_nxt[position] = cand[j];
          list_valid_nxt[position] = 1'b1;
          position = position + 1;
        end
      end
    end

    o_open_tags = '0;
    for (int i = 0; i < OPEN_MAX; i++) begin
      if (list_valid_r[i]) o_open_tags[list_r[i].tag] = 1'b1;
    end
    o_window_full = dropped;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_valid_r <= '0;
      alloc_r <= '0;
    end else begin
      list_valid_r <= list_valid_nxt;
      alloc_r <= alloc_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    list_r <= list_nxt;
  end

  assign o_alloc_seq = alloc_r;

`ifndef SYNTHESIS
  // the list never holds more than OPEN_MAX open windows
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ones(
      16'(list_valid_nxt)
  ) <= 5'(OPEN_MAX));

  // the list stays packed
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((list_valid_r + 1'b1) & list_valid_r) == '0);
`endif

endmodule
