module pcp_beat_classifier
  import pcp_pkg::*;
  import pcp_beat_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_rwave_valid,
    input  time_t              i_rwave_time,
    input  time_t              i_local_time,
    input  logic        [31:0] i_commit_guard,
    input  r_settings_t        i_r_active,
    input  logic               i_r_pending_valid,
    input  r_settings_t        i_r_pending,
    output logic               o_r_applied,
    output beat_event_t        o_event,
    output logic               o_event_valid
);

  typedef enum logic [3:0] {
    STATE_IDLE,
    STATE_SPAN,
    STATE_CLASSIFY,
    STATE_START,
    STATE_FINISH,
    STATE_SECOND,
    STATE_SEARCH,
    STATE_SEARCH_HIGH,
    STATE_SEARCH_CHECK
  } state_e;

  localparam int MISS_SPAN_W = COARSE_W + 1;
  localparam half_t MARK_PERIOD_LOW = TIME_MARK_PERIOD[HALF_W-1:0];
  localparam half_t MARK_PERIOD_HIGH = TIME_MARK_PERIOD[TIME_W-1:HALF_W];

  function automatic time_t coarse_span(logic [MISS_SPAN_W-1:0] value);
    return time_t'(value) << COARSE_SHIFT;
  endfunction

  state_e state_r, state_nxt;

  // r-wave waiting for the sequencer
  logic hold_valid_r, hold_valid_nxt;
  time_t hold_time_r, hold_time_nxt;

  // open beat
  logic beat_open_r, beat_open_nxt;
  logic [BEAT_NUM_W-1:0] beat_num_r, beat_num_nxt;
  time_t beat_time_r, beat_time_nxt;
  coarse_t beat_miss_limit_r, beat_miss_limit_nxt;
  time_t miss_event_r, miss_event_nxt;
  time_t miss_decide_r, miss_decide_nxt;
  logic last_valid_r, last_valid_nxt;
  time_t last_event_r, last_event_nxt;

  // r-wave in progress
  time_t work_time_r, work_time_nxt;
  half_t work_span_low_r, work_span_low_nxt;
  logic work_span_borrow_r, work_span_borrow_nxt;
  coarse_t work_gate_delay_r, work_gate_delay_nxt;
  coarse_t work_detect_latency_r, work_detect_latency_nxt;
  time_t work_span_r, work_span_nxt;
  time_t work_sum_r, work_sum_nxt;
  time_t work_base_r, work_base_nxt;
  time_t work_start_r, work_start_nxt;
  logic work_apply_r, work_apply_nxt;
  logic work_missed_r, work_missed_nxt;
  logic work_close_r, work_close_nxt;
  verdict_e work_verdict_r, work_verdict_nxt;
  coarse_t work_rr_r, work_rr_nxt;
  coarse_t work_miss_limit_r, work_miss_limit_nxt;
  logic [MISS_SPAN_W-1:0] work_decide_span_r, work_decide_span_nxt;
  logic [GATE_COUNT_W-1:0] work_gate_count_r, work_gate_count_nxt;
  logic [GATE_RECIP_W-1:0] work_recip_r, work_recip_nxt;

  // commit with no beat open
  logic pending_seen_r, pending_seen_nxt;
  logic applied_r, applied_nxt;
  logic commit_wait_r, commit_wait_nxt;
  time_t commit_time_r, commit_time_nxt;
  time_t request_time_r, request_time_nxt;
  time_t mark_r, mark_nxt;
  logic [1:0] mark_moved_r;
  logic mark_move;
  logic [HALF_W:0] mark_step_low_r;
  time_t mark_step_r;
  time_t local_prev_r;

  // search for the first mark past the guard, a half of each sum per clock
  half_t gap_low_r, gap_low_nxt;
  logic gap_borrow_r, gap_borrow_nxt;
  half_t gap_high_r, gap_high_nxt;
  half_t step_low_r, step_low_nxt;
  logic step_carry_r, step_carry_nxt;
  half_t step_high_r, step_high_nxt;

  // reciprocals
  logic [GATE_RECIP_W-1:0] recip_active_r, recip_active_nxt;
  logic [GATE_RECIP_W-1:0] recip_pending_r, recip_pending_nxt;
  logic recip_active_valid_r, recip_active_valid_nxt;
  logic recip_pending_valid_r, recip_pending_valid_nxt;
  logic divide_running_r, divide_running_nxt;
  logic divide_pending_r, divide_pending_nxt;
  logic divide_start;
  logic [RECIP_NUM_W-1:0] divide_num;
  coarse_t divide_den;
  logic divide_busy;
  logic divide_done;
  logic [RECIP_NUM_W-1:0] divide_quotient;
  coarse_t divide_remainder;
  logic divide_zero;
  logic [GATE_RECIP_W-1:0] divide_recip;

  // event output
  beat_event_t event_r, event_nxt;
  logic event_valid_r, event_valid_nxt;
  logic r_applied_r, r_applied_nxt;

  logic pending_live;
  logic pending_rise;
  logic recip_ready;
  r_settings_t next_settings;
  time_t rr_span;
  coarse_t rr_coarse;
  logic rr_in_band;
  logic rr_beyond_limit;
  time_t guard_gap;
  logic search_done;

  assign pending_live = i_r_pending_valid && !applied_r;
  assign pending_rise = i_r_pending_valid && !pending_seen_r;
  assign recip_ready = recip_active_valid_r && (!pending_live || recip_pending_valid_r);
  assign next_settings = pending_live ? i_r_pending : i_r_active;

  // rr of the closed beat
  assign rr_span = work_span_r;
  assign rr_coarse = (|rr_span[TIME_W-1:COARSE_SHIFT+COARSE_W]) ? '1 :
      rr_span[COARSE_SHIFT+COARSE_W-1:COARSE_SHIFT];
  assign rr_in_band = (rr_coarse >= i_r_active.rr_low) && (rr_coarse <= i_r_active.rr_high);
  assign rr_beyond_limit = !at_least(
      TREE_W'(coarse_span({1'b0, beat_miss_limit_r})), TREE_W'(rr_span)
  );

  // time-mark search
  assign guard_gap = {gap_high_r, gap_low_r};
  assign search_done = at_least(TREE_W'(guard_gap), TREE_W'(i_commit_guard));

  // next time mark
  // The sum takes two clocks, a half in each, so the mark moves at most every
  // third clock. Local time moves far less than a mark period in that time.
  assign mark_move = (mark_moved_r == '0) && earlier(mark_r, i_local_time);

  // reciprocal divider
  always_comb begin
    divide_start = 1'b0;
    divide_num = '0;
    divide_den = '0;
    divide_pending_nxt = divide_pending_r;
    divide_running_nxt = divide_running_r;
    if (divide_done) begin
      divide_running_nxt = 1'b0;
    end
    if (!divide_running_r && !divide_busy) begin
      if (!recip_active_valid_r) begin
        divide_start = 1'b1;
        divide_pending_nxt = 1'b0;
        divide_num = {i_r_active.gate_count, {GATE_RECIP_SHIFT{1'b0}}};
        divide_den = i_r_active.rr_nominal;
      end else if (pending_live && !recip_pending_valid_r) begin
        divide_start = 1'b1;
        divide_pending_nxt = 1'b1;
        divide_num = {i_r_pending.gate_count, {GATE_RECIP_SHIFT{1'b0}}};
        divide_den = i_r_pending.rr_nominal;
      end
    end
    if (divide_start) begin
      divide_running_nxt = 1'b1;
    end
  end

  pcp_divider #(
      .NUM_W(RECIP_NUM_W),
      .DEN_W(COARSE_W)
  ) u_divider (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (divide_start),
      .i_num      (divide_num),
      .i_den      (divide_den),
      .o_busy     (divide_busy),
      .o_done     (divide_done),
      .o_quotient (divide_quotient),
      .o_remainder(divide_remainder),
      .o_div_zero (divide_zero)
  );

  // a zero or illegal nominal rr saturates the reciprocal
  assign divide_recip = (divide_zero || (|divide_quotient[RECIP_NUM_W-1:GATE_RECIP_W])) ? '1 :
      divide_quotient[GATE_RECIP_W-1:0];

  always_comb begin
    state_nxt = state_r;
    hold_valid_nxt = hold_valid_r;
    hold_time_nxt = hold_time_r;
    beat_open_nxt = beat_open_r;
    beat_num_nxt = beat_num_r;
    beat_time_nxt = beat_time_r;
    beat_miss_limit_nxt = beat_miss_limit_r;
    miss_event_nxt = miss_event_r;
    miss_decide_nxt = miss_decide_r;
    last_valid_nxt = last_valid_r;
    last_event_nxt = last_event_r;
    work_time_nxt = work_time_r;
    work_span_low_nxt = work_span_low_r;
    work_span_borrow_nxt = work_span_borrow_r;
    work_gate_delay_nxt = work_gate_delay_r;
    work_detect_latency_nxt = work_detect_latency_r;
    work_span_nxt = work_span_r;
    work_sum_nxt = work_sum_r;
    work_base_nxt = work_base_r;
    work_start_nxt = work_start_r;
    work_apply_nxt = work_apply_r;
    work_missed_nxt = work_missed_r;
    work_close_nxt = work_close_r;
    work_verdict_nxt = work_verdict_r;
    work_rr_nxt = work_rr_r;
    work_miss_limit_nxt = work_miss_limit_r;
    work_decide_span_nxt = work_decide_span_r;
    work_gate_count_nxt = work_gate_count_r;
    work_recip_nxt = work_recip_r;
    pending_seen_nxt = i_r_pending_valid;
    applied_nxt = applied_r && i_r_pending_valid;
    commit_wait_nxt = commit_wait_r;
    commit_time_nxt = commit_time_r;
    request_time_nxt = request_time_r;
    mark_nxt = mark_move ? mark_step_r : mark_r;
    gap_low_nxt = gap_low_r;
    gap_borrow_nxt = gap_borrow_r;
    gap_high_nxt = gap_high_r;
    step_low_nxt = step_low_r;
    step_carry_nxt = step_carry_r;
    step_high_nxt = step_high_r;
    recip_active_nxt = recip_active_r;
    recip_pending_nxt = recip_pending_r;
    recip_active_valid_nxt = recip_active_valid_r;
    recip_pending_valid_nxt = recip_pending_valid_r && i_r_pending_valid;
    event_nxt = event_r;
    event_valid_nxt = 1'b0;
    r_applied_nxt = 1'b0;

    if (divide_done) begin
      if (divide_pending_r) begin
        recip_pending_nxt = divide_recip;
        recip_pending_valid_nxt = pending_live;
      end else begin
        recip_active_nxt = divide_recip;
        recip_active_valid_nxt = 1'b1;
      end
    end

    if (i_rwave_valid) begin
      hold_valid_nxt = 1'b1;
      hold_time_nxt  = i_rwave_time;
    end

    unique case (state_r)
      STATE_IDLE: begin
        if (hold_valid_r && recip_ready) begin
          // take the r-wave and the settings of the beat it starts
          if (!i_rwave_valid) begin
            hold_valid_nxt = 1'b0;
          end
          work_time_nxt = hold_time_r;
          {work_span_borrow_nxt, work_span_low_nxt} = {1'b0, hold_time_r[HALF_W-1:0]} -
              {1'b0, beat_time_r[HALF_W-1:0]};
          work_gate_delay_nxt = next_settings.gate_delay;
          work_detect_latency_nxt = next_settings.detect_latency;
          work_apply_nxt = pending_live;
          work_miss_limit_nxt = next_settings.missed_limit;
          work_gate_count_nxt = next_settings.gate_count;
          work_recip_nxt = pending_live ? recip_pending_r : recip_active_r;
          commit_wait_nxt = 1'b0;
          state_nxt = STATE_SPAN;
        end else if (beat_open_r && recip_ready && earlier_or_equal(
                miss_decide_r, i_local_time
            )) begin
          event_nxt = '0;
          event_nxt.kind = BEAT_EVENT_MISSED;
          event_nxt.r_time = beat_time_r;
          event_nxt.start = miss_event_r;
          event_nxt.close_valid = 1'b1;
          event_nxt.verdict = VERDICT_MISSED;
          event_nxt.closed_beat = beat_num_r;
          event_nxt.commit = pending_live;
          event_valid_nxt = 1'b1;
          r_applied_nxt = pending_live;
          beat_open_nxt = 1'b0;
          last_event_nxt = miss_event_r;
        end else if (commit_wait_r && recip_ready && earlier_or_equal(
                commit_time_r, i_local_time
            )) begin
          event_nxt = '0;
          event_nxt.kind = BEAT_EVENT_COMMIT;
          event_nxt.r_time = commit_time_r;
          event_nxt.start = commit_time_r;
          event_nxt.commit = 1'b1;
          event_valid_nxt = 1'b1;
          r_applied_nxt = 1'b1;
          commit_wait_nxt = 1'b0;
        end else if (pending_rise && !beat_open_r && !hold_valid_r && !i_rwave_valid) begin
          // start at the first mark at or after the local time of the request
          request_time_nxt = local_prev_r;
          commit_time_nxt = mark_r;
          state_nxt = STATE_SEARCH;
        end
      end

      STATE_SEARCH: begin
        {gap_borrow_nxt, gap_low_nxt} = {1'b0, commit_time_r[HALF_W-1:0]} -
            {1'b0, request_time_r[HALF_W-1:0]};
        {step_carry_nxt, step_low_nxt} = {1'b0, commit_time_r[HALF_W-1:0]} +
            {1'b0, MARK_PERIOD_LOW};
        state_nxt = STATE_SEARCH_HIGH;
      end

      STATE_SEARCH_HIGH: begin
        gap_high_nxt = commit_time_r[TIME_W-1:HALF_W] - request_time_r[TIME_W-1:HALF_W] -
            half_t'(gap_borrow_r);
        step_high_nxt = commit_time_r[TIME_W-1:HALF_W] + MARK_PERIOD_HIGH + half_t'(step_carry_r);
        state_nxt = STATE_SEARCH_CHECK;
      end

      STATE_SEARCH_CHECK: begin
        if (search_done) begin
          commit_wait_nxt = 1'b1;
          state_nxt = STATE_IDLE;
        end else begin
          commit_time_nxt = {step_high_r, step_low_r};
          state_nxt = STATE_SEARCH;
        end
      end

      STATE_SPAN: begin
        work_span_nxt = {
          work_time_r[TIME_W-1:HALF_W] - beat_time_r[TIME_W-1:HALF_W] - half_t'(work_span_borrow_r),
          work_span_low_r
        };
        work_sum_nxt = work_time_r + coarse_span({1'b0, work_gate_delay_r});
        work_decide_span_nxt = {1'b0, work_miss_limit_r} + {1'b0, work_detect_latency_r};
        state_nxt = STATE_CLASSIFY;
      end

      STATE_CLASSIFY: begin
        work_missed_nxt = beat_open_r && rr_beyond_limit;
        work_close_nxt = beat_open_r && !rr_beyond_limit;
        work_rr_nxt = rr_coarse;
        work_verdict_nxt = rr_in_band ? VERDICT_ACCEPTED : VERDICT_REJECTED;
        work_base_nxt = (beat_open_r && rr_beyond_limit) ? miss_event_r : last_event_r;
        state_nxt = STATE_START;
      end

      STATE_START: begin
        // a beat never starts before the previous record
        work_start_nxt = (last_valid_r && earlier(work_sum_r, work_base_r)) ? work_base_r :
            work_sum_r;
        state_nxt = STATE_FINISH;
      end

      STATE_FINISH: begin
        if (work_missed_r) begin
          event_nxt = '0;
          event_nxt.kind = BEAT_EVENT_MISSED;
          event_nxt.r_time = beat_time_r;
          event_nxt.start = miss_event_r;
          event_nxt.close_valid = 1'b1;
          event_nxt.verdict = VERDICT_MISSED;
          event_nxt.closed_beat = beat_num_r;
          event_nxt.commit = work_apply_r;
          event_valid_nxt = 1'b1;
          r_applied_nxt = work_apply_r;
          state_nxt = STATE_SECOND;
        end else begin
          event_nxt = '0;
          event_nxt.kind = BEAT_EVENT_RWAVE;
          event_nxt.r_time = work_time_r;
          event_nxt.start = work_start_r;
          event_nxt.beat = beat_num_r + 1'b1;
          event_nxt.close_valid = work_close_r;
          event_nxt.verdict = work_verdict_r;
          event_nxt.closed_beat = work_close_r ? beat_num_r : '0;
          event_nxt.rr = work_close_r ? work_rr_r : '0;
          event_nxt.commit = work_apply_r;
          event_nxt.gate_count = work_gate_count_r;
          event_nxt.gate_recip = work_recip_r;
          event_valid_nxt = 1'b1;
          r_applied_nxt = work_apply_r;
          state_nxt = STATE_IDLE;
        end
        beat_open_nxt = 1'b1;
        beat_num_nxt = beat_num_r + 1'b1;
        beat_time_nxt = work_time_r;
        beat_miss_limit_nxt = work_miss_limit_r;
        miss_event_nxt = work_start_r + coarse_span({1'b0, work_miss_limit_r});
        miss_decide_nxt = work_time_r + coarse_span(work_decide_span_r);
        last_valid_nxt = 1'b1;
        last_event_nxt = work_start_r;
      end

      STATE_SECOND: begin
        event_nxt = '0;
        event_nxt.kind = BEAT_EVENT_RWAVE;
        event_nxt.r_time = work_time_r;
        event_nxt.start = work_start_r;
        event_nxt.beat = beat_num_r;
        event_nxt.gate_count = work_gate_count_r;
        event_nxt.gate_recip = work_recip_r;
        event_valid_nxt = 1'b1;
        state_nxt = STATE_IDLE;
      end

      default: begin
        state_nxt = STATE_IDLE;
      end
    endcase

    if (r_applied_nxt) begin
      applied_nxt = 1'b1;
      recip_active_nxt = recip_pending_r;
      recip_pending_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= STATE_IDLE;
      hold_valid_r <= 1'b0;
      hold_time_r <= '0;
      beat_open_r <= 1'b0;
      beat_num_r <= '0;
      beat_time_r <= '0;
      beat_miss_limit_r <= '0;
      miss_event_r <= '0;
      miss_decide_r <= '0;
      last_valid_r <= 1'b0;
      last_event_r <= '0;
      work_time_r <= '0;
      work_span_low_r <= '0;
      work_span_borrow_r <= 1'b0;
      work_gate_delay_r <= '0;
      work_detect_latency_r <= '0;
      work_span_r <= '0;
      work_sum_r <= '0;
      work_base_r <= '0;
      work_start_r <= '0;
      work_apply_r <= 1'b0;
      work_missed_r <= 1'b0;
      work_close_r <= 1'b0;
      work_verdict_r <= VERDICT_ACCEPTED;
      work_rr_r <= '0;
      work_miss_limit_r <= '0;
      work_decide_span_r <= '0;
      work_gate_count_r <= '0;
      work_recip_r <= '0;
      pending_seen_r <= 1'b0;
      applied_r <= 1'b0;
      commit_wait_r <= 1'b0;
      commit_time_r <= '0;
      request_time_r <= '0;
      mark_r <= TIME_MARK_PERIOD;
      mark_moved_r <= '1;
      mark_step_low_r <= '0;
      mark_step_r <= '0;
      gap_low_r <= '0;
      gap_borrow_r <= 1'b0;
      gap_high_r <= '0;
      step_low_r <= '0;
      step_carry_r <= 1'b0;
      step_high_r <= '0;
      local_prev_r <= '0;
      recip_active_r <= '0;
      recip_pending_r <= '0;
      recip_active_valid_r <= 1'b0;
      recip_pending_valid_r <= 1'b0;
      divide_running_r <= 1'b0;
      divide_pending_r <= 1'b0;
      event_r <= '0;
      event_valid_r <= 1'b0;
      r_applied_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      hold_valid_r <= hold_valid_nxt;
      hold_time_r <= hold_time_nxt;
      beat_open_r <= beat_open_nxt;
      beat_num_r <= beat_num_nxt;
      beat_time_r <= beat_time_nxt;
      beat_miss_limit_r <= beat_miss_limit_nxt;
      miss_event_r <= miss_event_nxt;
      miss_decide_r <= miss_decide_nxt;
      last_valid_r <= last_valid_nxt;
      last_event_r <= last_event_nxt;
      work_time_r <= work_time_nxt;
      work_span_low_r <= work_span_low_nxt;
      work_span_borrow_r <= work_span_borrow_nxt;
      work_gate_delay_r <= work_gate_delay_nxt;
      work_detect_latency_r <= work_detect_latency_nxt;
      work_span_r <= work_span_nxt;
      work_sum_r <= work_sum_nxt;
      work_base_r <= work_base_nxt;
      work_start_r <= work_start_nxt;
      work_apply_r <= work_apply_nxt;
      work_missed_r <= work_missed_nxt;
      work_close_r <= work_close_nxt;
      work_verdict_r <= work_verdict_nxt;
      work_rr_r <= work_rr_nxt;
      work_miss_limit_r <= work_miss_limit_nxt;
      work_decide_span_r <= work_decide_span_nxt;
      work_gate_count_r <= work_gate_count_nxt;
      work_recip_r <= work_recip_nxt;
      pending_seen_r <= pending_seen_nxt;
      applied_r <= applied_nxt;
      commit_wait_r <= commit_wait_nxt;
      commit_time_r <= commit_time_nxt;
      request_time_r <= request_time_nxt;
      mark_r <= mark_nxt;
      mark_moved_r <= {mark_moved_r[0], mark_move};
      mark_step_low_r <= {1'b0, mark_r[HALF_W-1:0]} + {1'b0, MARK_PERIOD_LOW};
      mark_step_r <= {
        mark_r[TIME_W-1:HALF_W] + MARK_PERIOD_HIGH + half_t'(mark_step_low_r[HALF_W]),
        mark_step_low_r[HALF_W-1:0]
      };
      gap_low_r <= gap_low_nxt;
      gap_borrow_r <= gap_borrow_nxt;
      gap_high_r <= gap_high_nxt;
      step_low_r <= step_low_nxt;
      step_carry_r <= step_carry_nxt;
      step_high_r <= step_high_nxt;
      local_prev_r <= i_local_time;
      recip_active_r <= recip_active_nxt;
      recip_pending_r <= recip_pending_nxt;
      recip_active_valid_r <= recip_active_valid_nxt;
      recip_pending_valid_r <= recip_pending_valid_nxt;
      divide_running_r <= divide_running_nxt;
      divide_pending_r <= divide_pending_nxt;
      event_r <= event_nxt;
      event_valid_r <= event_valid_nxt;
      r_applied_r <= r_applied_nxt;
    end
  end

  assign o_event = event_r;
  assign o_event_valid = event_valid_r;
  assign o_r_applied = r_applied_r;

  // the remainder and the band and source settings are not needed here
  logic unused_bits;
  assign unused_bits = ^{divide_remainder, next_settings.beat_source,
                         next_settings.trigger_latency, next_settings.band_mode,
                         next_settings.rr_low, next_settings.rr_high,
                         next_settings.rr_nominal, next_settings.band_below,
                         next_settings.band_above, next_settings.refractory,
                         next_settings.detect_threshold, next_settings.detect_adapt,
                         next_settings.learn_threshold, next_settings.leadoff_level,
                         next_settings.leadoff_time, next_settings.leadoff_recover};

`ifndef SYNTHESIS

  a_rwave_not_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rwave_valid && hold_valid_r |-> state_r == STATE_IDLE && recip_ready)
  else $error("pcp_beat_classifier: r-wave arrived while the previous one waits");

  a_applied_with_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_r_applied |-> o_event_valid && o_event.commit)
  else $error("pcp_beat_classifier: commit applied without an event");
`endif

endmodule
