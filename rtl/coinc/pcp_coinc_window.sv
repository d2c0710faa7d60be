module pcp_coinc_window
  import pcp_pkg::*;
  import pcp_coinc_pkg::*;
(
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  pairing_t                                        i_settings   [        2],
    input  lane_t                                           i_lanes      [    LANES],
    input  logic     [    LANES-1:0]                        i_lane_valid,
    input  logic     [    LANES-1:0]                        i_mixed,
    input  logic     [BUF_DEPTH-1:0]                        i_decided,
    input  logic     [BUF_DEPTH-1:0]                        i_free,
    output info_t                                           o_info       [BUF_DEPTH],
    output score_t                                          o_score      [BUF_DEPTH],
    output logic     [BUF_DEPTH-1:0][PART_N-1:0]            o_partners,
    output logic     [BUF_DEPTH-1:0][PART_N-1:0]            o_pass,
    output logic     [BUF_DEPTH-1:0][PART_N-1:0][SEQ_W-1:0] o_partner_seq,
    output seq_t                                            o_last_ref   [BUF_DEPTH],
    output time_t                                           o_decide     [BUF_DEPTH],
    output logic     [BUF_DEPTH-1:0]                        o_complete,
    output logic     [BUF_DEPTH-1:0]                        o_valid
);

  localparam int CAND_N = PART_N + 1;

  info_t info_r[BUF_DEPTH];
  score_t score_r[BUF_DEPTH], score_nxt[BUF_DEPTH];
  logic [BUF_DEPTH-1:0][PART_N-1:0] partners_r;
  logic [BUF_DEPTH-1:0][PART_N-1:0] pass_r;
  logic [BUF_DEPTH-1:0][PART_N-1:0][SEQ_W-1:0] partner_seq_r;
  seq_t last_ref_r[BUF_DEPTH], last_ref_nxt[BUF_DEPTH];
  time_t decide_r[BUF_DEPTH];
  logic [BUF_DEPTH-1:0] complete_r, complete_nxt;
  logic [BUF_DEPTH-1:0] valid_r, valid_nxt;

  // first step: partner reads, sums and masks
  logic [LANES-1:0] live;
  logic [PART_N-1:0] joined_at;
  logic joined;
  info_t own[LANES];
  seq_t own_seq[LANES];
  logic [BUF_W-1:0] own_index[LANES];
  logic [LANES-1:0][CAND_N-1:0] cand_valid;
  sum_t cand_sum[LANES][CAND_N];
  logic [LANES-1:0][PART_N-1:0] pass;
  logic [LANES-1:0] mixed;
  logic [1:0] mult[LANES];
  time_t decide[LANES];
  time_t decide_wide[LANES];
  time_t decide_own[LANES];

  // second step, one clock later: scores
  logic [LANES-1:0] live_r;
  logic [PART_N-1:0] joined_at_r;
  seq_t own_seq_r[LANES];
  logic [LANES-1:0][PART_N-1:0] partners_hit_r;
  logic [LANES-1:0][CAND_N-1:0] cand_valid_r;
  sum_t cand_sum_r[LANES][CAND_N];
  seq_t partner_seq_hit_r[LANES][PART_N];
  logic [1:0] mult_r[LANES];
  score_t made[LANES];

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      live[i] = i_lane_valid[i] && i_lanes[i].match.single;
      own[i].stamp = i_lanes[i].match.entry.stamp;
      own[i].crystal = i_lanes[i].match.entry.crystal;
      own[i].sector = i_lanes[i].match.entry.sector;
      own[i].energy = i_lanes[i].match.entry.energy;
      own[i].tag = i_lanes[i].match.entry.tag;
      own_seq[i] = i_lanes[i].match.seq;
      own_index[i] = BUF_W'(own_seq[i]);
    end
  end

  // the second lane may name the first, whose entry is only being written
  always_comb begin
    for (int k = 0; k < PART_N; k++) begin
      joined_at[k] = live[0] && live[1] && i_lanes[1].match.partners[k]
          && i_lanes[1].match.partner_seq[k] == own_seq[0];
    end
    joined = |joined_at;
  end

  // sums and masks of the earlier partners, and of the second lane for the first;
  // only the energy, sector and tag of a partner are read here
  // verilator lint_off UNUSEDSIGNAL
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      logic [1:0][MAX_SECTORS-1:0] row;
      logic [3:0] count;
      row[0] = pass_row(i_settings[0].fov_mask, own[i].sector);
      row[1] = pass_row(i_settings[1].fov_mask, own[i].sector);
      mixed[i] = i_mixed[i];
      cand_valid[i] = '0;
      for (int k = 0; k < PART_N; k++) begin
        info_t partner;
        partner = (i == 1 && joined_at[k]) ? own[0]
            : info_r[BUF_W'(i_lanes[i].match.partner_seq[k])];
        cand_sum[i][k] = energy_sum(partner.energy, own[i].energy);
        pass[i][k] = row[partner.tag][partner.sector];
        cand_valid[i][k] = i_lanes[i].match.partners[k] && pass[i][k];
        if (i_lanes[i].match.partners[k] && partner.tag != own[i].tag) mixed[i] = 1'b1;
      end
      cand_sum[i][PART_N] = energy_sum(own[0].energy, own[1].energy);
      cand_valid[i][PART_N] = (i == 0) && joined && row[own[0].tag][own[1].sector];
      count = count8(i_lanes[i].match.partners[OPEN_MAX-1:0]) +
          4'(i_lanes[i].match.partners[OPEN_MAX]) + 4'(i == 0 && joined);
      mult[i] = (count > 4'(2)) ? 2'd2 : 2'(count);
      decide_wide[i] = time_add(own[i].stamp, time_t'(i_settings[0].widest));
      decide_own[i] = time_add(own[i].stamp, time_t'(i_settings[own[i].tag].window));
      decide[i] = mixed[i] ? decide_wide[i] : decide_own[i];
    end
  end
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else begin
      live_r <= live;
    end
  end

  // entry data is qualified by valid_r, the step registers by live_r
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < LANES; i++) begin
      if (live[i]) begin
        info_r[own_index[i]] <= own[i];
        partners_r[own_index[i]] <= i_lanes[i].match.partners;
        pass_r[own_index[i]] <= pass[i];
        partner_seq_r[own_index[i]] <= i_lanes[i].match.partner_seq;
        decide_r[own_index[i]] <= decide[i];
      end
      own_seq_r[i] <= own_seq[i];
      partners_hit_r[i] <= i_lanes[i].match.partners;
      for (int k = 0; k < PART_N; k++) partner_seq_hit_r[i][k] <= i_lanes[i].match.partner_seq[k];
      mult_r[i] <= mult[i];
    end
    joined_at_r  <= joined_at;
    cand_valid_r <= cand_valid;
    cand_sum_r   <= cand_sum;
  end

  // own score: the best of the earlier partners, then of the second lane
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      logic [BEST_N-1:0] valid;
      logic [BEST_N-1:0][SUM_W-1:0] sums;
      best_t best;
      valid = BEST_N'(cand_valid_r[i]);
      sums  = '0;
      for (int k = 0; k < CAND_N; k++) sums[k] = cand_sum_r[i][k];
      best = best_of(valid, sums);
      made[i].mult = mult_r[i];
      made[i].best_valid = best.valid;
      made[i].best_sum = best.sum;
      made[i].best_seq = own_seq_r[1];
      for (int k = 0; k < PART_N; k++) begin
        if (best.index == 4'(k)) made[i].best_seq = partner_seq_hit_r[i][k];
      end
    end
  end

  // later partners update the open entries, first lane first
  always_comb begin
    score_nxt = score_r;
    last_ref_nxt = last_ref_r;
    complete_nxt = complete_r & ~i_decided;
    valid_nxt = valid_r & ~i_free;
    for (int j = 0; j < BUF_DEPTH; j++) begin
      logic [LANES-1:0] hit;
      logic [LANES-1:0] passing;
      sum_t sum[LANES];
      logic first_wins;
      logic second_wins;
      score_t value;
      for (int i = 0; i < LANES; i++) begin
        hit[i] = 1'b0;
        passing[i] = 1'b0;
        sum[i] = '0;
        for (int k = 0; k < PART_N; k++) begin
          if (partners_hit_r[i][k] && BUF_W'(partner_seq_hit_r[i][k]) == BUF_W'(j)
              && !(i == 1 && joined_at_r[k])) begin
            hit[i] = 1'b1;
            passing[i] = passing[i] | cand_valid_r[i][k];
            sum[i] = sum[i] | cand_sum_r[i][k];
          end
        end
        hit[i] = hit[i] && live_r[i];
        passing[i] = passing[i] && live_r[i];
      end
      value = score_r[j];
      first_wins = passing[0] && (!value.best_valid || above(16'(sum[0]), 16'(value.best_sum)));
      second_wins = passing[1] && (first_wins ? above(16'(sum[1]), 16'(sum[0])) :
                                   (!value.best_valid || above(16'(sum[1]), 16'(value.best_sum))));
      score_nxt[j].mult = mult_add(value.mult, 2'(hit[0]) + 2'(hit[1]));
      score_nxt[j].best_valid = value.best_valid || first_wins || second_wins;
      score_nxt[j].best_sum = second_wins ? sum[1] : first_wins ? sum[0] : value.best_sum;
      score_nxt[j].best_seq = second_wins ? own_seq_r[1] : first_wins ? own_seq_r[0]
          : value.best_seq;
      if (hit[1]) last_ref_nxt[j] = own_seq_r[1];
      else if (hit[0]) last_ref_nxt[j] = own_seq_r[0];
    end
    for (int i = 0; i < LANES; i++) begin
      if (live_r[i]) begin
        score_nxt[BUF_W'(own_seq_r[i])] = made[i];
        last_ref_nxt[BUF_W'(own_seq_r[i])] = own_seq_r[i];
        complete_nxt[BUF_W'(own_seq_r[i])] = 1'b1;
        valid_nxt[BUF_W'(own_seq_r[i])] = 1'b1;
      end
    end
    if (live_r[0] && joined_at_r != '0) begin
      last_ref_nxt[BUF_W'(own_seq_r[0])] = own_seq_r[1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      complete_r <= '0;
      valid_r <= '0;
    end else begin
      complete_r <= complete_nxt;
      valid_r <= valid_nxt;
    end
  end

  // qualified by valid_r
  always_ff @(posedge i_clk) begin
    score_r <= score_nxt;
    last_ref_r <= last_ref_nxt;
  end

  assign o_info = info_r;
  assign o_score = score_r;
  assign o_partners = partners_r;
  assign o_pass = pass_r;
  assign o_partner_seq = partner_seq_r;
  assign o_last_ref = last_ref_r;
  assign o_decide = decide_r;
  assign o_complete = complete_r;
  assign o_valid = valid_r;

`ifndef SYNTHESIS
  // a new entry never lands on a live one
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      live[0] |-> !valid_r[own_index[0]] || i_free[own_index[0]]);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      live[1] |-> !valid_r[own_index[1]] || i_free[own_index[1]]);

  // partners are live entries
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_decided & ~complete_r) == '0);
`endif

endmodule
