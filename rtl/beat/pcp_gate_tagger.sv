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
    input  item_t                                                i_items       [LANES],
    input  logic        [      LANES-1:0]                        i_valid,
    output logic                                                 o_ready,
    input  beat_event_t                                          i_event,
    input  logic                                                 i_event_valid,
    output logic        [  RECORD_CW-1:0]                        o_record_count,
    input  logic                                                 i_tm_pending,
    input  time_t                                                i_tm_commit_time,
    output item_t                                                o_items       [LANES],
    output logic        [      LANES-1:0]                        o_valid,
    input  logic                                                 i_ready,
    output logic        [BEAT_COUNTS-1:0][           31:0]       o_counts,
    output logic        [  MAX_GATES-1:0][GATE_COUNTS-1:0][31:0] o_gate_counts
);

  localparam int ITEM_W = $bits(item_t);
  localparam int PAIR_W = 2 * ITEM_W + 1;
  localparam int SPAN_SHIFT = $clog2(OFFSET_SPAN);
  localparam int SPAN_HIGH_W = TIME_W - SPAN_SHIFT;
  localparam int PAIR_DEPTH = 4;
  localparam int INSERT_DEPTH = 3;
  localparam int INSERT_CW = 2;
  localparam int STAGES = 6;
  localparam int HISTORY = EVENT_QUEUE_DEPTH + 1;
  // candidates newest first: the queue from its tail, the region of a record
  // in lane 0, then the history
  localparam int LANE_REGION = EVENT_QUEUE_DEPTH;
  localparam int FIRST_HISTORY = EVENT_QUEUE_DEPTH + 1;
  localparam int CANDIDATES = FIRST_HISTORY + HISTORY;

  typedef logic [31:0] count_t;
  typedef logic [SERIAL_W-1:0] serial_t;

  // regions by age, newest first
  typedef region_t [HISTORY-1:0] history_t;
  typedef region_t [CANDIDATES-1:0] candidates_t;

  // queued beat record with the serial of its region
  typedef struct packed {
    beat_event_t record;
    serial_t     serial;
    logic        late;
  } queue_entry_t;

  // input pairs
  logic pair_push;
  logic flagged_in;
  logic flagged_waits_r, flagged_waits_nxt;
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
  logic event_pop;
  logic event_empty;
  beat_event_t head;
  logic [RECORD_CW-1:0] event_count;
  logic event_drop;
  logic is_mark_commit;
  queue_entry_t queue_r[EVENT_QUEUE_DEPTH], queue_nxt[EVENT_QUEUE_DEPTH];
  queue_entry_t queue_view[EVENT_QUEUE_DEPTH];
  logic [RECORD_CW-1:0] queue_count_r, queue_count_nxt;
  serial_t serial_r;
  logic fresh_r;
  time_t fresh_start_r;
  logic fresh_late;
  logic [EVENT_QUEUE_DEPTH-1:0] held;
  logic [EVENT_QUEUE_DEPTH-1:0] tail;
  logic tail_held;
  region_t tail_region;
  logic head_held;
  logic head_marked_late;
  verdict_e head_close_verdict;

  // hold of the records behind a pending flagged mark
  logic pending_r;
  time_t commit_time_r;
  logic hold_valid_r, hold_valid_nxt;
  time_t hold_time_r, hold_time_nxt;
  time_t hold_bound_r, hold_bound_nxt;
  logic passed_valid_r, passed_valid_nxt;
  time_t passed_time_r, passed_time_nxt;
  logic mark_passes;
  logic commit_new;
  logic hold_capture;
  item_t commit_mark;

  // commits applied at a time mark, queued apart from the beat records
  logic commit_push;
  logic commit_full;
  logic commit_pop;
  logic commit_empty;
  time_t commit_start;
  logic [RECORD_CW-1:0] commit_count;
  logic [RECORD_CW-1:0] record_total;

  // order stage
  order_lane_t insert_r[INSERT_DEPTH], insert_nxt[INSERT_DEPTH];
  logic [INSERT_CW-1:0] insert_count_r, insert_count_nxt;
  order_lane_t build[INSERT_DEPTH];
  logic [INSERT_CW-1:0] build_count;
  logic coinc_seen_r, coinc_seen_nxt;
  time_t coinc_max_r, coinc_max_nxt;
  logic taken_seen_r, taken_seen_nxt;
  time_t taken_max_r, taken_max_nxt;
  logic located_seen_r, located_seen_nxt;
  time_t located_max_r, located_max_nxt;
  logic mark_seen_r, mark_seen_nxt;
  time_t mark_max_r, mark_max_nxt;
  time_t bound_max_r, bound_max_nxt;
  count_t drop_pending_r, drop_pending_nxt;
  item_t a_item;
  item_t b_item;
  time_t a_bound;
  time_t b_bound;
  logic a_avail;
  logic b_avail;
  logic head_late;
  logic commit_late;
  logic a_due;
  logic b_due;
  logic take_a;
  logic take_b;
  logic pop_record;
  logic pop_commit;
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
  gate_lane_t s4_r[LANES], s4_nxt[LANES];
  item_t s5_r[LANES], s5_nxt[LANES];
  logic [STAGES-1:1][LANES-1:0] valid_r;
  history_t history_r, history_nxt;
  logic [CANDIDATES-1:0] queue_present;
  candidates_t lane0_candidates;
  candidates_t lane1_candidates;
  logic [CANDIDATES-1:0] lane0_usable;
  logic [CANDIDATES-1:0] lane1_usable;
  region_t open_region[LANES];
  logic [LANES-1:0] open_valid;
  logic [LANES-1:0] counts_open;
  logic [2:0] owner_state[LANES];
  logic owner_valid_r, owner_valid_nxt;
  serial_t owner_serial_r, owner_serial_nxt;
  logic [LANES-1:0] owner_lost;
  logic region_update;
  logic region_shift;
  region_t region_opened;
  verdict_e region_verdict;

  // counters
  // Every counter takes its increments from registered events, one clock
  // after the step that causes them, so no sum waits for a decision.
  typedef logic [1:0] increment_t;
  count_t counts_r[BEAT_COUNTS];
  increment_t order_increments[BEAT_COUNTS];
  increment_t gate_increments[BEAT_COUNTS];
  increment_t increments_r[BEAT_COUNTS];
  logic event_drop_r;
  gate_event_t gate_events[LANES];
  gate_event_t gate_events_r[LANES];
  gate_flush_t gate_flush;
  gate_flush_t gate_flush_r;

  // the helpers below take whole structs and use a few fields of each
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic region_t close_region(region_t region, verdict_e verdict);
    region_t result;
    result = region;
    result.closed = 1'b1;
    result.verdict = verdict;
    return result;
  endfunction

  function automatic verdict_e close_verdict_of(beat_event_t record);
    if (record.kind == BEAT_EVENT_RWAVE) begin
      return record.close_valid ? record.verdict : VERDICT_REJECTED;
    end
    return record.verdict;
  endfunction

  function automatic region_t queue_region(queue_entry_t entry);
    region_t region;
    region = '0;
    region.has_start = 1'b1;
    region.is_beat = (entry.record.kind == BEAT_EVENT_RWAVE);
    region.start = entry.record.start;
    region.beat = entry.record.beat;
    region.recip = entry.record.gate_recip;
    region.gate_count = entry.record.gate_count;
    region.serial = entry.serial;
    return region;
  endfunction

  // region of an item and the low half of its distance from the region start
  // Starts never decrease with age, so the newest usable region that starts at
  // or before the key holds it.
  function automatic gate_lane_t locate(order_lane_t lane, candidates_t candidates,
                                        logic [CANDIDATES-1:0] usable);
    gate_lane_t result;
    logic [CANDIDATES-1:0] holds;
    logic [CANDIDATES-1:0] pick;
    logic [HALF_W:0] low[CANDIDATES];
    logic [HALF_W:0] low_pick;
    region_t region;
    result = '0;
    result.item = lane.item;
    for (int i = 0; i < CANDIDATES; i++) begin
      holds[i] = usable[i] &&
          (!candidates[i].has_start || earlier_or_equal(candidates[i].start, lane.item.stamp));
      low[i] = {1'b0, lane.item.stamp[HALF_W-1:0]} - {1'b0, candidates[i].start[HALF_W-1:0]};
    end

    // newest holding region
    for (int i = 0; i < CANDIDATES; i++) begin
      pick[i] = holds[i] && !(|(holds & ((CANDIDATES'(1) << i) - CANDIDATES'(1))));
    end
    region   = '0;
    low_pick = '0;
    for (int i = 0; i < CANDIDATES; i++) begin
      region   = region | ({$bits(region_t){pick[i]}} & candidates[i]);
      low_pick = low_pick | ({(HALF_W + 1) {pick[i]}} & low[i]);
    end

    {result.diff_borrow, result.diff_low} = low_pick;
    result.start_high = region.start[TIME_W-1:HALF_W];
    result.is_coinc = kind_is_coinc(lane.item.kind);
    result.in_beat = region.has_start && region.is_beat;
    result.closed = region.closed;
    result.accepted = (region.verdict == VERDICT_ACCEPTED);
    result.recip = region.recip;
    result.gate_count = region.gate_count;
    if (result.is_coinc) begin
      result.item.beat = result.in_beat ? region.beat : '0;
    end
    return result;
  endfunction

  // verdict of the newest region with a serial, and whether it is closed
  // A region dropped from the history can share a serial with a newer one.
  function automatic logic [2:0] serial_verdict(serial_t serial, candidates_t candidates,
                                                logic [CANDIDATES-1:0] usable);
    logic [CANDIDATES-1:0] match;
    logic [CANDIDATES-1:0] pick;
    logic closed;
    verdict_e verdict;
    for (int i = 0; i < CANDIDATES; i++) begin
      match[i] = usable[i] && candidates[i].has_start && (candidates[i].serial == serial);
    end
    closed  = 1'b0;
    verdict = VERDICT_ACCEPTED;
    for (int i = 0; i < CANDIDATES; i++) begin
      pick[i] = match[i] && !(|(match & ((CANDIDATES'(1) << i) - CANDIDATES'(1))));
      if (pick[i]) begin
        closed  = candidates[i].closed;
        verdict = candidates[i].verdict;
      end
    end
    return {closed, verdict};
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

  // The bound of a flagged mark lies OFFSET_SPAN before its time, because the
  // new-epoch coincidences after it can be keyed that much earlier. The
  // borrow of the decrement is a prefix tree, since a ripple chain in front of
  // the compares would take most of the clock.
  function automatic time_t placement_bound(item_t item);
    logic [SPAN_HIGH_W-1:0] high;
    logic [SPAN_HIGH_W-1:0] zeros;
    time_t bound;
    high  = item.stamp[TIME_W-1:SPAN_SHIFT];
    zeros = ~high;
    for (int distance = 1; distance < SPAN_HIGH_W; distance = distance * 2) begin
      for (int i = SPAN_HIGH_W - 1; i >= distance; i--) begin
        zeros[i] = zeros[i] && zeros[i-distance];
      end
    end
    bound = item.stamp;
    if ((item.kind == ITEM_TIME_MARK) && item.flag) begin
      bound[SPAN_SHIFT] = !high[0];
      for (int i = 1; i < SPAN_HIGH_W; i++) begin
        bound[SPAN_SHIFT+i] = high[i] ^ zeros[i-1];
      end
    end
    return bound;
  endfunction

  // markers and loss reports never make a record due
  function automatic logic record_due(beat_event_t record, item_t item, time_t bound);
    if (kind_is_coinc(item.kind)) begin
      return earlier_or_equal(record.start, bound);
    end
    return (item.kind == ITEM_TIME_MARK) && earlier(record.start, bound);
  endfunction

  // running maximum of the keys seen, over two new items at once
  function automatic time_t key_max(logic old_seen, time_t old_max, logic a_use, time_t a_key,
                                    logic b_use, time_t b_key);
    logic a_over_old;
    logic b_over_old;
    logic b_over_a;
    a_over_old = !old_seen || earlier(old_max, a_key);
    b_over_old = !old_seen || earlier(old_max, b_key);
    b_over_a   = earlier(a_key, b_key);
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
  assign unused_bits = ^{pair_count, commit_full};

  // input pairs
  // A flagged mark waits alone at the end of the input queue, so the next
  // flagged mark leaves the coincidence unit, and its commit ends, only after
  // the order stage has taken this one and the hold has its time.
  assign pair_push = i_valid[0] && o_ready;
  assign flagged_in = pair_push &&
      (((i_items[0].kind == ITEM_TIME_MARK) && i_items[0].flag) ||
       (i_valid[1] && (i_items[1].kind == ITEM_TIME_MARK) && i_items[1].flag));
  assign flagged_waits_nxt = flagged_in || (flagged_waits_r && !mark_passes);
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

  assign o_ready = !pair_full && !flagged_waits_r;
  assign pair_item0 = pair_data[ITEM_W-1:0];
  assign pair_item1 = pair_data[2*ITEM_W-1:ITEM_W];
  assign pair_valid1 = pair_data[2*ITEM_W];

  // beat record queues
  // The last entry is kept for a record that carries a commit, and the
  // classifier applies a commit only when the queues have room for it, so the
  // epoch marker of an applied commit always reaches the stream.
  // A commit applied at a time mark goes to a queue of its own, because the
  // missed close before it can be keyed after its mark and must not hold it back.
  assign record_total = event_count + commit_count;
  assign is_mark_commit = (i_event.kind == BEAT_EVENT_COMMIT);
  assign event_push = i_event_valid && !is_mark_commit &&
      ((record_total < RECORD_CW'(EVENT_QUEUE_DEPTH - 1)) ||
       (i_event.commit && (record_total < RECORD_CW'(EVENT_QUEUE_DEPTH))));
  assign commit_push = i_event_valid && is_mark_commit &&
      (record_total < RECORD_CW'(EVENT_QUEUE_DEPTH));
  assign event_drop = i_event_valid && !event_push && !commit_push;
  assign o_record_count = record_total;

  // Every entry of the record queue is visible to the locate stage, so the
  // queue shifts towards its head instead of keeping a read pointer.
  assign event_count = queue_count_r;
  assign event_empty = (queue_count_r == '0);
  assign head = queue_r[0].record;
  assign head_close_verdict = close_verdict_of(head);

  // records held for a pending flagged mark, a suffix of the queue
  always_comb begin
    for (int j = 0; j < EVENT_QUEUE_DEPTH; j++) begin
      held[j] = (RECORD_CW'(j) < queue_count_r) && hold_valid_r &&
          earlier(hold_bound_r, queue_r[j].record.start);
    end
  end
  assign head_held = held[0];

  // the newest record queued
  always_comb begin
    tail_region = '0;
    for (int j = 0; j < EVENT_QUEUE_DEPTH; j++) begin
      tail[j] = (RECORD_CW'(j + 1) == queue_count_r);
      tail_region = tail_region | ({$bits(region_t){tail[j]}} & queue_region(queue_r[j]));
    end
  end
  assign tail_held = |(tail & held);

  // late bit of the record that became visible in this clock, always the tail
  always_comb begin
    if (tail_held) begin
      fresh_late = located_seen_r && earlier_or_equal(fresh_start_r, located_max_r);
    end else begin
      fresh_late = (taken_seen_r && earlier_or_equal(fresh_start_r, taken_max_r)) ||
          (coinc_seen_r && earlier_or_equal(fresh_start_r, coinc_max_r)) ||
          (mark_seen_r && earlier(fresh_start_r, bound_max_r));
    end
  end

  always_comb begin
    queue_entry_t entered[EVENT_QUEUE_DEPTH];
    queue_view = queue_r;
    for (int j = 0; j < EVENT_QUEUE_DEPTH; j++) begin
      if (fresh_r && tail[j]) begin
        queue_view[j].late = queue_r[j].late || fresh_late;
      end
    end

    // the push goes in behind the tail, the pop then shifts every entry
    entered = queue_view;
    for (int j = 0; j < EVENT_QUEUE_DEPTH; j++) begin
      if (event_push && (RECORD_CW'(j) == queue_count_r)) begin
        entered[j].record = i_event;
        entered[j].serial = serial_r;
        entered[j].late   = 1'b0;
      end
    end
    queue_nxt = entered;
    if (event_pop) begin
      for (int j = 0; j < EVENT_QUEUE_DEPTH - 1; j++) begin
        queue_nxt[j] = entered[j+1];
      end
    end
    queue_count_nxt = queue_count_r + RECORD_CW'(event_push) - RECORD_CW'(event_pop);
  end
  assign head_marked_late = queue_view[0].late;

  pcp_fifo #(
      .WIDTH(TIME_W),
      .DEPTH(EVENT_QUEUE_DEPTH)
  ) u_commits (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (commit_push),
      .i_data (i_event.start),
      .o_full (commit_full),
      .i_pop  (commit_pop),
      .o_data (commit_start),
      .o_empty(commit_empty),
      .o_count(commit_count)
  );

  // order stage
  assign advance = i_ready || !valid_r[STAGES-1][0];
  assign a_item = lane_ptr_r ? pair_item1 : pair_item0;
  assign b_item = pair_item1;
  // lane b never takes a time mark, so its bound is its key
  assign a_bound = placement_bound(a_item);
  assign b_bound = b_item.stamp;
  assign a_avail = !pair_empty;
  assign b_avail = !pair_empty && !lane_ptr_r && pair_valid1;
  // a held head is neither late nor due
  assign head_late = !event_empty && !head_held &&
      ((coinc_seen_r && earlier_or_equal(head.start, coinc_max_r)) ||
       (mark_seen_r && earlier(head.start, bound_max_r)));
  assign commit_late = !commit_empty && mark_seen_r && earlier_or_equal(commit_start, mark_max_r);
  assign a_due = !event_empty && !head_held && record_due(head, a_item, a_bound);
  assign b_due = !event_empty && !head_held && record_due(head, b_item, b_bound);
  assign take_mark_commit = !commit_empty && (a_item.kind == ITEM_TIME_MARK) &&
      (commit_start == a_item.stamp);

  always_comb begin
    order_lane[0] = '0;
    order_lane[1] = '0;
    order_valid = '0;
    take_a = 1'b0;
    take_b = 1'b0;
    pop_record = 1'b0;
    pop_commit = 1'b0;
    build[0] = '0;
    build[1] = '0;
    build[2] = '0;
    build_count = '0;
    insert_nxt = insert_r;
    insert_count_nxt = insert_count_r;
    drop_pending_nxt = drop_pending_r + count_t'(event_drop_r);
    for (int c = 0; c < BEAT_COUNTS; c++) begin
      order_increments[c] = '0;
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
          build[0].item.flag = head_late || head_marked_late;
          build[0].update = 1'b1;
          build[0].next.has_start = 1'b1;
          build[0].next.is_beat = 1'b1;
          build[0].next.start = head.start;
          build[0].next.beat = head.beat;
          build[0].next.recip = head.gate_recip;
          build[0].next.gate_count = head.gate_count;
          build[0].next.serial = queue_r[0].serial;
          build[0].close_verdict = head.close_valid ? head.verdict : VERDICT_REJECTED;
          build_count = INSERT_CW'(1);
          if (head.close_valid) begin
            build[1].item.kind = ITEM_VERDICT;
            build[1].item.beat = head.closed_beat;
            build[1].item.code = {2'b00, head.verdict};
            build[1].item.value = {8'd0, head.rr};
            build_count = INSERT_CW'(2);
          end
          order_increments[BEAT_COUNT_BEATS] = 2'd1;
          order_increments[BEAT_COUNT_LATE_RWAVE] = increment_t'(head_late || head_marked_late);
          order_increments[BEAT_COUNT_ACCEPTED] =
              increment_t'(head.close_valid && (head.verdict == VERDICT_ACCEPTED));
          order_increments[BEAT_COUNT_REJECTED] =
              increment_t'(head.close_valid && (head.verdict != VERDICT_ACCEPTED));
        end
        BEAT_EVENT_MISSED: begin
          // a missed or lead-off close
          build[0].item.kind = ITEM_VERDICT;
          build[0].item.beat = head.closed_beat;
          build[0].item.code = {2'b00, head.verdict};
          build[0].update = 1'b1;
          build[0].next.has_start = 1'b1;
          build[0].next.start = head.start;
          build[0].next.serial = queue_r[0].serial;
          build[0].close_verdict = head.verdict;
          build_count = INSERT_CW'(1);
          order_increments[BEAT_COUNT_MISSED] = increment_t'(head.verdict != VERDICT_LEAD_OFF);
          order_increments[BEAT_COUNT_LEADOFF] = increment_t'(head.verdict == VERDICT_LEAD_OFF);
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
    end else if (commit_late) begin
      pop_commit = 1'b1;
      build[0] = epoch_lane(EPOCH_CLASS_RWAVE);
      insert_nxt = build;
      insert_count_nxt = INSERT_CW'(1);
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
          pop_commit = 1'b1;
          build[build_count] = epoch_lane(EPOCH_CLASS_RWAVE);
          build_count = build_count + 1'b1;
        end
        if (drop_pending_r != '0) begin
          build[build_count].item.kind = ITEM_LOSS;
          build[build_count].item.stamp = a_item.stamp;
          build[build_count].item.code = LOSS_RWAVE_QUEUE;
          build[build_count].item.value = drop_pending_r;
          build_count = build_count + 1'b1;
          drop_pending_nxt = count_t'(event_drop_r);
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
      pop_commit = 1'b0;
      insert_nxt = insert_r;
      insert_count_nxt = insert_count_r;
      drop_pending_nxt = drop_pending_r + count_t'(event_drop_r);
      for (int c = 0; c < BEAT_COUNTS; c++) begin
        order_increments[c] = '0;
      end
    end
    order_increments[BEAT_COUNT_RWAVE_DROPPED] = increment_t'(event_drop_r);
  end

  assign event_pop = pop_record;
  assign commit_pop = pop_commit;
  assign pair_pop  = take_b || (take_a && (lane_ptr_r || !pair_valid1));

  always_comb begin
    lane_ptr_nxt = lane_ptr_r;
    if (pair_pop) begin
      lane_ptr_nxt = 1'b0;
    end else if (take_a) begin
      lane_ptr_nxt = 1'b1;
    end
  end

  // keys and mark bounds seen so far decide whether a record is late
  // A commit at a mark is late only past a mark at or after its time, so the
  // mark times are kept apart from the bounds. Marks pass only in lane a.
  // Keys taken before a flagged mark stop counting for an insert at once when
  // the mark passes, but still set the late bit of a record queued after them.
  always_comb begin
    logic a_coinc;
    logic b_coinc;
    logic a_mark;
    logic [LANES-1:0] located;
    a_coinc = take_a && kind_is_coinc(a_item.kind);
    b_coinc = take_b && kind_is_coinc(b_item.kind);
    a_mark = take_a && (a_item.kind == ITEM_TIME_MARK);
    coinc_seen_nxt = (coinc_seen_r && !mark_passes) || a_coinc || b_coinc;
    mark_seen_nxt = mark_seen_r || a_mark;
    coinc_max_nxt =
        key_max(coinc_seen_r, coinc_max_r, a_coinc, a_item.stamp, b_coinc, b_item.stamp);
    // the largest key since reset follows the largest since the last flagged
    // mark a clock later, so it takes nothing from the order decision
    taken_seen_nxt = taken_seen_r || coinc_seen_r;
    taken_max_nxt = key_max(taken_seen_r, taken_max_r, coinc_seen_r, coinc_max_r, 1'b0, '0);
    mark_max_nxt = key_max(mark_seen_r, mark_max_r, a_mark, a_item.stamp, 1'b0, '0);
    bound_max_nxt = key_max(mark_seen_r, bound_max_r, a_mark, a_bound, 1'b0, '0);

    for (int lane = 0; lane < LANES; lane++) begin
      located[lane] = advance && s0_valid_r[lane] && kind_is_coinc(s0_r[lane].item.kind);
    end
    located_seen_nxt = located_seen_r || (|located);
    located_max_nxt = key_max(located_seen_r, located_max_r, located[0], s0_r[0].item.stamp,
                              located[1], s0_r[1].item.stamp);
  end

  // hold for a pending flagged mark
  // A commit time that is still pending when its mark, or a later flagged
  // mark, has passed does not arm the hold again. A hold for the next commit
  // time is taken a clock after a flagged mark passes, when the mark's epoch
  // marker is inserted and no record can be placed.
  assign mark_passes = take_a && (a_item.kind == ITEM_TIME_MARK) && a_item.flag;
  assign commit_new = pending_r && (!passed_valid_r || earlier(passed_time_r, commit_time_r));
  assign hold_capture = commit_new && !hold_valid_r;

  always_comb begin
    commit_mark = '0;
    commit_mark.kind = ITEM_TIME_MARK;
    commit_mark.flag = 1'b1;
    commit_mark.stamp = commit_time_r;
  end

  always_comb begin
    hold_valid_nxt = (hold_capture || hold_valid_r) && !mark_passes;
    hold_time_nxt = hold_time_r;
    hold_bound_nxt = hold_bound_r;
    if (hold_capture) begin
      hold_time_nxt  = commit_time_r;
      hold_bound_nxt = placement_bound(commit_mark);
    end
    passed_valid_nxt = passed_valid_r || mark_passes;
    passed_time_nxt  = mark_passes ? a_item.stamp : passed_time_r;
  end

  // region of each lane
  // A region is closed once a newer record is visible, in the queue or placed.
  // Queued records are candidates only while held, because a coincidence that
  // passes the order stage has already placed every other record it reaches.
  always_comb begin
    lane0_candidates = '0;
    lane0_usable = '0;
    queue_present = '0;
    for (int j = 0; j < EVENT_QUEUE_DEPTH; j++) begin
      lane0_candidates[LANE_REGION-1-j] = queue_region(queue_r[j]);
      lane0_usable[LANE_REGION-1-j] = held[j];
      queue_present[LANE_REGION-1-j] = (RECORD_CW'(j) < queue_count_r);
    end
    for (int j = 0; j < EVENT_QUEUE_DEPTH - 1; j++) begin
      if (RECORD_CW'(j + 1) < queue_count_r) begin
        lane0_candidates[LANE_REGION-1-j] =
            close_region(queue_region(queue_r[j]), close_verdict_of(queue_r[j+1].record));
      end
    end
    for (int i = 0; i < HISTORY; i++) begin
      lane0_candidates[FIRST_HISTORY+i] = history_r[i];
      lane0_usable[FIRST_HISTORY+i] = 1'b1;
    end
    if (!event_empty) begin
      lane0_candidates[FIRST_HISTORY] = close_region(history_r[0], head_close_verdict);
    end

    lane1_candidates = lane0_candidates;
    lane1_usable = lane0_usable;
    lane1_candidates[LANE_REGION] = event_empty ? s0_r[0].next :
        close_region(s0_r[0].next, head_close_verdict);
    lane1_usable[LANE_REGION] = s0_r[0].update;
    if (s0_r[0].update) begin
      lane1_candidates[FIRST_HISTORY] = close_region(history_r[0], s0_r[0].close_verdict);
    end
  end

  // owner of the open counts
  // Only the newest visible region is open. A coincidence that counts open in
  // another region first flushes the owner's counts with the verdict of the
  // record behind it, and a record flushes them only when it closes the owner.
  always_comb begin
    logic valid;
    serial_t serial;
    s0_nxt = order_lane;
    s1_nxt[0] = locate(s0_r[0], lane0_candidates, lane0_usable);
    s1_nxt[1] = locate(s0_r[1], lane1_candidates, lane1_usable);

    // The open region is the newest usable one, so whether a lane counts open
    // needs one compare with its start rather than the pick.
    open_region[0] = tail_held ? tail_region : history_r[0];
    open_valid[0] = tail_held || event_empty;
    open_region[1] = open_region[0];
    open_valid[1] = open_valid[0];
    if (s0_r[0].update && !tail_held) begin
      open_region[1] = s0_r[0].next;
    end
    owner_state[0] = serial_verdict(owner_serial_r, lane0_candidates, lane0_usable | queue_present);
    owner_state[1] = serial_verdict(owner_serial_r, lane1_candidates, lane1_usable | queue_present);
    for (int lane = 0; lane < LANES; lane++) begin
      counts_open[lane] = s0_valid_r[lane] && kind_is_coinc(s0_r[lane].item.kind) &&
          open_valid[lane] && open_region[lane].has_start && open_region[lane].is_beat &&
          earlier_or_equal(open_region[lane].start, s0_r[lane].item.stamp);
    end

    valid = owner_valid_r;
    serial = owner_serial_r;
    owner_lost = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      s1_nxt[lane].flush = 1'b0;
      s1_nxt[lane].flush_accepted = 1'b0;
      if (s0_valid_r[lane] && s0_r[lane].update) begin
        if (valid && history_r[0].has_start && (history_r[0].serial == serial)) begin
          s1_nxt[lane].flush = 1'b1;
          s1_nxt[lane].flush_accepted = (s0_r[lane].close_verdict == VERDICT_ACCEPTED);
          valid = 1'b0;
        end
      end else if (counts_open[lane]) begin
        if (valid && (serial != open_region[lane].serial)) begin
          s1_nxt[lane].flush = 1'b1;
          s1_nxt[lane].flush_accepted =
              (verdict_e'(owner_state[lane][1:0]) == VERDICT_ACCEPTED);
          owner_lost[lane] = !owner_state[lane][2] || (serial != owner_serial_r);
        end
        valid  = 1'b1;
        serial = open_region[lane].serial;
      end
    end
    owner_valid_nxt  = valid;
    owner_serial_nxt = serial;

    region_update  = 1'b0;
    region_opened  = s0_r[0].next;
    region_verdict = s0_r[0].close_verdict;
    if (s0_valid_r[1] && s0_r[1].update) begin
      region_update  = 1'b1;
      region_opened  = s0_r[1].next;
      region_verdict = s0_r[1].close_verdict;
    end else if (s0_valid_r[0] && s0_r[0].update) begin
      region_update = 1'b1;
    end

    // A region that starts where the new one starts holds no key, so it is
    // replaced rather than kept, and beats opened at one time take one entry.
    region_shift = region_update &&
        (!history_r[0].has_start || (history_r[0].start != region_opened.start));
    history_nxt = history_r;
    if (region_update) begin
      history_nxt[0] = region_opened;
    end
    if (region_shift) begin
      history_nxt[1] = close_region(history_r[0], region_verdict);
      for (int i = 2; i < HISTORY; i++) begin
        history_nxt[i] = history_r[i-1];
      end
    end
  end

  // distance in coarse units, product rows, gate
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      half_t diff_high;
      logic [GATE_RECIP_SHIFT-1:0] low_inverse;
      logic carry;
      diff_high = s1_r[lane].item.stamp[TIME_W-1:HALF_W] - s1_r[lane].start_high -
          half_t'(s1_r[lane].diff_borrow);
      s2_nxt[lane] = s1_r[lane];
      s2_nxt[lane].saturated = |diff_high[HALF_W-1:GATE_RECIP_SHIFT-HALF_W];
      s2_nxt[lane].distance = {
        diff_high[GATE_RECIP_SHIFT-HALF_W-1:0], s1_r[lane].diff_low[HALF_W-1:COARSE_SHIFT]
      };

      s3_nxt[lane] = s2_r[lane];
      {s3_nxt[lane].product_carry, s3_nxt[lane].product_sum} =
          product_rows(s2_r[lane].distance, s2_r[lane].recip);

      // the low part of the product only carries into the gate: x + y
      // overflows when x > ~y
      low_inverse = ~s3_r[lane].product_carry[GATE_RECIP_SHIFT-1:0];
      carry =
          !at_least(TREE_W'(low_inverse), TREE_W'(s3_r[lane].product_sum[GATE_RECIP_SHIFT-1:0]));
      s4_nxt[lane] = s3_r[lane];
      s4_nxt[lane].gate_full = s3_r[lane].product_sum[PRODUCT_W-1:GATE_RECIP_SHIFT] +
          s3_r[lane].product_carry[PRODUCT_W-1:GATE_RECIP_SHIFT] + GATE_FULL_W'(carry);
    end
  end

  // gate code and counter events
  always_comb begin
    for (int c = 0; c < BEAT_COUNTS; c++) begin
      gate_increments[c] = '0;
    end
    gate_flush = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      logic normal;
      logic delayed;
      logic counted;
      logic [GATE_W-1:0] gate;
      logic [pcp_pkg::MAX_GATES-1:0] gate_hit;
      s5_nxt[lane] = s4_r[lane].item;
      delayed = (s4_r[lane].item.kind == ITEM_DELAYED);
      normal = s4_r[lane].in_beat && !s4_r[lane].saturated &&
          (s4_r[lane].gate_full < GATE_FULL_W'(s4_r[lane].gate_count)) &&
          (s4_r[lane].gate_full < GATE_FULL_W'(MAX_GATES));
      gate = !s4_r[lane].in_beat ? GATE_NONE : normal ? s4_r[lane].gate_full[GATE_W-1:0] :
          GATE_OVERTIME;
      if (s4_r[lane].is_coinc) begin
        s5_nxt[lane].gate = gate;
      end
      counted  = advance && valid_r[4][lane] && s4_r[lane].is_coinc;
      gate_hit = '0;
      if (normal) begin
        gate_hit[gate[$clog2(pcp_pkg::MAX_GATES)-1:0]] = 1'b1;
      end

      gate_events[lane].open_hit = (counted && !s4_r[lane].closed) ? gate_hit : '0;
      gate_events[lane].closed_hit = (counted && s4_r[lane].closed) ? gate_hit : '0;
      gate_events[lane].delayed = delayed;
      gate_events[lane].accepted = s4_r[lane].accepted;
      if (advance && valid_r[4][lane] && s4_r[lane].flush) begin
        gate_flush.lane[lane] = 1'b1;
        gate_flush.verdict = s4_r[lane].flush_accepted ? 2'b01 : 2'b10;
      end

      // overtime and no-beat coincidences
      if (counted && !s4_r[lane].in_beat) begin
        if (delayed) begin
          gate_increments[BEAT_COUNT_NOBEAT_DELAYEDS] += 2'd1;
        end else begin
          gate_increments[BEAT_COUNT_NOBEAT_PROMPTS] += 2'd1;
        end
      end else if (counted && !normal) begin
        if (delayed) begin
          gate_increments[BEAT_COUNT_OVERTIME_DELAYEDS] += 2'd1;
        end else begin
          gate_increments[BEAT_COUNT_OVERTIME_PROMPTS] += 2'd1;
        end
      end
    end
  end

  pcp_gate_counts #(
      .MAX_GATES(MAX_GATES)
  ) u_gate_counts (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_events(gate_events_r),
      .i_flush (gate_flush_r),
      .o_counts(o_gate_counts)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_ptr_r <= 1'b0;
      insert_count_r <= '0;
      for (int i = 0; i < INSERT_DEPTH; i++) begin
        insert_r[i] <= '0;
      end
      coinc_seen_r <= 1'b0;
      coinc_max_r <= '0;
      taken_seen_r <= 1'b0;
      taken_max_r <= '0;
      located_seen_r <= 1'b0;
      located_max_r <= '0;
      queue_count_r <= '0;
      serial_r <= '0;
      fresh_r <= 1'b0;
      fresh_start_r <= '0;
      pending_r <= 1'b0;
      commit_time_r <= '0;
      hold_valid_r <= 1'b0;
      flagged_waits_r <= 1'b0;
      hold_time_r <= '0;
      hold_bound_r <= '0;
      passed_valid_r <= 1'b0;
      passed_time_r <= '0;
      owner_valid_r <= 1'b0;
      owner_serial_r <= '0;
      mark_seen_r <= 1'b0;
      mark_max_r <= '0;
      bound_max_r <= '0;
      drop_pending_r <= '0;
      event_drop_r <= 1'b0;
      s0_valid_r <= '0;
      valid_r <= '0;
      history_r <= '0;
      for (int lane = 0; lane < LANES; lane++) begin
        s0_r[lane] <= '0;
        s1_r[lane] <= '0;
        s2_r[lane] <= '0;
        s3_r[lane] <= '0;
        s4_r[lane] <= '0;
        s5_r[lane] <= '0;
        gate_events_r[lane] <= '0;
      end
      gate_flush_r <= '0;
      for (int c = 0; c < BEAT_COUNTS; c++) begin
        counts_r[c] <= '0;
        increments_r[c] <= '0;
      end
    end else begin
      lane_ptr_r <= lane_ptr_nxt;
      insert_r <= insert_nxt;
      insert_count_r <= insert_count_nxt;
      coinc_seen_r <= coinc_seen_nxt;
      coinc_max_r <= coinc_max_nxt;
      taken_seen_r <= taken_seen_nxt;
      taken_max_r <= taken_max_nxt;
      located_seen_r <= located_seen_nxt;
      located_max_r <= located_max_nxt;
      queue_count_r <= queue_count_nxt;
      serial_r <= serial_r + serial_t'(event_push);
      fresh_r <= event_push;
      if (event_push) begin
        fresh_start_r <= i_event.start;
      end
      pending_r <= i_tm_pending;
      commit_time_r <= i_tm_commit_time;
      hold_valid_r <= hold_valid_nxt;
      flagged_waits_r <= flagged_waits_nxt;
      hold_time_r <= hold_time_nxt;
      hold_bound_r <= hold_bound_nxt;
      passed_valid_r <= passed_valid_nxt;
      passed_time_r <= passed_time_nxt;
      mark_seen_r <= mark_seen_nxt;
      mark_max_r <= mark_max_nxt;
      bound_max_r <= bound_max_nxt;
      drop_pending_r <= drop_pending_nxt;
      event_drop_r <= event_drop;
      gate_events_r <= gate_events;
      gate_flush_r <= gate_flush;
      for (int c = 0; c < BEAT_COUNTS; c++) begin
        increments_r[c] <= order_increments[c] + gate_increments[c];
        counts_r[c] <= counts_r[c] + count_t'(increments_r[c]);
      end
      if (advance) begin
        s0_r <= s0_nxt;
        s0_valid_r <= order_valid;
        s1_r <= s1_nxt;
        s2_r <= s2_nxt;
        s3_r <= s3_nxt;
        s4_r <= s4_nxt;
        s5_r <= s5_nxt;
        valid_r <= {valid_r[STAGES-2:1], s0_valid_r};
        history_r <= history_nxt;
        owner_valid_r <= owner_valid_nxt;
        owner_serial_r <= owner_serial_nxt;
      end
    end
  end

  // queued records need no reset, since only entries below the count are read
  always_ff @(posedge i_clk) begin
    queue_r <= queue_nxt;
  end

  assign o_items = s5_r;
  assign o_valid = valid_r[STAGES-1];

  always_comb begin
    for (int c = 0; c < BEAT_COUNTS; c++) begin
      o_counts[c] = counts_r[c];
    end
  end

`ifndef SYNTHESIS
  a_lane1_with_lane0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid[1] |-> o_valid[0])
  else $error("pcp_gate_tagger: lane 1 without lane 0");

  item_t held_lane0;
  item_t held_lane1;
  assign held_lane0 = s5_r[0];
  assign held_lane1 = s5_r[1];

  a_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_valid[0] && !i_ready |=> $stable(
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

  a_commit_record_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_event_valid && i_event.commit |->
                   event_push || commit_push)
  else $error("pcp_gate_tagger: record with a commit dropped");

  a_record_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   record_total <= RECORD_CW'(EVENT_QUEUE_DEPTH))
  else $error("pcp_gate_tagger: more records queued than the queue holds");

  a_close_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_event_valid && (i_event.kind == BEAT_EVENT_MISSED) |->
                   (i_event.verdict == VERDICT_MISSED) || (i_event.verdict == VERDICT_LEAD_OFF))
  else $error("pcp_gate_tagger: close record without a missed or lead-off verdict");

  a_record_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) event_pop |-> !event_empty)
  else $error("pcp_gate_tagger: record taken from an empty queue");

  // Every coincidence keyed at or after the first beat start must find its
  // region among those kept.
  function automatic logic region_kept(time_t key, candidates_t candidates,
                                       logic [CANDIDATES-1:0] usable);
    for (int i = 0; i < CANDIDATES; i++) begin
      if (usable[i] &&
          (!candidates[i].has_start || earlier_or_equal(candidates[i].start, key))) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  logic region_dropped_r;
  logic first_seen_r;
  time_t first_start_r;
  logic [LANES-1:0] region_lost;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      region_dropped_r <= 1'b0;
      first_seen_r <= 1'b0;
      first_start_r <= '0;
    end else if (advance) begin
      if (region_shift && history_r[HISTORY-1].has_start) begin
        region_dropped_r <= 1'b1;
      end
      if (region_update && !first_seen_r) begin
        first_seen_r  <= 1'b1;
        first_start_r <= region_opened.start;
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      region_lost[lane] = s0_valid_r[lane] && kind_is_coinc(s0_r[lane].item.kind) &&
          region_dropped_r && earlier_or_equal(first_start_r, s0_r[lane].item.stamp);
    end
    region_lost[0] = region_lost[0] &&
        !region_kept(s0_r[0].item.stamp, lane0_candidates, lane0_usable);
    region_lost[1] = region_lost[1] &&
        !region_kept(s0_r[1].item.stamp, lane1_candidates, lane1_usable);
  end

  a_region_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) advance |-> region_lost == '0)
  else $error("pcp_gate_tagger: coincidence keyed in a region no longer kept");

  a_mark_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   a_avail && (a_item.kind == ITEM_TIME_MARK) |->
                   a_bound == (a_item.flag ? a_item.stamp - time_t'(OFFSET_SPAN) : a_item.stamp))
  else $error("pcp_gate_tagger: wrong bound of a time mark");

  a_commit_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_pop |-> !commit_empty)
  else $error("pcp_gate_tagger: commit taken from an empty queue");

  a_held_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) event_pop |-> !head_held)
  else $error("pcp_gate_tagger: record taken while held for a flagged mark");

  a_hold_mark :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   mark_passes |-> hold_valid_r && a_item.stamp == hold_time_r)
  else $error("pcp_gate_tagger: flagged mark at another time than the pending commit");

  a_hold_one_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   hold_valid_r && !mark_passes |=> hold_valid_r && $stable(hold_time_r))
  else $error("pcp_gate_tagger: hold taken over before its mark passed");

  a_owner_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) advance |-> owner_lost == '0)
  else $error("pcp_gate_tagger: open counts flushed for a region with no newer record");

  // the shortcut for the open count agrees with the located region
  logic [LANES-1:0] open_located;
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      open_located[lane] = s0_valid_r[lane] && s1_nxt[lane].is_coinc && s1_nxt[lane].in_beat &&
          !s1_nxt[lane].closed;
    end
  end

  a_open_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) advance |-> counts_open == open_located)
  else $error("pcp_gate_tagger: open count without the open region located");

  a_one_flush_per_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   advance |-> !(s1_nxt[0].flush && s1_nxt[1].flush))
  else $error("pcp_gate_tagger: two flushes in one clock");
`endif

endmodule
