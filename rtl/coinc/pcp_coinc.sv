module pcp_coinc
  import pcp_pkg::*;
  import pcp_coinc_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  item_t                          i_items       [LANES],
    input  logic         [LANES-1:0]       i_valid,
    output logic                           o_ready,
    input  time_t                          i_horizon,
    input  tm_settings_t                   i_tm_settings [    2],
    input  logic                           i_tm_cur_tag,
    input  logic                           i_tm_pending,
    output item_t                          o_items       [LANES],
    output logic         [LANES-1:0]       o_valid,
    input  logic                           i_ready,
    output logic                           o_epoch_retire,
    output logic         [      4:0][31:0] o_counts
);

  // input queue
  item_t in_r[IN_DEPTH];
  logic [IN_W-1:0] in_wr_r, in_rd_r;
  logic [IN_W:0] in_count_r, in_count_nxt;
  logic [1:0] in_push;
  logic in_pop;

  // stage registers and shared state
  stage_t stage_r, stage_nxt;
  logic stage_valid_r;
  time_t last_stamp_r;
  logic [SEQ_W-1:0] seq_r;
  time_t horizon_r;
  time_t proven_r, proven_nxt;
  logic [31:0] window_full_r;
  logic [31:0] delay_full_r;

  logic stage_taken;
  window_out_t window_out;
  logic window_out_valid;
  logic window_out_taken;
  ring_entry_t ring[RING_DEPTH];
  logic [RING_DEPTH-1:0] ring_valid;
  logic [RING_W-1:0] ring_head;
  logic [RING_DEPTH-1:0] ring_release;
  logic done_valid;
  logic [RING_W-1:0] done_slot;
  logic window_full;

  anchor_t anchor;
  logic anchor_push;
  logic anchor_full;
  token_t token;
  logic token_push;
  logic token_full;
  line_entry_t line[2][LINE_DEPTH];
  logic [1:0][LINE_DEPTH-1:0] line_valid;
  logic [1:0][LINE_W-1:0] line_head;
  logic [1:0][LINE_DEPTH-1:0] line_release;
  logic [1:0] close_all;
  logic [LINE_COUNT_W-1:0] closed_count;
  logic [LINE_COUNT_W-1:0] delay_full;

  item_t enum_items[LANES];
  logic [LANES-1:0] enum_valid;
  logic order_ready;
  logic enum_busy;
  logic cur_tag;
  logic holding;
  time_t flag_stamp;
  logic old_done;
  logic [31:0] hold_closed;
  logic [31:0] prompts;
  logic [31:0] delayeds;

  // input queue, two in and one out
  assign o_ready = in_count_r <= (IN_W + 1)'(IN_DEPTH - LANES);
  assign in_push = o_ready ? {i_valid[1] && i_valid[0], i_valid[0]} : 2'b00;
  assign in_pop = (in_count_r != '0) && (!stage_valid_r || stage_taken);
  assign in_count_nxt = in_count_r + (IN_W + 1)'(in_push[0]) + (IN_W + 1)'(in_push[1])
      - (IN_W + 1)'(in_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_wr_r <= '0;
      in_rd_r <= '0;
      in_count_r <= '0;
    end else begin
      in_wr_r <= in_wr_r + IN_W'(in_push[0]) + IN_W'(in_push[1]);
      in_rd_r <= in_rd_r + IN_W'(in_pop);
      in_count_r <= in_count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_push[0]) in_r[in_wr_r] <= i_items[0];
    if (in_push[1]) in_r[in_wr_r+1'b1] <= i_items[1];
  end

  // settings snapshot and distance to the previous single
  // the ingress settings of the bank are not used here
  // verilator lint_off UNUSEDSIGNAL
  always_comb begin
    item_t item;
    tm_settings_t settings;
    logic [WINDOW_W-1:0] widest;
    time_t delta;
    item = in_r[in_rd_r];
    settings = i_tm_settings[item.tag];
    widest = (i_tm_settings[0].window > i_tm_settings[1].window)
        ? i_tm_settings[0].window : i_tm_settings[1].window;
    delta = item.stamp - last_stamp_r;
    stage_nxt = '0;
    stage_nxt.item = item;
    stage_nxt.single = item.kind == ITEM_SINGLE;
    stage_nxt.delta = (delta[TIME_W-1:AGE_W] != '0) ? '1 : delta[AGE_W-1:0];
    stage_nxt.info.stamp = item.stamp;
    stage_nxt.info.crystal = item.crystal_a;
    stage_nxt.info.sector = item.sector;
    stage_nxt.info.energy = item.energy;
    stage_nxt.info.tag = item.tag;
    stage_nxt.info.window = settings.window;
    stage_nxt.info.policy = settings.policy;
    for (int j = 0; j < MAX_SECTORS; j++) begin
      stage_nxt.info.pass[j] = (sector_t'(j) < item.sector)
          ? settings.fov_mask[j][item.sector] : settings.fov_mask[item.sector][j];
    end
    stage_nxt.info.start = item.stamp + time_t'(settings.delay);
    stage_nxt.info.seq = seq_r;
    stage_nxt.decide = item.stamp + time_t'(widest);
  end
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= 1'b0;
      last_stamp_r <= '0;
      seq_r <= '0;
    end else begin
      if (in_pop) stage_valid_r <= 1'b1;
      else if (stage_taken) stage_valid_r <= 1'b0;
      if (in_pop && stage_nxt.single) begin
        last_stamp_r <= stage_nxt.info.stamp;
        seq_r <= seq_r + 1'b1;
      end
    end
  end

  // qualified by stage_valid_r
  always_ff @(posedge i_clk) begin
    if (in_pop) stage_r <= stage_nxt;
  end

  // every single not yet through the delay stage is after proven_r
  always_comb begin
    proven_nxt = horizon_r;
    for (int k = IN_DEPTH - 1; k >= 0; k--) begin
      logic [IN_W-1:0] index;
      index = in_rd_r + IN_W'(k);
      if ((IN_W + 1)'(k) < in_count_r && in_r[index].kind == ITEM_SINGLE) begin
        proven_nxt = in_r[index].stamp - 1'b1;
      end
    end
    if (stage_valid_r && stage_r.single) proven_nxt = stage_r.info.stamp - 1'b1;
    if (window_out_valid && window_out.single) proven_nxt = window_out.info.stamp - 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      horizon_r <= '1;
      proven_r  <= '1;
    end else begin
      horizon_r <= i_horizon;
      proven_r  <= proven_nxt;
    end
  end

  pcp_coinc_window u_window (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_stage      (stage_r),
      .i_stage_valid(stage_valid_r),
      .o_stage_taken(stage_taken),
      .o_out        (window_out),
      .o_out_valid  (window_out_valid),
      .i_out_taken  (window_out_taken),
      .o_ring       (ring),
      .o_ring_valid (ring_valid),
      .o_ring_head  (ring_head),
      .i_release    (ring_release),
      .i_done_valid (done_valid),
      .i_done_slot  (done_slot),
      .o_window_full(window_full)
  );

  pcp_coinc_delay u_delay (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_in          (window_out),
      .i_in_valid    (window_out_valid),
      .o_in_taken    (window_out_taken),
      .o_anchor      (anchor),
      .o_anchor_push (anchor_push),
      .i_anchor_full (anchor_full),
      .o_token       (token),
      .o_token_push  (token_push),
      .i_token_full  (token_full),
      .i_proven      (proven_r),
      .o_line        (line),
      .o_line_valid  (line_valid),
      .o_line_head   (line_head),
      .i_release     (line_release),
      .i_close_all   (close_all),
      .o_closed_count(closed_count),
      .o_delay_full  (delay_full)
  );

  pcp_coinc_enum u_enum (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_anchor      (anchor),
      .i_anchor_push (anchor_push),
      .o_anchor_full (anchor_full),
      .i_token       (token),
      .i_token_push  (token_push),
      .o_token_full  (token_full),
      .i_proven      (proven_r),
      .i_ring        (ring),
      .i_ring_valid  (ring_valid),
      .i_ring_head   (ring_head),
      .i_line        (line),
      .i_line_valid  (line_valid),
      .i_line_head   (line_head),
      .o_ring_release(ring_release),
      .o_done_valid  (done_valid),
      .o_done_slot   (done_slot),
      .o_line_release(line_release),
      .i_hold_closed (hold_closed),
      .o_items       (enum_items),
      .o_valid       (enum_valid),
      .i_ready       (order_ready),
      .o_busy        (enum_busy)
  );

  // the old epoch is complete when no old single or window is left and no
  // single of the old tag can still arrive
  always_comb begin
    logic old_in_ring;
    old_in_ring = 1'b0;
    for (int j = 0; j < RING_DEPTH; j++) begin
      if (ring_valid[j] && ring[j].info.tag == cur_tag) old_in_ring = 1'b1;
    end
    old_done = !old_in_ring && (line_valid[cur_tag] == '0) &&
        time_at_or_before(flag_stamp + OLD_TAG_SPAN, proven_r);
  end

  pcp_coinc_order u_order (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_items       (enum_items),
      .i_valid       (enum_valid),
      .o_ready       (order_ready),
      .i_old_done    (old_done),
      .o_cur_tag     (cur_tag),
      .o_holding     (holding),
      .o_flag_stamp  (flag_stamp),
      .o_close_all   (close_all),
      .i_closed_count(closed_count),
      .o_items       (o_items),
      .o_valid       (o_valid),
      .i_ready       (i_ready),
      .o_epoch_retire(o_epoch_retire),
      .o_hold_closed (hold_closed),
      .o_prompts     (prompts),
      .o_delayeds    (delayeds)
  );

  // loss counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_full_r <= '0;
      delay_full_r  <= '0;
    end else begin
      window_full_r <= window_full_r + 32'(window_full);
      delay_full_r  <= delay_full_r + 32'(delay_full);
    end
  end

  always_comb begin
    o_counts = '0;
    o_counts[pcp_reg_pkg::COINC_COUNT_WINDOW_FULL] = window_full_r;
    o_counts[pcp_reg_pkg::COINC_COUNT_DELAY_FULL] = delay_full_r;
    o_counts[pcp_reg_pkg::COINC_COUNT_HOLD_CLOSED] = hold_closed;
    o_counts[pcp_reg_pkg::COINC_COUNT_PROMPTS] = prompts;
    o_counts[pcp_reg_pkg::COINC_COUNT_DELAYEDS] = delayeds;
  end

`ifndef SYNTHESIS
  // input lanes: lane 1 only with lane 0, and ready from registered state only
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid[1] |-> i_valid[0]);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_count_r <= (IN_W + 1)'(IN_DEPTH));

  // a flagged mark waits only while a commit is pending
  assert property (@(posedge i_clk) disable iff (!i_rst_n) holding |-> i_tm_pending);

  // the local tag follows the configuration's outside the hand-over
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !holding && !o_epoch_retire && !$past(
      o_epoch_retire
  ) && !enum_busy && (o_valid == '0) |-> cur_tag == i_tm_cur_tag);
`endif

endmodule
