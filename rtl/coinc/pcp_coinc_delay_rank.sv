module pcp_coinc_delay_rank
  import pcp_pkg::*;
  import pcp_coinc_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  pairing_t                         i_settings   [    2],
    // from the match
    input  logic                             i_valid,
    output logic                             o_ready,
    input  entry_t                           i_entries    [LANES],
    input  logic     [LANES-1:0]             i_single,
    input  logic     [LANES-1:0]             i_token,
    input  logic     [LANES-1:0][FULL_W-1:0] i_window_full,
    input  logic     [LANES-1:0][       3:0] i_delay_full,
    input  logic     [      1:0][  LOOK-1:0] i_kept       [LANES],
    input  sector_t                          i_sector     [LANES],
    input  energy_t                          i_energy     [LANES],
    input  partner_t                         i_windows    [    2][    LOOK],
    input  seq_t                             i_next,
    input  logic                             i_last,
    input  time_t                            i_time,
    // to the output stage
    input  logic                             i_drain,
    output logic                             o_valid,
    output entry_t                           o_entries    [LANES],
    output sum_t                             o_sums       [LANES][OPEN_MAX],
    output logic     [LANES-1:0]             o_entry_valid,
    output logic     [LANES-1:0]             o_single,
    output seq_t                             o_next,
    output logic                             o_last,
    output time_t                            o_time,
    output logic     [      3:0]             o_delay_full
);

  logic move;
  arrival_t arrival[LANES];
  sum_t ranked_sum[LANES][OPEN_MAX];

  assign move = i_valid && (!o_valid || i_drain);
  assign o_ready = !i_valid || move;

  // opener order, by sequence number
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    logic [1:0][LOOK-1:0][4:0] rank;
    logic [1:0][LOOK-1:0] pass;
    sum_t sum[2][LOOK];

    always_comb begin
      for (int t = 0; t < 2; t++) begin
        for (int i = 0; i < LOOK; i++) begin
          logic [LOOK-1:0] own_before;
          logic [LOOK-1:0] other_before;
          for (int j = 0; j < LOOK; j++) begin
            own_before[j] = i_kept[l][t][j] && seq_before(i_windows[t][j].seq, i_windows[t][i].seq);
            other_before[j] = i_kept[l][1-t][j] &&
                seq_before(i_windows[1-t][j].seq, i_windows[t][i].seq);
          end
          rank[t][i] = ones(16'(own_before)) + ones(16'(other_before));
          pass[t][i] = pass_bit(i_settings[t].fov_mask, i_windows[t][i].sector, i_sector[l]);
          sum[t][i]  = energy_sum(i_windows[t][i].energy, i_energy[l]);
        end
      end
    end

    // the kept windows in opener order
    always_comb begin
      logic [4:0] kept_count;
      arrival[l] = arrival_t'(i_entries[l].body);
      arrival[l].delayed = '0;
      arrival[l].delayed_pass = '0;
      arrival[l].delayed_id = '0;
      for (int k = 0; k < OPEN_MAX; k++) ranked_sum[l][k] = '0;
      for (int t = 0; t < 2; t++) begin
        for (int i = 0; i < LOOK; i++) begin
          for (int k = 0; k < OPEN_MAX; k++) begin
            if (i_kept[l][t][i] && rank[t][i] == 5'(k)) begin
              arrival[l].delayed[k] = 1'b1;
              arrival[l].delayed_pass[k] = pass[t][i];
              arrival[l].delayed_id[k] = i_windows[t][i].id;
              ranked_sum[l][k] = sum[t][i];
            end
          end
        end
      end
      kept_count = ones(16'(i_kept[l][0])) + ones(16'(i_kept[l][1]));
      arrival[l].live_mult = (kept_count > 5'd3) ? '1 : MULT_W'(kept_count);
    end
  end

  // losses that a time mark takes
  logic [31:0] window_full_r;
  logic [31:0] delay_full_r;
  logic [31:0] window_full_nxt;
  logic [31:0] delay_full_nxt;
  logic [3:0] delay_full_add;
  entry_t ranked[LANES];
  logic [LANES-1:0] ranked_valid;

  always_comb begin
    logic [31:0] window_full_acc;
    logic [31:0] delay_full_acc;
    token_t token_body;
    window_full_acc = window_full_r;
    delay_full_acc  = delay_full_r;
    delay_full_add  = '0;
    for (int l = 0; l < LANES; l++) begin
      ranked[l] = i_entries[l];
      ranked_valid[l] = i_token[l];
      token_body = token_t'(i_entries[l].body[$bits(token_t)-1:0]);
      if (i_single[l]) begin
        ranked[l].body  = ENTRY_BODY_W'(arrival[l]);
        // a single without partners costs no clock further on
        ranked_valid[l] = (arrival[l].prompt != '0) || (arrival[l].delayed != '0);
      end
      if (i_token[l] && i_entries[l].kind == ITEM_TIME_MARK) begin
        token_body.window_full = window_full_acc;
        token_body.delay_full = delay_full_acc;
        ranked[l].body = ENTRY_BODY_W'(token_body);
        window_full_acc = '0;
        delay_full_acc = '0;
      end
      window_full_acc = count_add(window_full_acc, i_window_full[l]);
      delay_full_acc  = count_add(delay_full_acc, i_delay_full[l]);
      delay_full_add  = delay_full_add + i_delay_full[l];
    end
    window_full_nxt = window_full_acc;
    delay_full_nxt  = delay_full_acc;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_full_r <= '0;
      delay_full_r <= '0;
      o_delay_full <= '0;
      o_valid <= 1'b0;
    end else begin
      o_delay_full <= move ? delay_full_add : '0;
      if (move) begin
        window_full_r <= window_full_nxt;
        delay_full_r  <= delay_full_nxt;
        o_valid       <= 1'b1;
      end else if (i_drain) begin
        o_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (move) begin
      o_entries <= ranked;
      o_sums <= ranked_sum;
      o_entry_valid <= ranked_valid;
      o_single <= i_single;
      o_next <= i_next;
      o_last <= i_last;
      o_time <= i_time;
    end
  end

`ifndef SYNTHESIS
  // an entry moves on only into a free or draining register
  assert property (@(posedge i_clk) disable iff (!i_rst_n) move |-> !o_valid || i_drain);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drain |-> o_valid);

  // a live single keeps at most OPEN_MAX windows, and tokens keep none
  for (genvar l = 0; l < LANES; l++) begin : g_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ones(
        16'(i_kept[l][0])
    ) + ones(
        16'(i_kept[l][1])
    ) <= 5'(OPEN_MAX) && (i_single[l] || i_kept[l] == '0));
  end
`endif

endmodule
