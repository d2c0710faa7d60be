module pcp_coinc
  import pcp_pkg::*;
  import pcp_coinc_pkg::*;
#(
    parameter int unsigned SLOT_DEPTH = 32,
    parameter int unsigned LINE_SLOTS = 80,
    parameter int unsigned DELAY_CREDITS = DELAY_LINE_DEPTH,
    parameter int unsigned BUFFER_DEPTH = 32,
    parameter int unsigned QUEUE_DEPTH = 32,
    // verilator lint_off VARHIDDEN
    parameter int unsigned HOLD_DEPTH = pcp_pkg::HOLD_DEPTH
    // verilator lint_on VARHIDDEN
) (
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

  localparam int MATCH_W = $bits(match_t);
  localparam int HAND_W = MATCH_W + $bits(hand_extra_t);
  localparam int HAND_CW = $clog2(HAND_DEPTH + 1);

  pairing_t settings_r[2];
  logic [DELAY_W:0] span_r[2];
  time_t horizon_r;

  // prompt match
  logic in_empty;
  match_t match_lanes[LANES];
  logic [LANES-1:0] match_valid;
  seq_t alloc_seq;
  logic [1:0] alloc;
  time_t alloc_stamp[2];
  crystal_t alloc_crystal[2];
  logic [1:0] alloc_tag;
  logic [PROMPT_N:0] close;
  seq_t [PROMPT_N:0] close_seq;
  score_t [PROMPT_N:0] close_score;
  seq_t release_seq;
  logic [1:0] open_tags;
  logic [1:0][FULL_W-1:0] window_full;
  logic slot_room;

  // hand-over
  hand_extra_t hand_extra_in[LANES];
  logic last_live_valid_r;
  time_t last_live_time_r;
  logic [DELAY_W-1:0] last_live_delay_r;
  logic [HAND_W-1:0] hand_in[2];
  logic [HAND_W-1:0] hand_out[2];
  logic [1:0] hand_pop;
  logic [HAND_CW-1:0] hand_count;
  match_t hand_lanes[LANES];
  hand_extra_t hand_extra[LANES];

  // ring
  logic [TOF_W-1:0] slot_start[SLOT_DEPTH];
  crystal_t slot_crystal[SLOT_DEPTH];
  logic slot_tag[SLOT_DEPTH];
  narrow_t slot_state[SLOT_DEPTH];

  // delayed match
  entry_t entries[LANES];
  logic [LANES-1:0] entry_valid;
  narrow_t line_state[LINE_SLOTS];
  crystal_t line_crystal[LINE_SLOTS];
  logic [TOF_W-1:0] line_start[LINE_SLOTS];
  logic [LINE_SLOTS-1:0] line_tag;
  logic [1:0] line_empty;
  logic delay_busy;
  seq_t delay_next;
  logic last_valid;
  time_t last_time;
  logic [3:0] delay_full;
  logic [CREDIT_W-1:0] closed_count;

  // enumeration and decision
  logic buffer_room;
  record_t records[LANES];
  logic [LANES-1:0] record_valid;
  logic queue_room;
  logic queue_busy;
  seq_t queue_head;
  seq_t done;
  out_t decided[LANES];
  logic [LANES-1:0] decided_valid;

  // epoch order
  logic order_ready;
  logic cur_tag;
  logic holding;
  time_t flag_end;
  logic [1:0] close_all;
  logic [31:0] hold_closed;
  logic [31:0] prompts;
  logic [31:0] delayeds;
  logic old_clear_r;
  seq_t old_seq_r;
  logic old_done_r;

  logic [1:0][FULL_W-1:0] window_full_add_r;
  logic [3:0] delay_full_add_r;
  logic [31:0] window_full_r;
  logic [31:0] delay_full_r;

  // a tag's settings change only while no single of that tag is in the unit
  always_ff @(posedge i_clk) begin
    for (int t = 0; t < 2; t++) begin
      settings_r[t].window <= i_tm_settings[t].window;
      settings_r[t].delay <= i_tm_settings[t].delay;
      settings_r[t].policy <= i_tm_settings[t].policy;
      settings_r[t].fov_mask <= i_tm_settings[t].fov_mask;
      span_r[t] <= (DELAY_W + 1)'(settings_r[t].delay) + (DELAY_W + 1)'(settings_r[t].window);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) horizon_r <= '0;
    else horizon_r <= i_horizon;
  end

  pcp_coinc_prompt u_prompt (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_items        (i_items),
      .i_valid        (i_valid),
      .o_ready        (o_ready),
      .i_settings     (settings_r),
      .i_horizon      (horizon_r),
      .i_slot_room    (slot_room),
      .i_hand_count   (3'(hand_count)),
      .o_in_empty     (in_empty),
      .o_lanes        (match_lanes),
      .o_lane_valid   (match_valid),
      .o_alloc_seq    (alloc_seq),
      .o_alloc        (alloc),
      .o_alloc_stamp  (alloc_stamp),
      .o_alloc_crystal(alloc_crystal),
      .o_alloc_tag    (alloc_tag),
      .o_close        (close),
      .o_close_seq    (close_seq),
      .o_close_score  (close_score),
      .o_release      (release_seq),
      .o_open_tags    (open_tags),
      .o_window_full  (window_full)
  );

  pcp_coinc_ring #(
      .SLOT_DEPTH(SLOT_DEPTH)
  ) u_ring (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_alloc_seq    (alloc_seq),
      .i_alloc        (alloc),
      .i_alloc_stamp  (alloc_stamp),
      .i_alloc_crystal(alloc_crystal),
      .i_alloc_tag    (alloc_tag),
      .i_close        (close),
      .i_close_seq    (close_seq),
      .i_close_score  (close_score),
      .i_release      (release_seq),
      .i_done         (done),
      .o_room         (slot_room),
      .o_start        (slot_start),
      .o_crystal      (slot_crystal),
      .o_tag          (slot_tag),
      .o_state        (slot_state)
  );

  // Each entry gets the low bits of its delayed window's start and its distance
  // from the live single before it as it is written, so that the admission of
  // the delayed match reads them from the queue.
  // x is y plus one: the bits that differ run from bit 0 up to the lowest 0 of
  // y, which x sets, or y is all ones and x is zero. Found without a carry
  // chain.
  function automatic logic is_next(logic [TIME_W-GAP_W-1:0] x, logic [TIME_W-GAP_W-1:0] y);
    logic [TIME_W-GAP_W-1:0] differ;
    logic [TIME_W-GAP_W:0] higher;
    logic ok;
    differ = x ^ y;
    higher = {1'b0, differ};
    ok = differ[0];
    for (int i = 0; i < TIME_W - GAP_W; i++) begin
      if (higher[i+1] && !differ[i]) ok = 1'b0;
      if (differ[i] && x[i] == higher[i+1]) ok = 1'b0;
    end
    return ok || (x == '0 && y == '1);
  endfunction

  // The distance is found from the low GAP_W bits and a compare of the high
  // bits, a step shorter than a full subtraction.
  function automatic hand_extra_t extra_of(time_t stamp, logic [DELAY_W-1:0] delay,
                                           logic [DELAY_W:0] span, logic prev_valid,
                                           time_t prev_time, logic [DELAY_W-1:0] prev_delay);
    hand_extra_t extra;
    logic [GAP_W:0] low;
    logic [TIME_W-GAP_W-1:0] high;
    high = stamp[TIME_W-1:GAP_W];
    low = {1'b0, stamp[GAP_W-1:0]} - {1'b0, prev_time[GAP_W-1:0]};
    extra.start = START_W'(stamp) + START_W'(delay);
    extra.finish = START_W'(stamp) + START_W'(span);
    if (prev_valid && ((high == prev_time[TIME_W-1:GAP_W] && !low[GAP_W]) || (is_next(
            high, prev_time[TIME_W-1:GAP_W]
        ) && low[GAP_W])))
      extra.gap = low[GAP_W-1:0];
    else extra.gap = '1;
    extra.reach = extra.gap >= GAP_W'(prev_delay);
    return extra;
  endfunction

  // Lane 1 follows lane 0 when lane 0 is a live single, because the prompt
  // match writes lane 1 only with lane 0.
  always_comb begin
    hand_extra_t after_first;
    hand_extra_t after_last;
    for (int l = 0; l < LANES; l++) begin
      after_last = extra_of(
        match_lanes[l].entry.stamp,
        settings_r[match_lanes[l].entry.tag].delay,
        span_r[match_lanes[l].entry.tag],
        last_live_valid_r,
        last_live_time_r,
        last_live_delay_r
      );
      after_first = extra_of(
        match_lanes[l].entry.stamp,
        settings_r[match_lanes[l].entry.tag].delay,
        span_r[match_lanes[l].entry.tag],
        1'b1,
        match_lanes[0].entry.stamp,
        settings_r[match_lanes[0].entry.tag].delay
      );
      hand_extra_in[l] = (l == 1 && match_lanes[0].single) ? after_first : after_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_live_valid_r <= 1'b0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        if (match_valid[l] && match_lanes[l].single) begin
          last_live_valid_r <= 1'b1;
          last_live_time_r  <= match_lanes[l].entry.stamp;
          last_live_delay_r <= settings_r[match_lanes[l].entry.tag].delay;
        end
      end
    end
  end

  assign hand_in[0] = {hand_extra_in[0], match_lanes[0]};
  assign hand_in[1] = {hand_extra_in[1], match_lanes[1]};

  pcp_coinc_fifo2 #(
      .WIDTH(HAND_W),
      .DEPTH(HAND_DEPTH)
  ) u_hand (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_push     (match_valid),
      .i_data     (hand_in),
      .i_pop_count(hand_pop),
      .o_data     (hand_out),
      .o_count    (hand_count)
  );

  assign {hand_extra[0], hand_lanes[0]} = hand_out[0];
  assign {hand_extra[1], hand_lanes[1]} = hand_out[1];

  pcp_coinc_delay #(
      .LINE_SLOTS   (LINE_SLOTS),
      .DELAY_CREDITS(DELAY_CREDITS)
  ) u_delay (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_settings    (settings_r),
      .i_lanes       (hand_lanes),
      .i_extra       (hand_extra),
      .i_lane_count  (3'(hand_count)),
      .o_pop         (hand_pop),
      .i_room        (buffer_room),
      .i_idle        (in_empty),
      .i_horizon     (horizon_r),
      .i_done        (done),
      .i_close_all   (close_all),
      .o_entries     (entries),
      .o_entry_valid (entry_valid),
      .o_line_state  (line_state),
      .o_line_crystal(line_crystal),
      .o_line_start  (line_start),
      .o_line_tag    (line_tag),
      .o_line_empty  (line_empty),
      .o_busy        (delay_busy),
      .o_next        (delay_next),
      .o_last_valid  (last_valid),
      .o_last_time   (last_time),
      .o_delay_full  (delay_full),
      .o_closed_count(closed_count)
  );

  pcp_coinc_enum #(
      .BUFFER_DEPTH(BUFFER_DEPTH),
      .SLOT_DEPTH  (SLOT_DEPTH),
      .LINE_SLOTS  (LINE_SLOTS)
  ) u_enum (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_entries     (entries),
      .i_entry_valid (entry_valid),
      .i_next        (delay_next),
      .o_room        (buffer_room),
      .i_slot_start  (slot_start),
      .i_slot_crystal(slot_crystal),
      .i_slot_tag    (slot_tag),
      .i_line_crystal(line_crystal),
      .i_line_start  (line_start),
      .i_line_tag    (line_tag),
      .i_hold_closed (hold_closed),
      .i_queue_room  (queue_room),
      .i_queue_busy  (queue_busy),
      .i_queue_head  (queue_head),
      .o_records     (records),
      .o_record_valid(record_valid),
      .o_done        (done)
  );

  pcp_coinc_decide #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .SLOT_DEPTH (SLOT_DEPTH),
      .LINE_SLOTS (LINE_SLOTS)
  ) u_decide (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_settings    (settings_r),
      .i_records     (records),
      .i_record_valid(record_valid),
      .o_room        (queue_room),
      .o_busy        (queue_busy),
      .o_head        (queue_head),
      .i_slot_state  (slot_state),
      .i_line_state  (line_state),
      .o_items       (decided),
      .o_valid       (decided_valid),
      .i_ready       (order_ready)
  );

  // The old epoch is complete once no single of the old tag can still arrive, no
  // window of the old tag is open, and every single taken by then is decided.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !holding) begin
      old_clear_r <= 1'b0;
      old_done_r  <= 1'b0;
    end else begin
      if (!old_clear_r && !open_tags[cur_tag] && line_empty[cur_tag] &&
          ((last_valid && bound_covers(
              last_time, 1'b1, flag_end
          )) || (in_empty && hand_count == '0 && !delay_busy && bound_covers(
              horizon_r, 1'b0, flag_end
          )))) begin
        old_clear_r <= 1'b1;
        old_seq_r   <= alloc_seq;
      end
      old_done_r <= old_clear_r && seq_at_or_before(old_seq_r, done);
    end
  end

  pcp_coinc_order #(
      .HOLD_DEPTH(HOLD_DEPTH)
  ) u_order (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_items       (decided),
      .i_valid       (decided_valid),
      .o_ready       (order_ready),
      .i_old_done    (old_done_r),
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
      window_full_r <= count_add(window_full_r, window_full_add_r[0] + window_full_add_r[1]);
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
  // the prompt match writes its lanes into the hand-over queue in order
  assert property (@(posedge i_clk) disable iff (!i_rst_n) match_valid[1] |-> match_valid[0]);

  // a flagged mark waits only while a commit is pending
  assert property (@(posedge i_clk) disable iff (!i_rst_n) holding |-> i_tm_pending);

  // the old epoch is not found clear while a final state of its tag is still on
  // its way into the ring
  for (genvar j = 0; j <= PROMPT_N; j++) begin : g_close_open
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && holding && !old_clear_r && close[j] && slot_tag[$clog2(
        SLOT_DEPTH
    )'(close_seq[j])] == cur_tag |=> !old_clear_r);
  end

  // the local tag follows the configuration's outside the hand-over
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !holding && !o_epoch_retire && !$past(
      o_epoch_retire
  ) && (o_valid == '0) |-> cur_tag == i_tm_cur_tag);
`endif

endmodule
