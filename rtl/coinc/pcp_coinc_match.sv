module pcp_coinc_match
  import pcp_pkg::*;
  import pcp_coinc_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  item_t                    i_items        [LANES],
    input  logic         [LANES-1:0] i_valid,
    output logic                     o_ready,
    input  tm_settings_t             i_tm_settings  [    2],
    input  seq_t                     i_head,
    input  logic                     i_token_room,
    input  logic         [      1:0] i_take,
    output match_t                   o_lanes        [LANES],
    output logic         [LANES-1:0] o_lane_valid,
    output logic         [      1:0] o_window_full,
    output logic                     o_pending_valid,
    output time_t                    o_pending
);

  // input queue
  item_t in_r[IN_DEPTH];
  logic [IN_W-1:0] in_wr_r, in_rd_r;
  logic [IN_W:0] in_count_r;
  logic [1:0] in_push;
  logic [1:0] in_pop;

  // open prompt windows, oldest first
  logic [OPEN_MAX-1:0] list_valid_r, list_valid_nxt;
  time_t list_stamp_r[OPEN_MAX], list_stamp_nxt[OPEN_MAX];
  logic [WINDOW_W-1:0] list_window_r[OPEN_MAX], list_window_nxt[OPEN_MAX];
  seq_t list_seq_r[OPEN_MAX], list_seq_nxt[OPEN_MAX];

  seq_t tail_r, tail_nxt;
  logic [31:0] window_full_r, window_full_nxt;
  match_t lane_r[LANES], lane_nxt[LANES];
  logic [LANES-1:0] lane_valid_r, lane_valid_nxt;

  item_t item[LANES];
  logic [LANES-1:0] have;
  logic [LANES-1:0] single;
  info_t info[LANES];
  logic [LANES-1:0][OPEN_MAX-1:0] contains;
  logic pair;
  logic [LANES-1:0] keep;
  logic [3:0] count_second;
  logic room;
  logic free;
  logic load;

  // queue, two in and up to two out
  assign o_ready = in_count_r <= (IN_W + 1)'(IN_DEPTH - LANES);
  assign in_push = o_ready ? {i_valid[1] && i_valid[0], i_valid[0]} : 2'b00;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_wr_r <= '0;
      in_rd_r <= '0;
      in_count_r <= '0;
    end else begin
      in_wr_r <= in_wr_r + IN_W'(in_push[0]) + IN_W'(in_push[1]);
      in_rd_r <= in_rd_r + IN_W'(in_pop[0]) + IN_W'(in_pop[1]);
      in_count_r <= in_count_r + (IN_W + 1)'(in_push[0]) + (IN_W + 1)'(in_push[1])
          - (IN_W + 1)'(in_pop[0]) - (IN_W + 1)'(in_pop[1]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_push[0]) in_r[in_wr_r] <= i_items[0];
    if (in_push[1]) in_r[in_wr_r+1'b1] <= i_items[1];
  end

  // settings snapshot of each lane
  // the ingress settings of the bank are not used here
  // verilator lint_off UNUSEDSIGNAL
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      tm_settings_t settings;
      item[i] = in_r[in_rd_r+IN_W'(i)];
      have[i] = in_count_r > (IN_W + 1)'(i);
      single[i] = have[i] && item[i].kind == ITEM_SINGLE;
      settings = i_tm_settings[item[i].tag];
      info[i] = '0;
      info[i].stamp = item[i].stamp;
      info[i].crystal = item[i].crystal_a;
      info[i].sector = item[i].sector;
      info[i].energy = item[i].energy;
      info[i].tag = item[i].tag;
      info[i].window = settings.window;
      info[i].widest = (i_tm_settings[0].window > i_tm_settings[1].window)
          ? i_tm_settings[0].window : i_tm_settings[1].window;
      info[i].delay = settings.delay;
      info[i].policy = settings.policy;
      for (int j = 0; j < MAX_SECTORS; j++) begin
        info[i].pass[j] = (sector_t'(j) < item[i].sector)
            ? settings.fov_mask[j][item[i].sector] : settings.fov_mask[item[i].sector][j];
      end
    end
  end
  // verilator lint_on UNUSEDSIGNAL

  // partners among the open windows
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      for (int j = 0; j < OPEN_MAX; j++) begin
        contains[i][j] = list_valid_r[j] &&
            in_window(list_stamp_r[j], info[i].stamp, list_window_r[j]);
      end
    end
    pair = in_window(info[0].stamp, info[1].stamp, info[0].window);
    keep[0] = single[0] && !(&contains[0]);
    count_second = count8(contains[1]) + 4'(keep[0] && pair);
    keep[1] = single[1] && (count_second < 4'(OPEN_MAX));
  end

  assign room   = (seq_t'(tail_r - i_head) <= seq_t'(BUF_DEPTH - LANES)) && i_token_room;
  assign free   = (lane_valid_r == '0) || (i_take == 2'd2) || (i_take == 2'd1 && !lane_valid_r[1]);
  assign load   = free && have[0] && room;
  assign in_pop = load ? have : 2'b00;

  // windows still open after the batch, compacted oldest first
  always_comb begin
    logic [OPEN_MAX+1:0] survive;
    time_t stamp[OPEN_MAX+2];
    logic [WINDOW_W-1:0] window[OPEN_MAX+2];
    seq_t seq[OPEN_MAX+2];
    logic [3:0] rank;

    for (int j = 0; j < OPEN_MAX; j++) begin
      survive[j] = single[1] ? contains[1][j] : single[0] ? contains[0][j] : list_valid_r[j];
      stamp[j] = list_stamp_r[j];
      window[j] = list_window_r[j];
      seq[j] = list_seq_r[j];
    end
    survive[OPEN_MAX]   = keep[0] && (!single[1] || pair);
    survive[OPEN_MAX+1] = keep[1];
    for (int i = 0; i < LANES; i++) begin
      stamp[OPEN_MAX+i]  = info[i].stamp;
      window[OPEN_MAX+i] = info[i].window;
    end
    seq[OPEN_MAX]   = tail_r;
    seq[OPEN_MAX+1] = tail_r + seq_t'(keep[0]);

    list_valid_nxt  = '0;
    for (int k = 0; k < OPEN_MAX; k++) begin
      list_stamp_nxt[k] = list_stamp_r[k];
      list_window_nxt[k] = list_window_r[k];
      list_seq_nxt[k] = list_seq_r[k];
    end
    rank = '0;
    for (int j = 0; j < OPEN_MAX + 2; j++) begin
      if (survive[j] && rank < 4'(OPEN_MAX)) begin
        list_valid_nxt[rank[2:0]] = 1'b1;
        list_stamp_nxt[rank[2:0]] = stamp[j];
        list_window_nxt[rank[2:0]] = window[j];
        list_seq_nxt[rank[2:0]] = seq[j];
      end
      rank = rank + 4'(survive[j]);
    end
  end

  // lanes into the delayed match; dropped singles leave here
  always_comb begin
    match_t made[LANES];
    logic [LANES-1:0] made_valid;
    logic [31:0] count;

    tail_nxt = tail_r;
    window_full_nxt = window_full_r;
    o_window_full = '0;
    lane_nxt = lane_r;
    lane_valid_nxt = lane_valid_r;
    if (i_take == 2'd2 || (i_take == 2'd1 && !lane_valid_r[1])) begin
      lane_valid_nxt = '0;
    end else if (i_take == 2'd1) begin
      lane_nxt[0] = lane_r[1];
      lane_valid_nxt = 2'b01;
    end

    count = window_full_r;
    for (int i = 0; i < LANES; i++) begin
      made[i] = '0;
      made[i].item = item[i];
      made[i].single = single[i];
      made[i].info = info[i];
      made[i].seq = tail_r + seq_t'(i == 1 && keep[0]);
      made[i].partners[OPEN_MAX-1:0] = contains[i];
      for (int j = 0; j < OPEN_MAX; j++) made[i].partner_seq[j] = list_seq_r[j];
      made[i].partner_seq[OPEN_MAX] = tail_r;
      made_valid[i] = have[i] && (!single[i] || keep[i]);
      if (single[i] && !keep[i]) count = count + 1'b1;
      if (have[i] && item[i].kind == ITEM_TIME_MARK) begin
        made[i].window_full = count;
        count = '0;
      end
    end
    made[1].partners[OPEN_MAX] = keep[0] && pair;

    if (load) begin
      tail_nxt = tail_r + seq_t'(keep[0]) + seq_t'(keep[1]);
      window_full_nxt = count;
      o_window_full = 2'(single[0] && !keep[0]) + 2'(single[1] && !keep[1]);
      lane_valid_nxt = {made_valid[0] && made_valid[1], made_valid[0] || made_valid[1]};
      lane_nxt[0] = made_valid[0] ? made[0] : made[1];
      lane_nxt[1] = made[1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_valid_r <= '0;
      tail_r <= '0;
      window_full_r <= '0;
      lane_valid_r <= '0;
    end else begin
      if (load) list_valid_r <= list_valid_nxt;
      tail_r <= tail_nxt;
      window_full_r <= window_full_nxt;
      lane_valid_r <= lane_valid_nxt;
    end
  end

  // qualified by list_valid_r and lane_valid_r
  always_ff @(posedge i_clk) begin
    if (load) begin
      list_stamp_r  <= list_stamp_nxt;
      list_window_r <= list_window_nxt;
      list_seq_r    <= list_seq_nxt;
    end
    lane_r <= lane_nxt;
  end

  assign o_lanes = lane_r;
  assign o_lane_valid = lane_valid_r;

  // oldest single not yet through this stage
  always_comb begin
    o_pending_valid = 1'b0;
    o_pending = '0;
    for (int k = IN_DEPTH - 1; k >= 0; k--) begin
      if ((IN_W + 1)'(k) < in_count_r && in_r[in_rd_r+IN_W'(k)].kind == ITEM_SINGLE) begin
        o_pending_valid = 1'b1;
        o_pending = in_r[in_rd_r+IN_W'(k)].stamp;
      end
    end
    for (int i = LANES - 1; i >= 0; i--) begin
      if (lane_valid_r[i] && lane_r[i].single) begin
        o_pending_valid = 1'b1;
        o_pending = lane_r[i].info.stamp;
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid[1] |-> i_valid[0]);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_count_r <= (IN_W + 1)'(IN_DEPTH));

  // at most OPEN_MAX windows are open after any single
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> count8(
      contains[0]
  ) + 4'(keep[0]) <= 4'(OPEN_MAX));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load && single[1] |-> count_second + 4'(keep[1]) <= 4'(OPEN_MAX));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take <= 2'd2);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take == 2'd2 |-> lane_valid_r == 2'b11);
`endif

endmodule
