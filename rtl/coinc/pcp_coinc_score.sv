module pcp_coinc_score
  import pcp_pkg::*;
  import pcp_coinc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input pairing_t i_settings[2],
    input lane_t i_lanes[LANES],
    input logic [LANES-1:0] i_lane_valid,
    input line_pos_t i_base[2],
    input look_t i_look[2][LOOK],
    input logic [1:0] i_push,
    input line_pos_t i_push_slot[2],
    input logic [1:0] i_push_tag,
    output score_t o_score[2][LINE_ROWS][LINE_BANKS],
    output logic [1:0][LINE_ROWS-1:0][LINE_BANKS-1:0] o_hit,
    output seq_t o_last_hit[2][LINE_ROWS][LINE_BANKS],
    output delayed_t o_delayed[BUF_DEPTH],
    output logic [LANES-1:0] o_mixed
);

  // windows of each anchor in opener order, and its best window a clock later
  typedef struct packed {
    logic [OPEN_MAX-1:0]            valid;
    logic [OPEN_MAX-1:0][WID_W-1:0] wid;
    logic [OPEN_MAX-1:0]            pass;
    logic [MULT_W-1:0]              mult;
  } slots_t;

  typedef struct packed {
    logic valid;
    wid_t wid;
  } chosen_t;

  slots_t slots_r[BUF_DEPTH];
  chosen_t chosen_r[BUF_DEPTH];

  // first step: sums, masks and the order of the windows
  logic [LANES-1:0] live;
  line_pos_t place[2][LOOK];
  sum_t sum[LANES][2][LOOK];
  logic [LANES-1:0][1:0][LOOK-1:0] pass;
  logic [LANES-1:0][1:0][LOOK-1:0] passing;
  slots_t made[LANES];

  // second step, one clock later: the window scores and the best windows
  logic [LANES-1:0] live_r;
  seq_t seq_r[LANES];
  line_pos_t base_r[2];
  seq_t look_seq_r[2][LOOK];
  logic [LANES-1:0][1:0][LOOK-1:0] windows_r;
  logic [LANES-1:0][1:0][LOOK-1:0] passing_r;
  sum_t sum_r[LANES][2][LOOK];
  chosen_t chosen[LANES];

  // fresh windows, cleared a clock after the push since no lane reads them sooner
  logic [1:0] push_r;
  line_pos_t push_slot_r[2];
  logic [1:0] push_tag_r;

  always_comb begin
    for (int i = 0; i < LANES; i++) live[i] = i_lane_valid[i] && i_lanes[i].match.single;
    for (int l = 0; l < 2; l++) begin
      for (int k = 0; k < LOOK; k++) place[l][k] = line_pos_add(i_base[l], BANK_W'(k));
    end
  end

  // energy sums and masks of the windows around each lane
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      for (int l = 0; l < 2; l++) begin
        logic [MAX_SECTORS-1:0] row;
        row = pass_row(i_settings[l].fov_mask, i_lanes[i].match.entry.sector);
        for (int k = 0; k < LOOK; k++) begin
          sum[i][l][k] = energy_sum(i_look[l][k].energy, i_lanes[i].match.entry.energy);
          pass[i][l][k] = row[i_look[l][k].sector];
          passing[i][l][k] = live[i] && i_lanes[i].windows[l][k] && pass[i][l][k];
        end
      end
    end
  end

  // delayed partners of each lane in opener order
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      logic [3:0] count;
      made[i] = '0;
      o_mixed[i] = 1'b0;
      for (int l = 0; l < 2; l++) begin
        for (int k = 0; k < LOOK; k++) begin
          logic [LOOK-1:0] earlier;
          logic [3:0] rank;
          for (int m = 0; m < LOOK; m++) begin
            earlier[m] = i_lanes[i].windows[1-l][m] &&
                seq_before(i_look[1-l][m].seq, i_look[l][k].seq);
          end
          rank = count_look(i_lanes[i].windows[l] & LOOK'((1 << k) - 1)) + count_look(earlier);
          for (int s = 0; s < OPEN_MAX; s++) begin
            if (i_lanes[i].windows[l][k] && rank == 4'(s)) begin
              made[i].valid[s] = 1'b1;
              made[i].wid[s]   = made[i].wid[s] | {l[0], place[l][k]};
              made[i].pass[s]  = made[i].pass[s] | pass[i][l][k];
            end
          end
        end
        if (i_lanes[i].windows[l] != '0 && l[0] != i_lanes[i].match.entry.tag) o_mixed[i] = 1'b1;
      end
      count = count_look(i_lanes[i].windows[0]) + count_look(i_lanes[i].windows[1]);
      made[i].mult = (count > 4'(2)) ? 2'd2 : 2'(count);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
      push_r <= '0;
    end else begin
      live_r <= live;
      push_r <= i_push;
    end
  end

  // qualified by push_r
  always_ff @(posedge i_clk) begin
    push_slot_r <= i_push_slot;
    push_tag_r  <= i_push_tag;
  end

  // qualified by live_r
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < LANES; i++) begin
      seq_r[i] <= i_lanes[i].match.seq;
      windows_r[i] <= i_lanes[i].windows;
      if (live[i]) slots_r[BUF_W'(i_lanes[i].match.seq)] <= made[i];
    end
    for (int l = 0; l < 2; l++) begin
      for (int k = 0; k < LOOK; k++) look_seq_r[l][k] <= i_look[l][k].seq;
    end
    base_r <= i_base;
    passing_r <= passing;
    sum_r <= sum;
  end

  // best window of each lane; the earlier opener wins a tie
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      best_t best[2];
      seq_t best_seq[2];
      line_pos_t best_place[2];
      for (int l = 0; l < 2; l++) begin
        logic [BEST_N-1:0][SUM_W-1:0] sums;
        for (int k = 0; k < LOOK; k++) sums[k] = sum_r[i][l][k];
        best[l] = best_of(passing_r[i][l], sums);
        best_seq[l] = '0;
        best_place[l] = '0;
        for (int k = 0; k < LOOK; k++) begin
          if (best[l].index == 4'(k)) begin
            best_seq[l]   = look_seq_r[l][k];
            best_place[l] = line_pos_add(base_r[l], BANK_W'(k));
          end
        end
      end
      chosen[i].valid = best[0].valid || best[1].valid;
      chosen[i].wid   = {1'b0, best_place[0]};
      if (best[1].valid && (!best[0].valid || above(
              16'(best[1].sum), 16'(best[0].sum)
          ) || (best[1].sum == best[0].sum && seq_before(
              best_seq[1], best_seq[0]
          )))) begin
        chosen[i].wid = {1'b1, best_place[1]};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < LANES; i++) begin
      if (live_r[i]) chosen_r[BUF_W'(seq_r[i])] <= chosen[i];
    end
  end

  always_comb begin
    for (int j = 0; j < BUF_DEPTH; j++) begin
      o_delayed[j].valid = slots_r[j].valid;
      o_delayed[j].wid = slots_r[j].wid;
      o_delayed[j].pass = slots_r[j].pass;
      o_delayed[j].mult = slots_r[j].mult;
      o_delayed[j].best_valid = chosen_r[j].valid;
      o_delayed[j].best = chosen_r[j].wid;
    end
  end

  // One line of window scores per epoch tag, in the banks of the delay line.
  // Both lanes update in stream order; a later lane wins only with a larger sum.
  for (genvar l = 0; l < 2; l++) begin : g_line
    score_t score_r[LINE_ROWS][LINE_BANKS];
    logic [LINE_ROWS-1:0][LINE_BANKS-1:0] hit_r;
    seq_t last_hit_r[LINE_ROWS][LINE_BANKS];
    logic [LINE_BANKS-1:0] base_bank;
    logic [ROW_W-1:0] bank_row[LINE_BANKS];
    score_t position_score[LOOK];
    logic [LOOK-1:0] position_hit;
    seq_t position_last[LOOK];
    score_t bank_score[LINE_BANKS];
    logic [LINE_BANKS-1:0] bank_hit;
    seq_t bank_last[LINE_BANKS];

    always_comb begin
      score_t read[LINE_BANKS];
      for (int b = 0; b < LINE_BANKS; b++) begin
        base_bank[b] = base_r[l].bank == BANK_W'(b);
        bank_row[b] = (BANK_W'(b) < base_r[l].bank) ? base_r[l].row + 1'b1 : base_r[l].row;
        read[b] = score_r[bank_row[b]][b];
      end
      for (int k = 0; k < LOOK; k++) begin
        score_t value;
        logic [LANES-1:0] hits;
        logic first_wins;
        logic second_wins;
        value = '0;
        for (int e = 0; e < LINE_BANKS; e++) begin
          value = value | (read[(e+k)%LINE_BANKS] & {$bits(score_t) {base_bank[e]}});
        end
        for (int i = 0; i < LANES; i++) hits[i] = live_r[i] && windows_r[i][l][k];
        first_wins = passing_r[0][l][k] &&
            (!value.best_valid || above(16'(sum_r[0][l][k]), 16'(value.best_sum)));
        second_wins = passing_r[1][l][k] &&
            (first_wins ? above(16'(sum_r[1][l][k]), 16'(sum_r[0][l][k])) :
             (!value.best_valid || above(16'(sum_r[1][l][k]), 16'(value.best_sum))));
        position_score[k].mult = mult_add(value.mult, 2'(hits[0]) + 2'(hits[1]));
        position_score[k].best_valid = value.best_valid || first_wins || second_wins;
        position_score[k].best_sum = second_wins ? sum_r[1][l][k]
            : first_wins ? sum_r[0][l][k] : value.best_sum;
        position_score[k].best_seq = second_wins ? seq_r[1] : first_wins ? seq_r[0]
            : value.best_seq;
        position_hit[k] = |hits;
        position_last[k] = hits[1] ? seq_r[1] : seq_r[0];
      end

      // positions back into their banks
      for (int b = 0; b < LINE_BANKS; b++) begin
        bank_score[b] = '0;
        bank_hit[b]   = 1'b0;
        bank_last[b]  = '0;
        for (int e = 0; e < LINE_BANKS; e++) begin
          bank_score[b] = bank_score[b] |
              (position_score[(b+LINE_BANKS-e)%LINE_BANKS] & {$bits(score_t) {base_bank[e]}});
          bank_hit[b] = bank_hit[b] | (position_hit[(b+LINE_BANKS-e)%LINE_BANKS] && base_bank[e]);
          bank_last[b] = bank_last[b]
              | (position_last[(b+LINE_BANKS-e)%LINE_BANKS] & {SEQ_W{base_bank[e]}});
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        hit_r <= '0;
      end else begin
        for (int b = 0; b < LINE_BANKS; b++) begin
          if (bank_hit[b]) hit_r[bank_row[b]][b] <= 1'b1;
        end
        for (int i = 0; i < LANES; i++) begin
          if (push_r[i] && push_tag_r[i] == l[0] && push_slot_r[i].bank < BANK_W'(LINE_BANKS)) begin
            hit_r[push_slot_r[i].row][push_slot_r[i].bank] <= 1'b0;
          end
        end
      end
    end

    // scores of fresh windows start at zero; qualified by hit_r and the line pointers
    always_ff @(posedge i_clk) begin
      for (int b = 0; b < LINE_BANKS; b++) begin
        if (bank_hit[b]) begin
          score_r[bank_row[b]][b] <= bank_score[b];
          last_hit_r[bank_row[b]][b] <= bank_last[b];
        end
      end
      for (int i = 0; i < LANES; i++) begin
        if (push_r[i] && push_tag_r[i] == l[0] && push_slot_r[i].bank < BANK_W'(LINE_BANKS)) begin
          score_r[push_slot_r[i].row][push_slot_r[i].bank] <= '0;
        end
      end
    end

    assign o_score[l] = score_r;
    assign o_hit[l] = hit_r;
    assign o_last_hit[l] = last_hit_r;
  end

`ifndef SYNTHESIS
  // a live single pairs with at most OPEN_MAX windows
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live[0] |-> count_look(
      i_lanes[0].windows[0]
  ) + count_look(
      i_lanes[0].windows[1]
  ) <= 4'(OPEN_MAX));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) live[1] |-> count_look(
      i_lanes[1].windows[0]
  ) + count_look(
      i_lanes[1].windows[1]
  ) <= 4'(OPEN_MAX));
`endif

endmodule
