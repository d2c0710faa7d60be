module pcp_coinc_score
  import pcp_pkg::*;
  import pcp_coinc_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  lane_t                                i_lanes     [    LANES],
    input  logic     [LANES-1:0]                 i_lane_valid,
    input  opener_t                              i_opener    [        2][LINE_DEPTH],
    input  logic     [      1:0]                 i_push,
    input  logic     [      1:0][    LINE_W-1:0] i_push_slot,
    input  logic     [      1:0]                 i_push_tag,
    output score_t                               o_score     [        2][LINE_DEPTH],
    output logic     [      1:0][LINE_DEPTH-1:0] o_hit,
    output seq_t                                 o_last_hit  [        2][LINE_DEPTH],
    output delayed_t                             o_delayed   [BUF_DEPTH],
    output logic     [LANES-1:0]                 o_mixed
);

  score_t score_r[2][LINE_DEPTH];
  logic [1:0][LINE_DEPTH-1:0] hit_r;
  seq_t last_hit_r[2][LINE_DEPTH];
  delayed_t delayed_r[BUF_DEPTH];

  logic [LANES-1:0] live;
  logic [LINE_W-1:0] base[2];
  score_t position_score[2][LOOK];
  logic [1:0][LOOK-1:0] position_hit;
  seq_t position_last[2][LOOK];
  logic [SUM_W-1:0] sum[LANES][2][LOOK];
  logic [LANES-1:0][1:0][LOOK-1:0] passing;
  delayed_t made[LANES];

  assign base[0] = i_lanes[0].base[0];
  assign base[1] = i_lanes[0].base[1];

  // energy sums and masks of the windows around each lane
  // only the energy, mask row and opener order of an entry are read here
  // verilator lint_off UNUSEDSIGNAL
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      live[i] = i_lane_valid[i] && i_lanes[i].match.single;
      for (int l = 0; l < 2; l++) begin
        for (int k = 0; k < LOOK; k++) begin
          opener_t opener;
          opener = i_opener[l][line_index_add(base[l], LINE_W'(k))];
          sum[i][l][k] = {1'b0, opener.energy} + {1'b0, i_lanes[i].match.info.energy};
          passing[i][l][k] = live[i] && i_lanes[i].windows[l][k]
              && opener.pass[i_lanes[i].match.info.sector];
        end
      end
    end
  end

  // window scores, both lanes in stream order
  always_comb begin
    for (int l = 0; l < 2; l++) begin
      for (int k = 0; k < LOOK; k++) begin
        score_t value;
        value = score_r[l][line_index_add(base[l], LINE_W'(k))];
        position_hit[l][k] = 1'b0;
        position_last[l][k] = '0;
        for (int i = 0; i < LANES; i++) begin
          if (live[i] && i_lanes[i].windows[l][k]) begin
            value.mult = mult_add(value.mult, 2'd1);
            if (passing[i][l][k] && (!value.best_valid || sum[i][l][k] > value.best_sum)) begin
              value.best_valid = 1'b1;
              value.best_sum   = sum[i][l][k];
              value.best_seq   = i_lanes[i].match.seq;
            end
            position_hit[l][k]  = 1'b1;
            position_last[l][k] = i_lanes[i].match.seq;
          end
        end
        position_score[l][k] = value;
      end
    end
  end

  // delayed partners of each lane in opener order, with its own score
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      logic [1:0] found;
      logic [SUM_W-1:0] best_sum[2];
      logic [LINE_W-1:0] best_index[2];
      seq_t best_seq[2];
      logic [3:0] count;
      made[i] = '0;
      count   = '0;
      for (int l = 0; l < 2; l++) begin
        found[l] = 1'b0;
        best_sum[l] = '0;
        best_index[l] = '0;
        best_seq[l] = '0;
        for (int k = 0; k < LOOK; k++) begin
          logic [LINE_W-1:0] index;
          logic [3:0] rank;
          index = line_index_add(base[l], LINE_W'(k));
          rank  = count_look(i_lanes[i].windows[l] & LOOK'((1 << k) - 1));
          for (int m = 0; m < LOOK; m++) begin
            logic [LINE_W-1:0] other;
            other = line_index_add(base[1-l], LINE_W'(m));
            if (i_lanes[i].windows[1-l][m] && seq_before(
                    i_opener[1-l][other].seq, i_opener[l][index].seq
                )) begin
              rank = rank + 1'b1;
            end
          end
          if (i_lanes[i].windows[l][k] && rank < 4'(OPEN_MAX)) begin
            made[i].valid[rank[2:0]] = 1'b1;
            made[i].wid[rank[2:0]]   = {l[0], index};
          end
          if (passing[i][l][k] && (!found[l] || sum[i][l][k] > best_sum[l])) begin
            found[l] = 1'b1;
            best_sum[l] = sum[i][l][k];
            best_index[l] = index;
            best_seq[l] = i_opener[l][index].seq;
          end
        end
        count = count + count_look(i_lanes[i].windows[l]);
        if (i_lanes[i].windows[l] != '0 && l[0] != i_lanes[i].match.info.tag) begin
          made[i].mixed = 1'b1;
        end
      end
      made[i].mult = (count > 4'(2)) ? 2'd2 : 2'(count);
      made[i].best_valid = |found;
      made[i].best = {1'b0, best_index[0]};
      if (found[1] && (!found[0] || best_sum[1] > best_sum[0]
          || (best_sum[1] == best_sum[0] && seq_before(
              best_seq[1], best_seq[0]
          )))) begin
        made[i].best = {1'b1, best_index[1]};
      end
    end
  end
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_r <= '0;
    end else begin
      for (int l = 0; l < 2; l++) begin
        for (int j = 0; j < LINE_DEPTH; j++) begin
          logic [LINE_W-1:0] offset;
          offset = line_offset(LINE_W'(j), base[l]);
          if (offset < LINE_W'(LOOK) && position_hit[l][4'(offset)]) hit_r[l][j] <= 1'b1;
        end
      end
      for (int i = 0; i < LANES; i++) begin
        if (i_push[i]) hit_r[i_push_tag[i]][i_push_slot[i]] <= 1'b0;
      end
    end
  end

  // scores of fresh windows start at zero; qualified by hit_r and the line pointers
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < 2; l++) begin
      for (int j = 0; j < LINE_DEPTH; j++) begin
        logic [LINE_W-1:0] offset;
        offset = line_offset(LINE_W'(j), base[l]);
        if (offset < LINE_W'(LOOK) && position_hit[l][4'(offset)]) begin
          score_r[l][j] <= position_score[l][4'(offset)];
          last_hit_r[l][j] <= position_last[l][4'(offset)];
        end
      end
    end
    for (int i = 0; i < LANES; i++) begin
      if (i_push[i]) score_r[i_push_tag[i]][i_push_slot[i]] <= '0;
    end
    for (int i = 0; i < LANES; i++) begin
      if (live[i]) delayed_r[BUF_W'(i_lanes[i].match.seq)] <= made[i];
    end
  end

  assign o_score = score_r;
  assign o_hit = hit_r;
  assign o_last_hit = last_hit_r;
  assign o_delayed = delayed_r;
  assign o_mixed = {made[1].mixed, made[0].mixed};

`ifndef SYNTHESIS
  // both lanes of a batch share the line positions
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_lane_valid[1] |-> i_lanes[1].base == i_lanes[0].base);

  // a live single pairs with at most OPEN_MAX windows
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live[0] |-> count_look(
      i_lanes[0].windows[0]
  ) + count_look(
      i_lanes[0].windows[1]
  ) <= 4'(OPEN_MAX));
`endif

endmodule
