module pcp_gate_tagger
  import pcp_pkg::*;
  import pcp_beat_pkg::*;
  import pcp_reg_pkg::*;
#(
    // named as in the unit's port table, with the package value as default
    /* verilator lint_off VARHIDDEN */
    parameter int MAX_GATES = pcp_pkg::MAX_GATES
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                                                 i_clk,
    input  logic                                                 i_rst_n,
    input  item_t                                                i_items      [LANES],
    input  logic        [      LANES-1:0]                        i_valid,
    output logic                                                 o_ready,
    input  beat_event_t                                          i_event,
    input  logic                                                 i_event_valid,
    output item_t                                                o_items      [LANES],
    output logic        [      LANES-1:0]                        o_valid,
    input  logic                                                 i_ready,
    output logic        [BEAT_COUNTS-1:0][           31:0]       o_counts,
    output logic        [  MAX_GATES-1:0][GATE_COUNTS-1:0][31:0] o_gate_counts
);

  localparam int ITEM_W = $bits(item_t);
  localparam int PAIR_W = 2 * ITEM_W + 1;
  localparam int PAIR_DEPTH = 4;
  localparam int EVENT_W = $bits(beat_event_t);
  localparam int INSERT_DEPTH = 3;
  localparam int INSERT_CW = 2;
  localparam int STAGES = 5;

  typedef logic [31:0] count_t;

  // input pairs
  logic pair_push;
  logic pair_full;
  logic pair_pop;
  logic pair_empty;
  logic [PAIR_W-1:0] pair_data_in;
  logic [PAIR_W-1:0] pair_data;
  logic [$clog2(PAIR_DEPTH+1)-1:0] pair_count;
  item_t pair_item0;
  item_t pair_item1;
  logic pair_valid1;
  logic lane_ptr_r, lane_ptr_nxt;

  // beat record queue
  logic event_push;
  logic event_full;
  logic event_pop;
  logic event_empty;
  beat_event_t head;
  logic [$clog2(EVENT_QUEUE_DEPTH+1)-1:0] event_count;
  logic event_drop;

  // order stage
  order_lane_t insert_r[INSERT_DEPTH], insert_nxt[INSERT_DEPTH];
  logic [INSERT_CW-1:0] insert_count_r, insert_count_nxt;
  order_lane_t build[INSERT_DEPTH];
  logic [INSERT_CW-1:0] build_count;
  logic coinc_seen_r, coinc_seen_nxt;
  time_t coinc_max_r, coinc_max_nxt;
  logic token_seen_r, token_seen_nxt;
  time_t token_max_r, token_max_nxt;
  count_t drop_pending_r, drop_pending_nxt;
  item_t a_item;
  item_t b_item;
  logic a_avail;
  logic b_avail;
  logic head_commit;
  logic head_late;
  logic a_due;
  logic b_due;
  logic take_a;
  logic take_b;
  logic pop_record;
  logic take_mark_commit;
  order_lane_t order_lane[LANES];
  logic [LANES-1:0] order_valid;

  // pipeline
  logic advance;
  order_lane_t s0_r[LANES], s0_nxt[LANES];
  logic [LANES-1:0] s0_valid_r;
  gate_lane_t s1_r[LANES], s1_nxt[LANES];
  gate_lane_t s2_r[LANES], s2_nxt[LANES];
  gate_lane_t s3_r[LANES], s3_nxt[LANES];
  item_t s4_r[LANES], s4_nxt[LANES];
  logic [STAGES-1:1][LANES-1:0] valid_r;
  region_t cur_r, cur_nxt;
  region_t prev_r, prev_nxt;
  region_t lane1_cur;
  region_t lane1_prev;

  // counters
  count_t counts_r[BEAT_COUNTS], counts_nxt[BEAT_COUNTS];
  count_t counts_order[BEAT_COUNTS];
  count_t open_r[MAX_GATES][2], open_nxt[MAX_GATES][2];
  count_t total_r[MAX_GATES][GATE_COUNTS], total_nxt[MAX_GATES][GATE_COUNTS];

  // the helpers below take whole structs and use a few fields of each
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic region_t close_region(region_t region, verdict_e verdict);
    region_t result;
    result = region;
    result.closed = 1'b1;
    result.verdict = verdict;
    return result;
  endfunction

  function automatic gate_lane_t classify(order_lane_t lane, region_t cur, region_t prev);
    gate_lane_t result;
    time_t diff_cur;
    time_t diff_prev;
    time_t diff;
    logic in_cur;
    region_t region;
    result = '0;
    result.item = lane.item;
    diff_cur = lane.item.stamp - cur.start;
    diff_prev = lane.item.stamp - prev.start;
    in_cur = !cur.has_start || !diff_cur[TIME_W-1];
    region = in_cur ? cur : prev;
    diff = in_cur ? diff_cur : diff_prev;
    result.is_coinc = kind_is_coinc(lane.item.kind);
    result.in_beat = region.has_start && region.is_beat;
    result.closed = region.closed;
    result.accepted = (region.verdict == VERDICT_ACCEPTED);
    result.saturated = |diff[TIME_W-1:COARSE_SHIFT+COARSE_W];
    result.distance = diff[COARSE_SHIFT+COARSE_W-1:COARSE_SHIFT];
    result.recip = region.recip;
    result.gate_count = region.gate_count;
    if (result.is_coinc) begin
      result.item.beat = result.in_beat ? region.beat : '0;
    end
    result.flush = lane.update && cur.has_start && cur.is_beat;
    result.flush_accepted = (lane.close_verdict == VERDICT_ACCEPTED);
    return result;
  endfunction

  function automatic order_lane_t plain_lane(item_t item);
    order_lane_t lane;
    lane = '0;
    lane.item = item;
    return lane;
  endfunction

  function automatic order_lane_t epoch_lane(epoch_class_e epoch_class);
    order_lane_t lane;
    lane = '0;
    lane.item.kind = ITEM_EPOCH;
    lane.item.code = {2'b00, epoch_class};
    return lane;
  endfunction

  function automatic logic record_due(beat_event_t record, item_t item);
    if (kind_is_coinc(item.kind)) begin
      return (record.kind != BEAT_EVENT_COMMIT) && time_at_or_before(record.start, item.stamp);
    end
    return kind_is_token(item.kind) && time_before(record.start, item.stamp);
  endfunction

  // running maximum of the keys seen, over two new items at once
  function automatic time_t key_max(logic old_seen, time_t old_max, logic a_use, time_t a_key,
                                    logic b_use, time_t b_key);
    logic a_over_old;
    logic b_over_old;
    logic b_over_a;
    a_over_old = !old_seen || time_before(old_max, a_key);
    b_over_old = !old_seen || time_before(old_max, b_key);
    b_over_a   = time_before(a_key, b_key);
    if (b_use && b_over_old && (!a_use || b_over_a)) begin
      return b_key;
    end
    if (a_use && a_over_old) begin
      return a_key;
    end
    return old_max;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic unused_bits;
  assign unused_bits = ^{pair_count, event_count};

  // input pairs
  assign pair_push = i_valid[0] && !pair_full;
  assign pair_data_in = {i_valid[1], i_items[1], i_items[0]};

  pcp_fifo #(
      .WIDTH(PAIR_W),
      .DEPTH(PAIR_DEPTH)
  ) u_pairs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (pair_push),
      .i_data (pair_data_in),
      .o_full (pair_full),
      .i_pop  (pair_pop),
      .o_data (pair_data),
      .o_empty(pair_empty),
      .o_count(pair_count)
  );

  assign o_ready = !pair_full;
  assign pair_item0 = pair_data[ITEM_W-1:0];
  assign pair_item1 = pair_data[2*ITEM_W-1:ITEM_W];
  assign pair_valid1 = pair_data[2*ITEM_W];

  // beat record queue
  assign event_push = i_event_valid && !event_full;
  assign event_drop = i_event_valid && event_full;

  pcp_fifo #(
      .WIDTH(EVENT_W),
      .DEPTH(EVENT_QUEUE_DEPTH)
  ) u_events (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (event_push),
      .i_data (i_event),
      .o_full (event_full),
      .i_pop  (event_pop),
      .o_data (head),
      .o_empty(event_empty),
      .o_count(event_count)
  );

  // order stage
  assign advance = i_ready || !valid_r[STAGES-1][0];
  assign a_item = lane_ptr_r ? pair_item1 : pair_item0;
  assign b_item = pair_item1;
  assign a_avail = !pair_empty;
  assign b_avail = !pair_empty && !lane_ptr_r && pair_valid1;
  assign head_commit = (head.kind == BEAT_EVENT_COMMIT);
  assign head_late = !event_empty && (head_commit ? (token_seen_r && time_at_or_before(
      head.start, token_max_r
  )) : ((coinc_seen_r && time_at_or_before(
      head.start, coinc_max_r
  )) || (token_seen_r && time_before(
      head.start, token_max_r
  ))));
  assign a_due = !event_empty && record_due(head, a_item);
  assign b_due = !event_empty && record_due(head, b_item);
  assign take_mark_commit = !event_empty && head_commit && (a_item.kind == ITEM_TIME_MARK) &&
      (head.start == a_item.stamp);

  always_comb begin
    order_lane[0] = '0;
    order_lane[1] = '0;
    order_valid = '0;
    take_a = 1'b0;
    take_b = 1'b0;
    pop_record = 1'b0;
    build[0] = '0;
    build[1] = '0;
    build[2] = '0;
    build_count = '0;
    insert_nxt = insert_r;
    insert_count_nxt = insert_count_r;
    drop_pending_nxt = drop_pending_r + (event_drop ? 32'd1 : 32'd0);
    counts_order = counts_r;
    if (event_drop) begin
      counts_order[BEAT_COUNT_RWAVE_DROPPED] = counts_r[BEAT_COUNT_RWAVE_DROPPED] + 1'b1;
    end

    if (insert_count_r != '0) begin
      // inserted items go first
      order_lane[0]  = insert_r[0];
      order_valid[0] = 1'b1;
      if (insert_count_r >= INSERT_CW'(2)) begin
        order_lane[1] = insert_r[1];
        order_valid[1] = 1'b1;
        insert_nxt[0] = insert_r[2];
        insert_count_nxt = insert_count_r - INSERT_CW'(2);
      end else begin
        insert_count_nxt = '0;
      end
    end else if (head_late || (a_avail && a_due)) begin
      // expand the beat record
      pop_record = 1'b1;
      unique case (head.kind)
        BEAT_EVENT_RWAVE: begin
          build[0].item.kind = ITEM_RWAVE;
          build[0].item.stamp = head.r_time;
          build[0].item.beat = head.beat;
          build[0].item.flag = head_late;
          build[0].update = 1'b1;
          build[0].next.has_start = 1'b1;
          build[0].next.is_beat = 1'b1;
          build[0].next.start = head.start;
          build[0].next.beat = head.beat;
          build[0].next.recip = head.gate_recip;
          build[0].next.gate_count = head.gate_count;
          build[0].close_verdict = head.close_valid ? head.verdict : VERDICT_REJECTED;
          build_count = INSERT_CW'(1);
          if (head.close_valid) begin
            build[1].item.kind = ITEM_VERDICT;
            build[1].item.beat = head.closed_beat;
            build[1].item.code = {2'b00, head.verdict};
            build[1].item.value = {8'd0, head.rr};
            build_count = INSERT_CW'(2);
          end
          counts_order[BEAT_COUNT_BEATS] = counts_r[BEAT_COUNT_BEATS] + 1'b1;
          if (head_late) begin
            counts_order[BEAT_COUNT_LATE_RWAVE] = counts_r[BEAT_COUNT_LATE_RWAVE] + 1'b1;
          end
          if (head.close_valid && (head.verdict == VERDICT_ACCEPTED)) begin
            counts_order[BEAT_COUNT_ACCEPTED] = counts_r[BEAT_COUNT_ACCEPTED] + 1'b1;
          end
          if (head.close_valid && (head.verdict != VERDICT_ACCEPTED)) begin
            counts_order[BEAT_COUNT_REJECTED] = counts_r[BEAT_COUNT_REJECTED] + 1'b1;
          end
        end
        BEAT_EVENT_MISSED: begin
          build[0].item.kind = ITEM_VERDICT;
          build[0].item.beat = head.closed_beat;
          build[0].item.code = {2'b00, VERDICT_MISSED};
          build[0].update = 1'b1;
          build[0].next.has_start = 1'b1;
          build[0].next.start = head.start;
          build[0].close_verdict = VERDICT_MISSED;
          build_count = INSERT_CW'(1);
          counts_order[BEAT_COUNT_MISSED] = counts_r[BEAT_COUNT_MISSED] + 1'b1;
        end
        default: begin
          build_count = '0;
        end
      endcase
      if (head.commit) begin
        build[build_count] = epoch_lane(EPOCH_CLASS_RWAVE);
        build_count = build_count + 1'b1;
      end
      insert_nxt = build;
      insert_count_nxt = build_count;
    end else if (a_avail) begin
      order_lane[0] = plain_lane(a_item);
      order_valid[0] = 1'b1;
      take_a = 1'b1;
      if (a_item.kind == ITEM_TIME_MARK) begin
        // followers of a time mark
        if (a_item.flag) begin
          build[build_count] = epoch_lane(EPOCH_CLASS_TIME_MARK);
          build_count = build_count + 1'b1;
        end
        if (take_mark_commit) begin
          pop_record = 1'b1;
          build[build_count] = epoch_lane(EPOCH_CLASS_RWAVE);
          build_count = build_count + 1'b1;
        end
        if (drop_pending_r != '0) begin
          build[build_count].item.kind = ITEM_LOSS;
          build[build_count].item.stamp = a_item.stamp;
          build[build_count].item.code = LOSS_RWAVE_QUEUE;
          build[build_count].item.value = drop_pending_r;
          build_count = build_count + 1'b1;
          drop_pending_nxt = event_drop ? 32'd1 : 32'd0;
        end
        insert_nxt = build;
        insert_count_nxt = build_count;
      end else if (b_avail && !b_due && (b_item.kind != ITEM_TIME_MARK)) begin
        order_lane[1] = plain_lane(b_item);
        order_valid[1] = 1'b1;
        take_b = 1'b1;
      end
    end

    if (!advance) begin
      order_valid = '0;
      take_a = 1'b0;
      take_b = 1'b0;
      pop_record = 1'b0;
      insert_nxt = insert_r;
      insert_count_nxt = insert_count_r;
      drop_pending_nxt = drop_pending_r + (event_drop ? 32'd1 : 32'd0);
      counts_order = counts_r;
      if (event_drop) begin
        counts_order[BEAT_COUNT_RWAVE_DROPPED] = counts_r[BEAT_COUNT_RWAVE_DROPPED] + 1'b1;
      end
    end
  end

  assign event_pop = pop_record;
  assign pair_pop  = take_b || (take_a && (lane_ptr_r || !pair_valid1));

  always_comb begin
    lane_ptr_nxt = lane_ptr_r;
    if (pair_pop) begin
      lane_ptr_nxt = 1'b0;
    end else if (take_a) begin
      lane_ptr_nxt = 1'b1;
    end
  end

  // keys seen so far decide whether a record is late
  always_comb begin
    logic a_coinc;
    logic b_coinc;
    logic a_token;
    logic b_token;
    a_coinc = take_a && kind_is_coinc(a_item.kind);
    b_coinc = take_b && kind_is_coinc(b_item.kind);
    a_token = take_a && kind_is_token(a_item.kind);
    b_token = take_b && kind_is_token(b_item.kind);
    coinc_seen_nxt = coinc_seen_r || a_coinc || b_coinc;
    token_seen_nxt = token_seen_r || a_token || b_token;
    coinc_max_nxt =
        key_max(coinc_seen_r, coinc_max_r, a_coinc, a_item.stamp, b_coinc, b_item.stamp);
    token_max_nxt =
        key_max(token_seen_r, token_max_r, a_token, a_item.stamp, b_token, b_item.stamp);
  end

  // region of each lane
  assign lane1_cur  = s0_r[0].update ? s0_r[0].next : cur_r;
  assign lane1_prev = s0_r[0].update ? close_region(cur_r, s0_r[0].close_verdict) : prev_r;

  always_comb begin
    s0_nxt = order_lane;
    s1_nxt[0] = classify(s0_r[0], cur_r, prev_r);
    s1_nxt[1] = classify(s0_r[1], lane1_cur, lane1_prev);
    if (!s0_valid_r[1]) begin
      s1_nxt[1].flush = 1'b0;
    end
    cur_nxt  = cur_r;
    prev_nxt = prev_r;
    if (s0_valid_r[1] && s0_r[1].update) begin
      cur_nxt  = s0_r[1].next;
      prev_nxt = close_region(lane1_cur, s0_r[1].close_verdict);
    end else if (s0_valid_r[0] && s0_r[0].update) begin
      cur_nxt  = s0_r[0].next;
      prev_nxt = close_region(cur_r, s0_r[0].close_verdict);
    end
  end

  // gate multiply, split in two halves of the reciprocal
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      s2_nxt[lane] = s1_r[lane];
      s2_nxt[lane].product_low = PRODUCT_W'(s1_r[lane].distance *
                                            s1_r[lane].recip[RECIP_LOW_W-1:0]);
      s2_nxt[lane].product_high = PRODUCT_W'(s1_r[lane].distance *
                                             s1_r[lane].recip[GATE_RECIP_W-1:RECIP_LOW_W]);
      s3_nxt[lane] = s2_r[lane];
      s3_nxt[lane].gate_full = GATE_FULL_W'((s2_r[lane].product_low +
                                             (s2_r[lane].product_high << RECIP_LOW_W)) >>
                                            GATE_RECIP_SHIFT);
    end
  end

  // gate code and counters
  always_comb begin
    logic [LANES-1:0] normal;
    logic [LANES-1:0] delayed;
    logic [LANES-1:0] flush;
    count_t open_add;
    count_t flushed;
    count_t direct;
    logic [GATE_W-1:0] gate[LANES];
    open_nxt  = open_r;
    total_nxt = total_r;
    for (int lane = 0; lane < LANES; lane++) begin
      s4_nxt[lane] = s3_r[lane].item;
      delayed[lane] = (s3_r[lane].item.kind == ITEM_DELAYED);
      normal[lane] = s3_r[lane].in_beat && !s3_r[lane].saturated &&
          (s3_r[lane].gate_full < GATE_FULL_W'(s3_r[lane].gate_count)) &&
          (s3_r[lane].gate_full < GATE_FULL_W'(MAX_GATES));
      gate[lane] = !s3_r[lane].in_beat ? GATE_NONE : normal[lane] ?
          s3_r[lane].gate_full[GATE_W-1:0] : GATE_OVERTIME;
      if (s3_r[lane].is_coinc) begin
        s4_nxt[lane].gate = gate[lane];
      end
      flush[lane] = advance && valid_r[3][lane] && s3_r[lane].flush;
    end
    for (int g = 0; g < MAX_GATES; g++) begin
      for (int t = 0; t < 2; t++) begin
        logic [LANES-1:0] open_hit;
        logic [LANES-1:0] closed_hit;
        logic flush_accepted;
        for (int lane = 0; lane < LANES; lane++) begin
          open_hit[lane] = advance && valid_r[3][lane] && s3_r[lane].is_coinc && normal[lane] &&
              !s3_r[lane].closed && (gate[lane] == GATE_W'(g)) && (delayed[lane] == t[0]);
          closed_hit[lane] = advance && valid_r[3][lane] && s3_r[lane].is_coinc &&
              normal[lane] && s3_r[lane].closed && (gate[lane] == GATE_W'(g)) &&
              (delayed[lane] == t[0]);
        end
        flush_accepted = flush[0] ? s3_r[0].flush_accepted : s3_r[1].flush_accepted;
        // the record in lane 0 comes before the item in lane 1, and vice versa
        open_add = count_t'(open_hit[0]) + count_t'(open_hit[1]);
        flushed = '0;
        if (flush[0]) begin
          flushed = open_r[g][t];
          open_nxt[g][t] = count_t'(open_hit[1]);
        end else if (flush[1]) begin
          flushed = open_r[g][t] + count_t'(open_hit[0]);
          open_nxt[g][t] = '0;
        end else begin
          open_nxt[g][t] = open_r[g][t] + open_add;
        end
        for (int v = 0; v < 2; v++) begin
          direct = '0;
          for (int lane = 0; lane < LANES; lane++) begin
            if (closed_hit[lane] && (s3_r[lane].accepted == (v == 0))) begin
              direct = direct + 1'b1;
            end
          end
          if ((flush[0] || flush[1]) && (flush_accepted == (v == 0))) begin
            direct = direct + flushed;
          end
          total_nxt[g][2*v+t] = total_r[g][2*v+t] + direct;
        end
      end
    end
  end

  // overtime and no-beat counters
  always_comb begin
    counts_nxt = counts_order;
    for (int lane = 0; lane < LANES; lane++) begin
      if (advance && valid_r[3][lane] && s3_r[lane].is_coinc) begin
        if (!s3_r[lane].in_beat) begin
          if (s3_r[lane].item.kind == ITEM_DELAYED) begin
            counts_nxt[BEAT_COUNT_NOBEAT_DELAYEDS] = counts_nxt[BEAT_COUNT_NOBEAT_DELAYEDS] + 1'b1;
          end else begin
            counts_nxt[BEAT_COUNT_NOBEAT_PROMPTS] = counts_nxt[BEAT_COUNT_NOBEAT_PROMPTS] + 1'b1;
          end
        end else if (s4_nxt[lane].gate == GATE_OVERTIME) begin
          if (s3_r[lane].item.kind == ITEM_DELAYED) begin
            counts_nxt[BEAT_COUNT_OVERTIME_DELAYEDS] =
                counts_nxt[BEAT_COUNT_OVERTIME_DELAYEDS] + 1'b1;
          end else begin
            counts_nxt[BEAT_COUNT_OVERTIME_PROMPTS] =
                counts_nxt[BEAT_COUNT_OVERTIME_PROMPTS] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_ptr_r <= 1'b0;
      insert_count_r <= '0;
      for (int i = 0; i < INSERT_DEPTH; i++) begin
        insert_r[i] <= '0;
      end
      coinc_seen_r <= 1'b0;
      coinc_max_r <= '0;
      token_seen_r <= 1'b0;
      token_max_r <= '0;
      drop_pending_r <= '0;
      s0_valid_r <= '0;
      valid_r <= '0;
      cur_r <= '0;
      prev_r <= '0;
      for (int lane = 0; lane < LANES; lane++) begin
        s0_r[lane] <= '0;
        s1_r[lane] <= '0;
        s2_r[lane] <= '0;
        s3_r[lane] <= '0;
        s4_r[lane] <= '0;
      end
      for (int c = 0; c < BEAT_COUNTS; c++) begin
        counts_r[c] <= '0;
      end
      for (int g = 0; g < MAX_GATES; g++) begin
        open_r[g][0] <= '0;
        open_r[g][1] <= '0;
        for (int c = 0; c < GATE_COUNTS; c++) begin
          total_r[g][c] <= '0;
        end
      end
    end else begin
      lane_ptr_r <= lane_ptr_nxt;
      insert_r <= insert_nxt;
      insert_count_r <= insert_count_nxt;
      coinc_seen_r <= coinc_seen_nxt;
      coinc_max_r <= coinc_max_nxt;
      token_seen_r <= token_seen_nxt;
      token_max_r <= token_max_nxt;
      drop_pending_r <= drop_pending_nxt;
      counts_r <= counts_nxt;
      open_r <= open_nxt;
      total_r <= total_nxt;
      if (advance) begin
        s0_r <= s0_nxt;
        s0_valid_r <= order_valid;
        s1_r <= s1_nxt;
        s2_r <= s2_nxt;
        s3_r <= s3_nxt;
        s4_r <= s4_nxt;
        valid_r <= {valid_r[STAGES-2:1], s0_valid_r};
        cur_r <= cur_nxt;
        prev_r <= prev_nxt;
      end
    end
  end

  assign o_items = s4_r;
  assign o_valid = valid_r[STAGES-1];

  always_comb begin
    for (int c = 0; c < BEAT_COUNTS; c++) begin
      o_counts[c] = counts_r[c];
    end
    for (int g = 0; g < MAX_GATES; g++) begin
      for (int c = 0; c < GATE_COUNTS; c++) begin
        o_gate_counts[g][c] = total_r[g][c];
      end
    end
  end

`ifndef SYNTHESIS
  a_lane1_with_lane0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid[1] |-> o_valid[0])
  else $error("pcp_gate_tagger: lane 1 without lane 0");

  item_t held_lane0;
  item_t held_lane1;
  assign held_lane0 = s4_r[0];
  assign held_lane1 = s4_r[1];

  a_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid[0] && !i_ready |=> $stable(
      o_valid
  ) && $stable(
      held_lane0
  ) && $stable(
      held_lane1
  ))
  else $error("pcp_gate_tagger: output changed under backpressure");

  a_one_update_per_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(s0_valid_r[0] && s0_r[0].update && s0_valid_r[1] && s0_r[1].update))
  else $error("pcp_gate_tagger: two region updates in one clock");

  a_record_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) event_pop |-> !event_empty)
  else $error("pcp_gate_tagger: record taken from an empty queue");
`endif

endmodule
