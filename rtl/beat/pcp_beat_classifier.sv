module pcp_beat_classifier
  import pcp_pkg::*;
  import pcp_beat_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_trigger_valid,
    input  time_t                       i_trigger_time,
    input  logic                        i_ecg_rwave_valid,
    input  time_t                       i_ecg_rwave_time,
    input  logic                        i_leadoff_valid,
    input  time_t                       i_leadoff_time,
    input  time_t                       i_local_time,
    input  logic        [         31:0] i_commit_guard,
    input  r_settings_t                 i_r_active,
    input  logic                        i_r_pending_valid,
    input  r_settings_t                 i_r_pending,
    input  logic        [RECORD_CW-1:0] i_record_count,
    output logic                        o_r_applied,
    output beat_event_t                 o_event,
    output logic                        o_event_valid,
    output logic        [         31:0] o_refractory_count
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
    STATE_SEARCH_CHECK,
    STATE_LEADOFF_SUM,
    STATE_LEADOFF_CLOSE
  } state_e;

  localparam int MISS_SPAN_W = COARSE_W + 1;
  localparam int SUM_MID_W = (TIME_W - COARSE_SHIFT) / 2;
  localparam int SUM_TOP_W = TIME_W - COARSE_SHIFT - SUM_MID_W;

  function automatic time_t coarse_span(logic [MISS_SPAN_W-1:0] value);
    return time_t'(value) << COARSE_SHIFT;
  endfunction

  state_e state_r, state_nxt;

  // r-waves past the refractory rules, and lead-offs
  logic  take;
  time_t arrive_time;
  logic  arrive_source;
  logic  arrive_pending;
  logic  arrive_leadoff;
  time_t arrive_leadoff_time;

  // r-wave and lead-off waiting for the sequencer
  logic hold_valid_r, hold_valid_nxt;
  time_t hold_time_r;
  logic  hold_source_r;
  logic  hold_pending_r;
  logic leadoff_hold_r, leadoff_hold_nxt;
  time_t leadoff_time_r;
  logic  rwave_after_leadoff_r;
  logic  leadoff_first;

  // open beat
  logic beat_open_r, beat_open_nxt;
  logic [BEAT_NUM_W-1:0] beat_num_r, beat_num_nxt;
  time_t beat_time_r, beat_time_nxt;
  logic beat_source_r, beat_source_nxt;
  time_t beat_start_r, beat_start_nxt;
  coarse_t beat_gate_delay_r, beat_gate_delay_nxt;
  coarse_t beat_miss_limit_r, beat_miss_limit_nxt;
  time_t miss_event_r, miss_event_nxt;
  time_t miss_decide_r, miss_decide_nxt;
  logic last_valid_r, last_valid_nxt;
  time_t last_event_r, last_event_nxt;

  // r-wave or lead-off in progress
  time_t work_time_r, work_time_nxt;
  logic work_source_r, work_source_nxt;
  half_t work_span_low_r, work_span_low_nxt;
  logic work_span_borrow_r, work_span_borrow_nxt;
  coarse_t work_gate_delay_r, work_gate_delay_nxt;
  coarse_t work_detect_latency_r, work_detect_latency_nxt;
  time_t work_span_r, work_span_nxt;
  time_t work_sum_r;
  time_t leadoff_sum_r;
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
  coarse_t work_low_r, work_low_nxt;
  coarse_t work_high_r, work_high_nxt;

  // commit with no beat open
  logic pending_seen_r;
  logic applied_r, applied_nxt;
  logic commit_wait_r, commit_wait_nxt;
  logic search_next_r, search_next_nxt;
  time_t commit_time_r, commit_time_nxt;
  time_t request_time_r, request_time_nxt;
  time_t local_prev_r;
  time_t mark;
  time_t next_commit_time;
  logic search_done;

  // rr history, band limits and the reciprocal for the next beat
  logic push;
  logic [HIST_CW-1:0] history_count;
  coarse_t median;
  logic median_valid;
  logic history_full_enough;
  coarse_t band_low;
  coarse_t band_high;
  logic band_ready;
  logic [GATE_RECIP_W-1:0] recip;
  logic recip_ready;
  logic active_adaptive;
  logic next_adaptive;
  coarse_t expected;
  logic expected_valid;

  // event output
  beat_event_t event_r, event_nxt;
  logic event_valid_r, event_valid_nxt;
  logic r_applied_r, r_applied_nxt;

  logic pending_live;
  logic use_pending;
  logic room;
  logic settled;
  logic prepared;
  r_settings_t next_settings;
  time_t rr_span;
  coarse_t rr_coarse;
  logic rr_in_band;
  logic rr_beyond_limit;

  pcp_beat_arrival u_arrival (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_trigger_valid   (i_trigger_valid),
      .i_trigger_time    (i_trigger_time),
      .i_ecg_rwave_valid (i_ecg_rwave_valid),
      .i_ecg_rwave_time  (i_ecg_rwave_time),
      .i_leadoff_valid   (i_leadoff_valid),
      .i_leadoff_time    (i_leadoff_time),
      .i_beat_source     (i_r_active.beat_source),
      .i_refractory      (i_r_active.refractory),
      .i_pending         (pending_live),
      .o_rwave_valid     (take),
      .o_rwave_time      (arrive_time),
      .o_rwave_source    (arrive_source),
      .o_rwave_pending   (arrive_pending),
      .o_leadoff_valid   (arrive_leadoff),
      .o_leadoff_time    (arrive_leadoff_time),
      .o_refractory_count(o_refractory_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_time_r <= '0;
      hold_source_r <= 1'b0;
      hold_pending_r <= 1'b0;
      leadoff_time_r <= '0;
      rwave_after_leadoff_r <= 1'b0;
    end else begin
      if (take) begin
        hold_time_r <= arrive_time;
        hold_source_r <= arrive_source;
        hold_pending_r <= arrive_pending;
      end
      // an r-wave taken behind a held lead-off waits for it
      if (take) begin
        rwave_after_leadoff_r <= leadoff_hold_r && leadoff_hold_nxt;
      end else if (!leadoff_hold_nxt) begin
        rwave_after_leadoff_r <= 1'b0;
      end
      if (arrive_leadoff) begin
        leadoff_time_r <= arrive_leadoff_time;
      end
    end
  end

  // the rr history and what the next r-wave needs from it
  pcp_beat_history u_history (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_push        (push),
      .i_rr          (work_rr_r),
      .o_count       (history_count),
      .o_median      (median),
      .o_median_valid(median_valid)
  );

  assign history_full_enough = (history_count >= HIST_CW'(RR_ADAPT_MIN));
  assign pending_live = i_r_pending_valid && !applied_r;
  assign room = ({1'b0, i_record_count} + (RECORD_CW + 1)'(event_valid_r)) <
      (RECORD_CW + 1)'(EVENT_QUEUE_DEPTH);
  // a commit requested after the held r-wave arrived waits for the next boundary
  assign use_pending = i_r_pending_valid && room && !(hold_valid_r && !hold_pending_r);
  assign next_settings = use_pending ? i_r_pending : i_r_active;
  assign active_adaptive = i_r_active.band_mode && history_full_enough;
  assign next_adaptive = next_settings.band_mode && history_full_enough;
  assign expected = next_adaptive ? median : next_settings.rr_nominal;
  assign expected_valid = !next_adaptive || median_valid;

  pcp_beat_band u_band (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_median        (median),
      .i_median_valid  (median_valid),
      .i_below         (i_r_active.band_below),
      .i_above         (i_r_active.band_above),
      .i_gate_count    (next_settings.gate_count),
      .i_expected      (expected),
      .i_expected_valid(expected_valid),
      .o_band_low      (band_low),
      .o_band_high     (band_high),
      .o_band_ready    (band_ready),
      .o_recip         (recip),
      .o_recip_ready   (recip_ready)
  );

  // the clock after a commit applies, the banks are still being copied
  assign settled = !(applied_r && i_r_pending_valid);
  assign prepared = recip_ready && (!active_adaptive || band_ready) && settled;

  // rr of the closed beat
  assign rr_span = work_span_r;
  assign rr_coarse = (|rr_span[TIME_W-1:COARSE_SHIFT+COARSE_W]) ? '1 :
      rr_span[COARSE_SHIFT+COARSE_W-1:COARSE_SHIFT];
  assign rr_in_band = (rr_coarse >= work_low_r) && (rr_coarse <= work_high_r);
  assign rr_beyond_limit = !at_least(
      TREE_W'(coarse_span({1'b0, beat_miss_limit_r})), TREE_W'(rr_span)
  );

  // next time mark and the guard test of a commit with no beat open
  pcp_beat_mark_search u_mark_search (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_local_time      (i_local_time),
      .i_commit_time     (commit_time_r),
      .i_request_time    (request_time_r),
      .i_commit_guard    (i_commit_guard),
      .o_mark            (mark),
      .o_next_commit_time(next_commit_time),
      .o_guard_met       (search_done)
  );

  assign leadoff_first = leadoff_hold_r && (!hold_valid_r || rwave_after_leadoff_r);

  always_comb begin
    state_nxt = state_r;
    hold_valid_nxt = hold_valid_r;
    leadoff_hold_nxt = leadoff_hold_r;
    beat_open_nxt = beat_open_r;
    beat_num_nxt = beat_num_r;
    beat_time_nxt = beat_time_r;
    beat_source_nxt = beat_source_r;
    beat_start_nxt = beat_start_r;
    beat_gate_delay_nxt = beat_gate_delay_r;
    beat_miss_limit_nxt = beat_miss_limit_r;
    miss_event_nxt = miss_event_r;
    miss_decide_nxt = miss_decide_r;
    last_valid_nxt = last_valid_r;
    last_event_nxt = last_event_r;
    work_time_nxt = work_time_r;
    work_source_nxt = work_source_r;
    work_span_low_nxt = work_span_low_r;
    work_span_borrow_nxt = work_span_borrow_r;
    work_gate_delay_nxt = work_gate_delay_r;
    work_detect_latency_nxt = work_detect_latency_r;
    work_span_nxt = work_span_r;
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
    work_low_nxt = work_low_r;
    work_high_nxt = work_high_r;
    applied_nxt = applied_r && i_r_pending_valid;
    commit_wait_nxt = commit_wait_r;
    search_next_nxt = search_next_r;
    commit_time_nxt = commit_time_r;
    request_time_nxt = request_time_r;
    event_nxt = event_r;
    event_valid_nxt = 1'b0;
    r_applied_nxt = 1'b0;
    push = 1'b0;

    // a request is timed from the local time at which it was taken
    if (i_r_pending_valid && !pending_seen_r) begin
      request_time_nxt = local_prev_r;
    end

    unique case (state_r)
      STATE_IDLE: begin
        if (hold_valid_r && !leadoff_first) begin
          if (prepared) begin
            // take the r-wave, the band of the history so far and the
            // settings of the beat it starts
            hold_valid_nxt = 1'b0;
            work_time_nxt = hold_time_r;
            work_source_nxt = hold_source_r;
            {work_span_borrow_nxt, work_span_low_nxt} = {1'b0, hold_time_r[HALF_W-1:0]} -
                {1'b0, beat_time_r[HALF_W-1:0]};
            work_gate_delay_nxt = next_settings.gate_delay;
            work_detect_latency_nxt = next_settings.detect_latency;
            work_apply_nxt = pending_live && use_pending;
            work_miss_limit_nxt = next_settings.missed_limit;
            work_gate_count_nxt = next_settings.gate_count;
            work_recip_nxt = recip;
            work_low_nxt = active_adaptive ? band_low : i_r_active.rr_low;
            work_high_nxt = active_adaptive ? band_high : i_r_active.rr_high;
            commit_wait_nxt = 1'b0;
            state_nxt = STATE_SPAN;
          end
        end else if (leadoff_hold_r) begin
          leadoff_hold_nxt = 1'b0;
          if (beat_open_r) begin
            work_time_nxt = leadoff_time_r;
            state_nxt = STATE_LEADOFF_SUM;
          end
        end else if (beat_open_r && earlier_or_equal(miss_decide_r, i_local_time)) begin
          event_nxt = '0;
          event_nxt.kind = BEAT_EVENT_MISSED;
          event_nxt.r_time = beat_time_r;
          event_nxt.start = miss_event_r;
          event_nxt.close_valid = 1'b1;
          event_nxt.verdict = VERDICT_MISSED;
          event_nxt.closed_beat = beat_num_r;
          event_nxt.commit = pending_live && room;
          event_valid_nxt = 1'b1;
          r_applied_nxt = pending_live && room;
          request_time_nxt = local_prev_r;
          beat_open_nxt = 1'b0;
          last_event_nxt = miss_event_r;
        end else if (commit_wait_r && earlier_or_equal(commit_time_r, i_local_time)) begin
          if (room) begin
            event_nxt = '0;
            event_nxt.kind = BEAT_EVENT_COMMIT;
            event_nxt.r_time = commit_time_r;
            event_nxt.start = commit_time_r;
            event_nxt.commit = 1'b1;
            event_valid_nxt = 1'b1;
            r_applied_nxt = 1'b1;
            commit_wait_nxt = 1'b0;
          end else begin
            // no room for the record: the commit moves to the next mark
            commit_wait_nxt = 1'b0;
            search_next_nxt = 1'b1;
            state_nxt = STATE_SEARCH;
          end
        end else if (pending_live && !beat_open_r && !commit_wait_r) begin
          // start at the first mark at or after the local time of the request
          commit_time_nxt = mark;
          state_nxt = STATE_SEARCH;
        end
      end

      // the search sums its low halves, then its high halves
      STATE_SEARCH: begin
        state_nxt = STATE_SEARCH_HIGH;
      end

      STATE_SEARCH_HIGH: begin
        state_nxt = STATE_SEARCH_CHECK;
      end

      STATE_SEARCH_CHECK: begin
        if (search_done && !search_next_r) begin
          commit_wait_nxt = 1'b1;
          state_nxt = STATE_IDLE;
        end else begin
          commit_time_nxt = next_commit_time;
          if (search_next_r) begin
            search_next_nxt = 1'b0;
            commit_wait_nxt = 1'b1;
            state_nxt = STATE_IDLE;
          end else begin
            state_nxt = STATE_SEARCH;
          end
        end
      end

      STATE_SPAN: begin
        work_span_nxt = {
          work_time_r[TIME_W-1:HALF_W] - beat_time_r[TIME_W-1:HALF_W] - half_t'(work_span_borrow_r),
          work_span_low_r
        };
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
          // an interval enters the history only between r-waves of one source
          push = work_close_r && (work_source_r == beat_source_r);
          state_nxt = STATE_IDLE;
        end
        beat_open_nxt = 1'b1;
        beat_num_nxt = beat_num_r + 1'b1;
        beat_time_nxt = work_time_r;
        beat_source_nxt = work_source_r;
        beat_start_nxt = work_start_r;
        beat_gate_delay_nxt = work_gate_delay_r;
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

      STATE_LEADOFF_SUM: begin
        state_nxt = STATE_LEADOFF_CLOSE;
      end

      STATE_LEADOFF_CLOSE: begin
        // closed no earlier than the start of the beat
        work_start_nxt = earlier(leadoff_sum_r, beat_start_r) ? beat_start_r : leadoff_sum_r;
        event_nxt = '0;
        event_nxt.kind = BEAT_EVENT_MISSED;
        event_nxt.r_time = beat_time_r;
        event_nxt.start = work_start_nxt;
        event_nxt.close_valid = 1'b1;
        event_nxt.verdict = VERDICT_LEAD_OFF;
        event_nxt.closed_beat = beat_num_r;
        event_nxt.commit = pending_live && room;
        event_valid_nxt = 1'b1;
        r_applied_nxt = pending_live && room;
        request_time_nxt = local_prev_r;
        beat_open_nxt = 1'b0;
        last_valid_nxt = 1'b1;
        last_event_nxt = work_start_nxt;
        state_nxt = STATE_IDLE;
      end

      default: begin
        state_nxt = STATE_IDLE;
      end
    endcase

    // arrivals after the sequencer's step
    if (take) begin
      hold_valid_nxt = 1'b1;
    end
    if (arrive_leadoff) begin
      leadoff_hold_nxt = 1'b1;
    end

    if (r_applied_nxt) begin
      applied_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= STATE_IDLE;
      hold_valid_r <= 1'b0;
      leadoff_hold_r <= 1'b0;
      beat_open_r <= 1'b0;
      beat_num_r <= '0;
      beat_time_r <= '0;
      beat_source_r <= 1'b0;
      beat_start_r <= '0;
      beat_gate_delay_r <= '0;
      beat_miss_limit_r <= '0;
      miss_event_r <= '0;
      miss_decide_r <= '0;
      last_valid_r <= 1'b0;
      last_event_r <= '0;
      work_time_r <= '0;
      work_source_r <= 1'b0;
      work_span_low_r <= '0;
      work_span_borrow_r <= 1'b0;
      work_gate_delay_r <= '0;
      work_detect_latency_r <= '0;
      work_span_r <= '0;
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
      work_low_r <= '0;
      work_high_r <= '0;
      pending_seen_r <= 1'b0;
      applied_r <= 1'b0;
      commit_wait_r <= 1'b0;
      search_next_r <= 1'b0;
      commit_time_r <= '0;
      request_time_r <= '0;
      local_prev_r <= '0;
      event_r <= '0;
      event_valid_r <= 1'b0;
      r_applied_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      hold_valid_r <= hold_valid_nxt;
      leadoff_hold_r <= leadoff_hold_nxt;
      beat_open_r <= beat_open_nxt;
      beat_num_r <= beat_num_nxt;
      beat_time_r <= beat_time_nxt;
      beat_source_r <= beat_source_nxt;
      beat_start_r <= beat_start_nxt;
      beat_gate_delay_r <= beat_gate_delay_nxt;
      beat_miss_limit_r <= beat_miss_limit_nxt;
      miss_event_r <= miss_event_nxt;
      miss_decide_r <= miss_decide_nxt;
      last_valid_r <= last_valid_nxt;
      last_event_r <= last_event_nxt;
      work_time_r <= work_time_nxt;
      work_source_r <= work_source_nxt;
      work_span_low_r <= work_span_low_nxt;
      work_span_borrow_r <= work_span_borrow_nxt;
      work_gate_delay_r <= work_gate_delay_nxt;
      work_detect_latency_r <= work_detect_latency_nxt;
      work_span_r <= work_span_nxt;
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
      work_low_r <= work_low_nxt;
      work_high_r <= work_high_nxt;
      pending_seen_r <= i_r_pending_valid;
      applied_r <= applied_nxt;
      commit_wait_r <= commit_wait_nxt;
      search_next_r <= search_next_nxt;
      commit_time_r <= commit_time_nxt;
      request_time_r <= request_time_nxt;
      local_prev_r <= i_local_time;
      event_r <= event_nxt;
      event_valid_r <= event_valid_nxt;
      r_applied_r <= r_applied_nxt;
    end
  end

  // beat start sums
  // Each sum is made over two clocks, the middle bits with their carry first,
  // from operands that hold still from the clock before the sequencer takes
  // the r-wave or lead-off to the clock in which the sum is read.
  logic [SUM_MID_W:0] work_mid_r;
  logic [SUM_MID_W:0] leadoff_mid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      work_mid_r    <= '0;
      work_sum_r    <= '0;
      leadoff_mid_r <= '0;
      leadoff_sum_r <= '0;
    end else begin
      work_mid_r <= {1'b0, work_time_r[COARSE_SHIFT+:SUM_MID_W]} +
          {1'b0, work_gate_delay_r[SUM_MID_W-1:0]};
      work_sum_r <= {
        work_time_r[TIME_W-1-:SUM_TOP_W] + SUM_TOP_W'(work_gate_delay_r[COARSE_W-1:SUM_MID_W]) +
            SUM_TOP_W'(work_mid_r[SUM_MID_W]),
        work_mid_r[SUM_MID_W-1:0],
        work_time_r[COARSE_SHIFT-1:0]
      };
      leadoff_mid_r <= {1'b0, leadoff_time_r[COARSE_SHIFT+:SUM_MID_W]} +
          {1'b0, beat_gate_delay_r[SUM_MID_W-1:0]};
      leadoff_sum_r <= {
        leadoff_time_r[TIME_W-1-:SUM_TOP_W] + SUM_TOP_W'(beat_gate_delay_r[COARSE_W-1:SUM_MID_W]) +
            SUM_TOP_W'(leadoff_mid_r[SUM_MID_W]),
        leadoff_mid_r[SUM_MID_W-1:0],
        leadoff_time_r[COARSE_SHIFT-1:0]
      };
    end
  end

  assign o_event = event_r;
  assign o_event_valid = event_valid_r;
  assign o_r_applied = r_applied_r;

  // the detector settings are the detector's own
  logic unused_bits;
  assign unused_bits = ^{next_settings.beat_source, next_settings.trigger_latency,
                         next_settings.band_mode, next_settings.rr_low, next_settings.rr_high,
                         next_settings.band_below, next_settings.band_above,
                         next_settings.refractory, next_settings.detect_threshold,
                         next_settings.detect_adapt, next_settings.learn_threshold,
                         next_settings.leadoff_level, next_settings.leadoff_time,
                         next_settings.leadoff_recover, i_r_active.trigger_latency,
                         i_r_active.gate_delay, i_r_active.gate_count, i_r_active.rr_nominal,
                         i_r_active.missed_limit, i_r_active.detect_latency,
                         i_r_active.detect_threshold, i_r_active.detect_adapt,
                         i_r_active.learn_threshold, i_r_active.leadoff_level,
                         i_r_active.leadoff_time, i_r_active.leadoff_recover};

`ifndef SYNTHESIS

  // taken r-waves are RR_SETTLE clocks apart, far more than one takes to finish
  a_rwave_not_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> !hold_valid_r)
  else $error("pcp_beat_classifier: r-wave taken while the previous one waits");

  a_leadoff_not_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) arrive_leadoff |-> !leadoff_hold_r)
  else $error("pcp_beat_classifier: lead-off while the previous one waits");

  a_applied_with_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_r_applied |-> o_event_valid && o_event.commit)
  else $error("pcp_beat_classifier: commit applied without an event");

  a_work_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == STATE_START |-> work_sum_r == work_time_r + coarse_span({1'b0, work_gate_delay_r}))
  else $error("pcp_beat_classifier: work sum differs from the r-wave time plus the gate delay");

  a_leadoff_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == STATE_LEADOFF_CLOSE |-> leadoff_sum_r == work_time_r + coarse_span({1'b0, beat_gate_delay_r}))
  else $error("pcp_beat_classifier: lead-off sum differs from the lead-off time plus the gate delay");

  a_commit_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_event_valid && o_event.commit |-> i_record_count < RECORD_CW'(EVENT_QUEUE_DEPTH))
  else $error("pcp_beat_classifier: commit record with no room in the queue");
`endif

endmodule
