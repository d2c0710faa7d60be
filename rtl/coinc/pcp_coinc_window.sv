module pcp_coinc_window
  import pcp_pkg::*;
  import pcp_coinc_pkg::*;
(
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  lane_t                                         i_lanes      [    LANES],
    input  logic   [    LANES-1:0]                        i_lane_valid,
    input  logic   [    LANES-1:0]                        i_mixed,
    input  logic   [BUF_DEPTH-1:0]                        i_decided,
    input  logic   [BUF_DEPTH-1:0]                        i_free,
    output info_t                                         o_info       [BUF_DEPTH],
    output score_t                                        o_score      [BUF_DEPTH],
    output logic   [BUF_DEPTH-1:0][PART_N-1:0]            o_partners,
    output logic   [BUF_DEPTH-1:0][PART_N-1:0][SEQ_W-1:0] o_partner_seq,
    output seq_t                                          o_last_ref   [BUF_DEPTH],
    output time_t                                         o_decide     [BUF_DEPTH],
    output logic   [BUF_DEPTH-1:0]                        o_complete,
    output logic   [BUF_DEPTH-1:0]                        o_valid
);

  info_t info_r[BUF_DEPTH];
  time_t info_stamp_r[BUF_DEPTH];
  logic [$bits(info_t)-TIME_W-1:0] info_rest_r[BUF_DEPTH];
  score_t score_r[BUF_DEPTH], score_nxt[BUF_DEPTH];
  logic [BUF_DEPTH-1:0][PART_N-1:0] partners_r;
  logic [BUF_DEPTH-1:0][PART_N-1:0][SEQ_W-1:0] partner_seq_r;
  seq_t last_ref_r[BUF_DEPTH], last_ref_nxt[BUF_DEPTH];
  time_t decide_r[BUF_DEPTH];
  logic [BUF_DEPTH-1:0] complete_r, complete_nxt;
  logic [BUF_DEPTH-1:0] valid_r, valid_nxt;

  logic [LANES-1:0] live;
  logic joined;
  info_t own[LANES];
  seq_t own_seq[LANES];
  logic [BUF_W-1:0] own_index[LANES];
  score_t made[LANES];
  time_t decide[LANES];

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      live[i] = i_lane_valid[i] && i_lanes[i].match.single;
      own[i] = i_lanes[i].match.info;
      own_seq[i] = i_lanes[i].match.seq;
      own_index[i] = BUF_W'(own_seq[i]);
    end
  end

  // the second lane names the first of its batch unless the delayed match split them
  assign joined = live[0] && live[1] && i_lanes[1].match.partners[OPEN_MAX]
      && i_lanes[1].match.partner_seq[OPEN_MAX] == own_seq[0];

  // own score from the earlier partners, and from the second lane for the first
  // only the energy, tag and mask row of a partner are read here
  // verilator lint_off UNUSEDSIGNAL
  always_comb begin
    logic [3:0] count;
    logic mixed;
    info_t partner;
    logic [SUM_W-1:0] sum;
    for (int i = 0; i < LANES; i++) begin
      made[i] = '0;
      count   = '0;
      mixed   = i_mixed[i];
      for (int k = 0; k < PART_N; k++) begin
        partner = (i == 1 && k == OPEN_MAX && joined) ? own[0]
            : info_r[BUF_W'(i_lanes[i].match.partner_seq[k])];
        sum = {1'b0, partner.energy} + {1'b0, own[i].energy};
        if (i_lanes[i].match.partners[k]) begin
          count = count + 1'b1;
          if (partner.tag != own[i].tag) mixed = 1'b1;
          if (partner.pass[own[i].sector] && (!made[i].best_valid || sum > made[i].best_sum)) begin
            made[i].best_valid = 1'b1;
            made[i].best_sum   = sum;
            made[i].best_seq   = i_lanes[i].match.partner_seq[k];
          end
        end
      end
      if (i == 0 && joined) begin
        count = count + 1'b1;
        sum   = {1'b0, own[0].energy} + {1'b0, own[1].energy};
        if (own[0].pass[own[1].sector] && (!made[i].best_valid || sum > made[i].best_sum)) begin
          made[i].best_valid = 1'b1;
          made[i].best_sum   = sum;
          made[i].best_seq   = own_seq[1];
        end
      end
      made[i].mult = (count > 4'(2)) ? 2'd2 : 2'(count);
      decide[i] = own[i].stamp + (mixed ? time_t'(own[i].widest) : time_t'(own[i].window));
    end
  end
  // verilator lint_on UNUSEDSIGNAL

  // later partners update the open entries, first lane first
  always_comb begin
    logic hit;
    logic [SUM_W-1:0] sum;
    score_nxt = score_r;
    last_ref_nxt = last_ref_r;
    complete_nxt = complete_r & ~i_decided;
    valid_nxt = valid_r & ~i_free;
    for (int j = 0; j < BUF_DEPTH; j++) begin
      for (int i = 0; i < LANES; i++) begin
        hit = 1'b0;
        for (int k = 0; k < PART_N; k++) begin
          if (i_lanes[i].match.partners[k] && BUF_W'(i_lanes[i].match.partner_seq[k]) == BUF_W'(j)
              && !(i == 1 && k == OPEN_MAX && joined)) begin
            hit = 1'b1;
          end
        end
        sum = {1'b0, info_r[j].energy} + {1'b0, own[i].energy};
        if (live[i] && hit) begin
          score_nxt[j].mult = mult_add(score_nxt[j].mult, 2'd1);
          if (info_r[j].pass[own[i].sector]
              && (!score_nxt[j].best_valid || sum > score_nxt[j].best_sum)) begin
            score_nxt[j].best_valid = 1'b1;
            score_nxt[j].best_sum   = sum;
            score_nxt[j].best_seq   = own_seq[i];
          end
          last_ref_nxt[j] = own_seq[i];
        end
      end
    end
    for (int i = 0; i < LANES; i++) begin
      if (live[i]) begin
        score_nxt[own_index[i]] = made[i];
        last_ref_nxt[own_index[i]] = own_seq[i];
        complete_nxt[own_index[i]] = 1'b1;
        valid_nxt[own_index[i]] = 1'b1;
      end
    end
    if (joined) begin
      last_ref_nxt[own_index[0]] = own_seq[1];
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

  // entry data is qualified by valid_r
  always_ff @(posedge i_clk) begin
    score_r <= score_nxt;
    last_ref_r <= last_ref_nxt;
    for (int i = 0; i < LANES; i++) begin
      if (live[i]) begin
        info_stamp_r[own_index[i]] <= own[i].stamp;
        info_rest_r[own_index[i]] <= own[i][$bits(info_t)-TIME_W-1:0];
        partners_r[own_index[i]] <= i_lanes[i].match.partners;
        partner_seq_r[own_index[i]] <= i_lanes[i].match.partner_seq;
        decide_r[own_index[i]] <= decide[i];
      end
    end
  end

  // the stamp is kept apart from the other fields, so each array stays under 4,096 bits
  always_comb begin
    for (int j = 0; j < BUF_DEPTH; j++) info_r[j] = {info_stamp_r[j], info_rest_r[j]};
  end

  assign o_info = info_r;
  assign o_score = score_r;
  assign o_partners = partners_r;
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
