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

  pairing_t settings_r[2];

  match_t match_lanes[LANES];
  lane_head_t match_heads[LANES];
  logic [LANES-1:0] match_valid;
  logic [1:0] take;
  logic [1:0] window_full;
  logic match_bound_valid;
  time_t match_bound;

  lane_t lanes[LANES];
  logic [LANES-1:0] lane_valid;
  line_pos_t base[2];
  look_t look[2][LOOK];
  crystal_t crystal[2][LINE_ROWS][LINE_BANKS];
  logic [TOF_W-1:0] start_tof[2][LINE_ROWS][LINE_BANKS];
  logic [1:0][LINE_ROWS-1:0][LINE_BANKS-1:0] hit;
  seq_t last_hit[2][LINE_ROWS][LINE_BANKS];
  logic [1:0] line_empty;
  logic [1:0] close_all;
  logic [LINE_COUNT_W-1:0] closed_count;
  logic [3:0] delay_full;
  logic [1:0] push;
  line_pos_t push_slot[2];
  logic [1:0] push_tag;
  logic delay_bound_valid;
  time_t delay_bound;

  score_t line_score[2][LINE_ROWS][LINE_BANKS];
  delayed_t delayed[BUF_DEPTH];
  logic [LANES-1:0] mixed;

  info_t info[BUF_DEPTH];
  score_t score[BUF_DEPTH];
  logic [BUF_DEPTH-1:0][PART_N-1:0] partners;
  logic [BUF_DEPTH-1:0][PART_N-1:0] pass;
  logic [BUF_DEPTH-1:0][PART_N-1:0][SEQ_W-1:0] partner_seq;
  seq_t last_ref[BUF_DEPTH];
  time_t decide[BUF_DEPTH];
  logic [BUF_DEPTH-1:0] complete;
  logic [BUF_DEPTH-1:0] valid;
  logic [BUF_DEPTH-1:0] decided;
  logic [BUF_DEPTH-1:0] free;

  logic token_room;
  seq_t head;
  seq_t emit;
  out_t emit_items[LANES];
  logic [LANES-1:0] emit_valid;
  logic order_ready;
  logic emit_busy;

  time_t horizon_r;
  time_t proven_r, proven_nxt;
  logic proven_strict_r, proven_strict_nxt;
  logic [1:0] window_full_add_r;
  logic [3:0] delay_full_add_r;
  logic [31:0] window_full_r;
  logic [31:0] delay_full_r;
  logic cur_tag;
  logic holding;
  time_t flag_end;
  logic old_done, old_done_nxt;
  logic [31:0] hold_closed;
  logic [31:0] prompts;
  logic [31:0] delayeds;

  // pairing settings a clock after the configuration; a tag's bank changes only while
  // no single of that tag is in the unit
  always_ff @(posedge i_clk) begin
    for (int t = 0; t < 2; t++) begin
      settings_r[t].window <= i_tm_settings[t].window;
      settings_r[t].widest   <= (i_tm_settings[0].window > i_tm_settings[1].window)
          ? i_tm_settings[0].window : i_tm_settings[1].window;
      settings_r[t].delay <= i_tm_settings[t].delay;
      settings_r[t].policy <= i_tm_settings[t].policy;
      settings_r[t].fov_mask <= i_tm_settings[t].fov_mask;
    end
  end

  pcp_coinc_match u_match (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_items      (i_items),
      .i_valid      (i_valid),
      .o_ready      (o_ready),
      .i_settings   (settings_r),
      .i_head       (head),
      .i_token_room (token_room),
      .i_take       (take),
      .o_lanes      (match_lanes),
      .o_heads      (match_heads),
      .o_lane_valid (match_valid),
      .o_window_full(window_full),
      .o_bound_valid(match_bound_valid),
      .o_bound      (match_bound)
  );

  pcp_coinc_delay u_delay (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_settings    (settings_r),
      .i_lanes       (match_lanes),
      .i_heads       (match_heads),
      .i_lane_valid  (match_valid),
      .o_take        (take),
      .o_lanes       (lanes),
      .o_lane_valid  (lane_valid),
      .o_base        (base),
      .o_look        (look),
      .o_crystal     (crystal),
      .o_start_tof   (start_tof),
      .i_hit         (hit),
      .i_last_hit    (last_hit),
      .i_emit        (emit),
      .o_line_empty  (line_empty),
      .i_close_all   (close_all),
      .o_closed_count(closed_count),
      .o_delay_full  (delay_full),
      .o_push        (push),
      .o_push_slot   (push_slot),
      .o_push_tag    (push_tag),
      .o_bound_valid (delay_bound_valid),
      .o_bound       (delay_bound)
  );

  pcp_coinc_score u_score (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_settings  (settings_r),
      .i_lanes     (lanes),
      .i_lane_valid(lane_valid),
      .i_base      (base),
      .i_look      (look),
      .i_push      (push),
      .i_push_slot (push_slot),
      .i_push_tag  (push_tag),
      .o_score     (line_score),
      .o_hit       (hit),
      .o_last_hit  (last_hit),
      .o_delayed   (delayed),
      .o_mixed     (mixed)
  );

  pcp_coinc_window u_window (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_settings   (settings_r),
      .i_lanes      (lanes),
      .i_lane_valid (lane_valid),
      .i_mixed      (mixed),
      .i_decided    (decided),
      .i_free       (free),
      .o_info       (info),
      .o_score      (score),
      .o_partners   (partners),
      .o_pass       (pass),
      .o_partner_seq(partner_seq),
      .o_last_ref   (last_ref),
      .o_decide     (decide),
      .o_complete   (complete),
      .o_valid      (valid)
  );

  pcp_coinc_emit u_emit (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_settings          (settings_r),
      .i_lanes             (lanes),
      .i_lane_valid        (lane_valid),
      .o_token_room        (token_room),
      .i_proven_next       (proven_nxt),
      .i_proven_next_strict(proven_strict_nxt),
      .i_info              (info),
      .i_score             (score),
      .i_partners          (partners),
      .i_pass              (pass),
      .i_partner_seq       (partner_seq),
      .i_last_ref          (last_ref),
      .i_decide            (decide),
      .i_complete          (complete),
      .i_valid             (valid),
      .i_delayed           (delayed),
      .i_crystal           (crystal),
      .i_start_tof         (start_tof),
      .i_line_score        (line_score),
      .o_decided           (decided),
      .o_free              (free),
      .o_head              (head),
      .o_emit              (emit),
      .i_hold_closed       (hold_closed),
      .o_items             (emit_items),
      .o_valid             (emit_valid),
      .i_ready             (order_ready),
      .o_busy              (emit_busy)
  );

  // Every single whose scores are not written by the next clock is after proven_r,
  // or at it when strict is clear. The second score step writes at the end of
  // this one, so its singles count as written.
  always_comb begin
    proven_nxt = horizon_r;
    proven_strict_nxt = 1'b0;
    if (match_bound_valid) begin
      proven_nxt = match_bound;
      proven_strict_nxt = 1'b1;
    end
    if (delay_bound_valid) begin
      proven_nxt = delay_bound;
      proven_strict_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      horizon_r <= '1;
      proven_r <= '1;
      proven_strict_r <= 1'b0;
      old_done <= 1'b0;
    end else begin
      horizon_r <= i_horizon;
      proven_r <= proven_nxt;
      proven_strict_r <= proven_strict_nxt;
      old_done <= old_done_nxt;
    end
  end

  // The old epoch is complete when no old single or window is left and no single
  // of the old tag can still arrive. That stays so until the flagged mark leaves,
  // so it is registered.
  always_comb begin
    logic old_in_buffer;
    old_in_buffer = 1'b0;
    for (int j = 0; j < BUF_DEPTH; j++) begin
      if (valid[j] && info[j].tag == cur_tag) old_in_buffer = 1'b1;
    end
    old_done_nxt = !old_in_buffer && line_empty[cur_tag] &&
        bound_covers(proven_r, proven_strict_r, flag_end);
  end

  pcp_coinc_order u_order (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_items       (emit_items),
      .i_valid       (emit_valid),
      .o_ready       (order_ready),
      .i_old_done    (old_done),
      .o_cur_tag     (cur_tag),
      .o_holding     (holding),
      .o_flag_end    (flag_end),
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

  // loss counters, a clock behind their events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_full_add_r <= '0;
      delay_full_add_r <= '0;
      window_full_r <= '0;
      delay_full_r <= '0;
    end else begin
      window_full_add_r <= window_full;
      delay_full_add_r <= delay_full;
      window_full_r <= count_add(window_full_r, 4'(window_full_add_r));
      delay_full_r <= count_add(delay_full_r, delay_full_add_r);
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
  // a flagged mark waits only while a commit is pending
  assert property (@(posedge i_clk) disable iff (!i_rst_n) holding |-> i_tm_pending);

  // the local tag follows the configuration's outside the hand-over
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !holding && !o_epoch_retire && !$past(
      o_epoch_retire
  ) && !emit_busy && (o_valid == '0) |-> cur_tag == i_tm_cur_tag);
`endif

endmodule
