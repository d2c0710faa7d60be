module pcp_coinc_delay
  import pcp_pkg::*;
  import pcp_coinc_pkg::*;
#(
    parameter int unsigned LINE_SLOTS = 80,
    parameter int unsigned DELAY_CREDITS = 64,
    localparam int unsigned LINE_DEPTH = 1 << $clog2(DELAY_CREDITS),
    localparam int unsigned LINE_CW = $clog2(LINE_DEPTH + 1)
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  pairing_t                  i_settings    [         2],
    input  match_t                    i_lanes       [     LANES],
    input  logic     [           2:0] i_lane_count,
    output logic     [           1:0] o_pop,
    input  logic                      i_room,
    input  logic                      i_idle,
    input  time_t                     i_horizon,
    input  seq_t                      i_done,
    input  logic     [           1:0] i_close_all,
    output entry_t                    o_entries     [     LANES],
    output logic     [     LANES-1:0] o_entry_valid,
    output narrow_t                   o_line_state  [LINE_SLOTS],
    output crystal_t                  o_line_crystal[LINE_SLOTS],
    output logic     [     TOF_W-1:0] o_line_start  [LINE_SLOTS],
    output logic     [LINE_SLOTS-1:0] o_line_tag,
    output logic     [           1:0] o_line_empty,
    output seq_t                      o_next,
    output logic                      o_last_valid,
    output time_t                     o_last_time,
    output logic     [           3:0] o_delay_full,
    output logic     [  CREDIT_W-1:0] o_closed_count
);

  localparam int OPENER_W = $bits(opener_t);

  // {passed, covered} of a window for a point in time, given the point's span
  // class against the base
  function automatic logic [1:0] relation(logic [1:0] span, start_t point, start_t start,
                                          logic [WINDOW_W-1:0] window);
    start_t diff;
    logic   beyond;
    diff   = start_sub(point, start);
    beyond = (diff[START_W-2:WINDOW_W] != '0) || above(16'(diff[WINDOW_W-1:0]), 16'(window));
    if (span[0]) return 2'b10;
    if (span[1] || diff[START_W-1]) return 2'b00;
    return {beyond, !beyond};
  endfunction

  // Windows in front of each line. A window closed past OPEN_MAX stays in its
  // list as dead until a single passes it, so the list only ever loses a head.
  window_t list_r[2][LOOK];
  logic [1:0][LOOK-1:0] list_valid_r;
  logic [1:0][LOOK-1:0] list_dead_r;
  window_t list_nxt[2][LOOK];
  logic [1:0][LOOK-1:0] list_valid_nxt;
  logic [1:0][LOOK-1:0] list_dead_nxt;

  // the lines
  logic [1:0][1:0] line_push;
  logic [OPENER_W-1:0] line_in[2][2];
  logic [1:0][1:0] line_pop;
  logic [OPENER_W-1:0] line_out[2][2];
  logic [LINE_CW-1:0] line_count[2];
  opener_t line_head[2][2];

  // match state
  time_t horizon_r;
  time_t base_r, base_nxt;
  logic [TIME_W-NEAR_W-1:0] base_up_r, base_up_nxt;
  logic [TIME_W-NEAR_W-1:0] base_down_r, base_down_nxt;
  logic [CREDIT_W-1:0] used_r, used_nxt;
  seq_t next_r, next_nxt;
  logic [CREDIT_W-1:0] closed_count_r, closed_count_nxt;
  logic [1:0][LOOK-1:0] closed_passed_r, closed_passed_nxt;

  // delay-line slots
  line_id_t free_id[2];
  logic [1:0] free_found;
  logic [1:0] alloc;
  logic [1:0] alloc_tag;
  crystal_t alloc_crystal[2];
  logic [TOF_W-1:0] alloc_start[2];
  logic [1:0][LOOK-1:0] close_r;
  line_close_t close_state_r[2][LOOK];
  logic [1:0] close_all_r;
  seq_t release_r;

  // match to rank
  logic match_valid_r;
  entry_t match_entry_r[LANES];
  logic [LANES-1:0] match_single_r;
  logic [LANES-1:0] match_token_r;
  logic [LANES-1:0] match_dropped_r;
  logic [LANES-1:0][3:0] match_delay_full_r;
  logic [1:0][LOOK-1:0] match_kept_r[LANES];
  sector_t match_sector_r[LANES];
  energy_t match_energy_r[LANES];
  partner_t match_windows_r[2][LOOK];
  seq_t match_next_r;
  logic match_last_r;
  time_t match_time_r;

  // rank to the partner buffer
  logic [31:0] window_full_r;
  logic [31:0] delay_full_r;
  logic [3:0] delay_full_add_r;
  logic out_valid_r;
  entry_t out_entry_r[LANES];
  sum_t out_sums_r[LANES][OPEN_MAX];
  logic [LANES-1:0] out_entry_valid_r;
  logic [LANES-1:0] out_single_r;
  seq_t out_next_r;
  logic out_last_r;
  time_t out_time_r;
  seq_t next_pub_r;
  logic last_valid_pub_r;
  time_t last_time_pub_r;

  logic out_drain;
  logic rank_move;
  logic advance;

  for (genvar t = 0; t < 2; t++) begin : g_line
    pcp_coinc_fifo2 #(
        .WIDTH(OPENER_W),
        .DEPTH(LINE_DEPTH)
    ) u_line (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_flush    (i_close_all[t]),
        .i_push     (line_push[t]),
        .i_data     (line_in[t]),
        .i_pop_count(line_pop[t]),
        .o_data     (line_out[t]),
        .o_count    (line_count[t])
    );
    assign line_head[t][0] = opener_t'(line_out[t][0]);
    assign line_head[t][1] = opener_t'(line_out[t][1]);
  end

  // refill from the heads of the lines, so a window pushed in one clock is matched
  // in the next
  window_t work[2][LOOK];
  logic [1:0][LOOK-1:0] work_valid;
  logic [1:0][LOOK-1:0] work_live;
  logic [1:0][LOOK-1:0] list_live;

  assign list_live = list_valid_r & ~list_dead_r;

  always_comb begin
    logic [4:0] position;
    work = list_r;
    work_valid = list_valid_r;
    for (int t = 0; t < 2; t++) begin
      line_pop[t] = '0;
      position = ones(16'(list_valid_r[t]));
      for (int k = 0; k < 2; k++) begin
        if (position < 5'(LOOK) && line_count[t] > LINE_CW'(k)) begin
          work[t][position[3:0]] = '0;
          work[t][position[3:0]].opener = line_head[t][k];
          work_valid[t][position[3:0]] = 1'b1;
          position = position + 1'b1;
          line_pop[t] = line_pop[t] + 1'b1;
        end
      end
    end
    // refilled positions are never dead
    work_live = work_valid & ~(list_valid_r & list_dead_r);
  end

  // each lane and the horizon against every window
  logic [LANES-1:0][1:0] span;
  start_t point[LANES];
  logic [TIME_W-NEAR_W-1:0] stamp_up[LANES];
  logic [TIME_W-NEAR_W-1:0] stamp_down[LANES];
  logic [1:0] horizon_span;
  logic [LANES-1:0][1:0][LOOK-1:0] covered;
  logic [LANES-1:0][1:0][LOOK-1:0] passed;
  logic [LANES-1:0][1:0][LOOK-1:0] pass;
  sum_t sum[LANES][2][LOOK];
  logic [1:0][LOOK-1:0] horizon_passed;
  logic [LANES-1:0][1:0] head_started;
  logic [LANES-1:0][1:0][4:0] passed_count;
  logic [LANES-1:0][1:0][4:0] passed_live_count;
  logic [1:0][4:0] horizon_count;
  logic [1:0][4:0] horizon_live_count;
  logic [1:0][4:0] list_live_count;
  start_t opened_start[LANES];
  logic opened_reached;

  always_comb begin
    horizon_span = span_class(horizon_r, base_r);
    for (int t = 0; t < 2; t++) begin
      for (int i = 0; i < LOOK; i++) begin
        horizon_passed[t][i] = work_valid[t][i] &&
            relation(horizon_span, horizon_r[START_W-1:0], work[t][i].opener.start,
                     i_settings[t].window) == 2'b10;
      end
    end
    // A lane is near when its high bits are those of the base or one step from
    // them. Equal compares are shorter than the subtract that the horizon takes.
    for (int l = 0; l < LANES; l++) begin
      logic [TIME_W-NEAR_W-1:0] high;
      high = i_lanes[l].entry.stamp[TIME_W-1:NEAR_W];
      span[l] = {1'b0, high != base_r[TIME_W-1:NEAR_W] && high != base_up_r && high != base_down_r};
      stamp_up[l] = high + 1'b1;
      stamp_down[l] = high - 1'b1;
      point[l] = i_lanes[l].entry.stamp[START_W-1:0];
      for (int t = 0; t < 2; t++) begin
        for (int i = 0; i < LOOK; i++) begin
          logic [1:0] found;
          found = relation(span[l], point[l], work[t][i].opener.start, i_settings[t].window);
          covered[l][t][i] = work_live[t][i] && found[0];
          passed[l][t][i] = work_valid[t][i] && found[1];
          pass[l][t][i] = pass_bit(i_settings[t].fov_mask, work[t][i].opener.partner.sector,
                                   i_lanes[l].entry.sector);
          sum[l][t][i] = energy_sum(work[t][i].opener.partner.energy, i_lanes[l].entry.energy);
        end
        head_started[l][t] = relation(span[l], point[l], line_head[t][line_pop[t]!='0].start, '0) !=
            2'b00;
      end
      for (int t = 0; t < 2; t++) begin
        passed_count[l][t] = ones(16'(passed[l][t]));
        passed_live_count[l][t] = ones(16'(passed[l][t] & work_live[t]));
      end
      opened_start[l] = point[l] + START_W'(i_settings[i_lanes[l].entry.tag].delay);
    end
    opened_reached = relation(span[1], point[1], opened_start[0], '0) != 2'b00;
    for (int t = 0; t < 2; t++) begin
      horizon_count[t] = ones(16'(horizon_passed[t]));
      horizon_live_count[t] = ones(16'(horizon_passed[t] & work_live[t]));
      list_live_count[t] = ones(16'(list_live[t]));
    end
  end

  // past OPEN_MAX windows, the ones that start earliest stay
  logic [1:0][LOOK-1:0][LOOK-1:0] starts_before;
  logic [LANES-1:0][1:0][LOOK-1:0] kept;
  logic [LANES-1:0][4:0] count;
  logic [LANES-1:0] overflow;
  logic [LANES-1:0][4:0] lost;

  always_comb begin
    logic [LOOK-1:0] own_before;
    own_before = '0;
    for (int t = 0; t < 2; t++) begin
      for (int i = 0; i < LOOK; i++) begin
        for (int j = 0; j < LOOK; j++) begin
          start_t diff;
          diff = start_sub(work[t][i].opener.start, work[1-t][j].opener.start);
          starts_before[t][i][j] = (!diff[START_W-1] && diff != '0) ||
              (diff == '0 &&
               seq_before(work[1-t][j].opener.partner.seq, work[t][i].opener.partner.seq));
        end
      end
    end
    // the order by start and opener is total, so exactly OPEN_MAX stay
    kept = covered;
    for (int l = 0; l < LANES; l++) begin
      count[l] = ones(16'(covered[l][0])) + ones(16'(covered[l][1]));
      overflow[l] = count[l] > 5'(OPEN_MAX);
      lost[l] = overflow[l] ? count[l] - 5'(OPEN_MAX) : '0;
      for (int t = 0; t < 2; t++) begin
        for (int i = 0; i < LOOK; i++) begin
          for (int j = 0; j < LOOK; j++) own_before[j] = (j < i) && covered[l][t][j];
          if (overflow[l] && ones(
                  16'(own_before)
              ) + ones(
                  16'(covered[l][1-t] & starts_before[t][i])
              ) >= 5'(OPEN_MAX))
            kept[l][t][i] = 1'b0;
        end
      end
    end
  end

  // Credits that a lane returns before its opener asks for one: its passed
  // windows, which include those of the lane before it, and its losses. Only
  // one or two of them can matter, as used_r never passes DELAY_CREDITS.
  logic [LANES-1:0] returns_one;
  logic [LANES-1:0] returns_two;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      logic [1:0][LOOK-1:0] passed_live;
      passed_live = passed[l] & work_live;
      returns_one[l] = (passed_live != '0) || overflow[l];
      returns_two[l] = two_set(32'(passed_live)) || (count[l] >= 5'(OPEN_MAX + 2)) ||
          ((passed_live != '0) && overflow[l]);
    end
  end

  // The credit count after each way in which the clock can end, so that the
  // lanes only choose among them.
  logic [LANES-1:0][CREDIT_W-1:0] used_after;
  logic [LANES-1:0][CREDIT_W-1:0] used_after_pass;
  logic [CREDIT_W-1:0] used_after_horizon;
  logic [CREDIT_W-1:0] used_after_close;

  always_comb begin
    logic [CREDIT_W-1:0] returned;
    logic [4:0] passed_first;
    for (int l = 0; l < LANES; l++) begin
      logic [5:0] passed_sum;
      passed_sum = {1'b0, passed_live_count[l][0]} + {1'b0, passed_live_count[l][1]};
      used_after_pass[l] = used_r - CREDIT_W'(passed_sum);
      used_after[l] = used_r - CREDIT_W'(passed_sum + {1'b0, lost[l]});
    end
    used_after_horizon = used_r - CREDIT_W'({1'b0, horizon_live_count[0]} +
                                            {1'b0, horizon_live_count[1]});
    returned = '0;
    for (int t = 0; t < 2; t++) begin
      passed_first = '0;
      if (i_lane_count != '0 && i_lanes[0].single) passed_first = passed_live_count[0][t];
      if (i_idle && i_lane_count == '0) passed_first = horizon_live_count[t];
      if (i_close_all[t])
        returned = returned + CREDIT_W'(list_live_count[t]) + CREDIT_W'(line_count[t]);
      else returned = returned + CREDIT_W'(passed_first);
    end
    used_after_close = used_r - returned;
  end

  // lanes in order
  logic [LANES-1:0] live;
  logic [LANES-1:0] token;
  logic [LANES-1:0] dropped;
  logic [LANES-1:0][3:0] delay_full;
  logic [1:0] opened_count;
  logic last_set;
  time_t last_time;
  entry_t entries[LANES];
  logic [1:0][LOOK-1:0] removed;
  logic [1:0][4:0] shift;
  logic [CREDIT_W-1:0] used_chosen;

  always_comb begin
    logic stop;
    logic both_tags;
    logic first_opens;
    logic opens;
    logic [1:0] pushed;
    logic [CREDIT_W:0] used;
    seq_t next;
    time_t base;
    opener_t opener;
    token_t token_body;
    arrival_t arrival;

    stop = !advance;
    used = '0;
    opener = '0;
    token_body = '0;
    arrival = '0;
    both_tags = 1'b0;
    first_opens = 1'b0;
    opens = 1'b0;
    pushed = '0;
    next = next_r;
    base = base_r;
    base_up_nxt = base_up_r;
    base_down_nxt = base_down_r;
    opened_count = '0;
    alloc = '0;
    alloc_tag = '0;
    alloc_crystal = '{default: '0};
    alloc_start = '{default: '0};
    line_push = '0;
    line_in = '{default: '0};
    live = '0;
    token = '0;
    dropped = '0;
    delay_full = '0;
    last_set = 1'b0;
    last_time = '0;
    o_pop = '0;
    removed = '0;
    shift = '0;
    used_chosen = used_r;

    for (int l = 0; l < LANES; l++) begin
      match_t lane;
      lane = i_lanes[l];
      entries[l] = '0;
      entries[l].kind = lane.entry.kind;
      entries[l].tag = lane.entry.tag;
      entries[l].stamp = lane.entry.stamp;
      entries[l].seq = lane.seq;

      if (i_lane_count <= 3'(l)) stop = 1'b1;

      // a live single waits until both lists hold every window started before it
      if (!stop && lane.single) begin
        for (int t = 0; t < 2; t++) begin
          // past two windows taken, the second one stands for those behind it
          if (line_count[t] > LINE_CW'(line_pop[t]) && head_started[l][t]) stop = 1'b1;
        end
        // The second lane waits whenever the first one is covered by windows of
        // both tags, the only case in which it can lose windows, and for a second
        // free slot. Both are cheaper to decide than the exact conditions.
        if (l == 1 && (both_tags || (first_opens && opened_reached) || !free_found[1])) stop = 1'b1;
        if (!free_found[0]) stop = 1'b1;
      end

      // Windows passed by the last single matched, or by the one that waits.
      // After losses the waiting single closes its windows in its own clock, so
      // no window is both lost and passed in one clock.
      if (lane.single && (!stop || (l == int'(o_pop) && !both_tags)) && i_lane_count > 3'(l)) begin
        removed = passed[l];
        shift = passed_count[l];
        used_chosen = stop ? used_after_pass[l] : used_after[l];
      end

      if (!stop) begin
        o_pop = o_pop + 1'b1;
        if (lane.single) begin
          last_set  = 1'b1;
          last_time = lane.entry.stamp;
        end
        if (lane.dropped) begin
          dropped[l] = 1'b1;
        end else if (lane.single) begin
          live[l] = 1'b1;
          both_tags = (covered[l][0] != '0) && (covered[l][1] != '0);
          delay_full[l] = 4'(lost[l]);

          // its own delayed window, while a credit is left after the closes so far
          used = {1'b0, used_r} + (CREDIT_W + 1)'(opened_count);
          opens = (used < (CREDIT_W + 1)'(DELAY_CREDITS)) ||
              (used == (CREDIT_W + 1)'(DELAY_CREDITS) && returns_one[l]) ||
              (used == (CREDIT_W + 1)'(DELAY_CREDITS + 1) && returns_two[l]);
          if (l == 0) first_opens = opens;
          if (opens) begin
            opener.start = opened_start[l];
            opener.partner.id = free_id[opened_count[0]];
            opener.partner.seq = lane.seq;
            opener.partner.sector = lane.entry.sector;
            opener.partner.energy = lane.entry.energy;
            alloc[opened_count[0]] = 1'b1;
            alloc_tag[opened_count[0]] = lane.entry.tag;
            alloc_crystal[opened_count[0]] = lane.entry.crystal;
            alloc_start[opened_count[0]] = opener.start[TOF_W-1:0];
            opened_count = opened_count + 1'b1;
            line_in[lane.entry.tag][pushed[lane.entry.tag]] = opener;
            line_push[lane.entry.tag][pushed[lane.entry.tag]] = 1'b1;
            pushed[lane.entry.tag] = 1'b1;
          end else begin
            delay_full[l] = delay_full[l] + 1'b1;
          end
          arrival = '0;
          arrival.crystal = lane.entry.crystal;
          arrival.prompt = lane.partners;
          arrival.prompt_pass = lane.pass;
          arrival.prompt_seq = lane.partner_seq;
          entries[l].body = ENTRY_BODY_W'(arrival);
          next = lane.seq + 1'b1;
          base = lane.entry.stamp;
          base_up_nxt = stamp_up[l];
          base_down_nxt = stamp_down[l];
        end else begin
          token[l] = 1'b1;
          token_body = '0;
          token_body.flag = lane.entry.flag;
          token_body.sector = lane.entry.sector;
          token_body.code = lane.entry.code;
          token_body.value = lane.entry.value;
          entries[l].body = ENTRY_BODY_W'(token_body);
          next = lane.seq;
        end
      end
    end

    // A full epoch hold takes the clock and no lane moves. It is applied last,
    // off the long paths of the match.
    if (i_close_all != '0) begin
      o_pop = '0;
      live = '0;
      token = '0;
      dropped = '0;
      delay_full = '0;
      opened_count = '0;
      alloc = '0;
      line_push = '0;
      last_set = 1'b0;
      next = next_r;
      base = base_r;
      base_up_nxt = base_up_r;
      base_down_nxt = base_down_r;
      removed = '0;
      shift = '0;
      used_chosen = used_after_close;
      if (i_lane_count != '0 && i_lanes[0].single) begin
        removed = passed[0];
        shift   = passed_count[0];
      end
    end

    // the horizon closes windows while nothing waits before this stage
    if (i_idle && i_lane_count == '0) begin
      removed = horizon_passed;
      shift = horizon_count;
      used_chosen = (i_close_all != '0) ? used_after_close : used_after_horizon;
    end

    next_nxt = next;
    base_nxt = base;
  end

  // window updates and closes; the lists lose the windows passed at their heads
  logic [1:0][LOOK-1:0] closing;
  window_t scored[2][LOOK];

  always_comb begin
    logic [1:0][LOOK-1:0] dead;
    dead = '0;
    list_nxt = '{default: '0};
    list_valid_nxt = '0;
    list_dead_nxt = '0;
    closed_count_nxt = '0;
    closed_passed_nxt = '0;
    for (int t = 0; t < 2; t++) begin
      for (int i = 0; i < LOOK; i++) begin
        score_t score;
        logic   died;
        score = work[t][i].score;
        died  = 1'b0;
        for (int l = 0; l < LANES; l++) begin
          if (live[l] && kept[l][t][i]) begin
            score.mult = mult_add(score.mult, 2'd1);
            if (pass[l][t][i] && (!score.best_valid || above(
                    16'(sum[l][t][i]), 16'(score.best_sum)
                ))) begin
              score.best_valid = 1'b1;
              score.best_sum = sum[l][t][i];
              score.best = i_lanes[l].seq;
            end
          end
          if (live[l] && covered[l][t][i] && !kept[l][t][i]) died = 1'b1;
        end
        scored[t][i] = work[t][i];
        scored[t][i].score = score;
        dead[t][i] = (work_valid[t][i] && !work_live[t][i]) || died;
        closing[t][i] = work_live[t][i] && (died || removed[t][i]);
      end

      // A full epoch hold closes every window of the old tag. The windows just
      // taken from the line are still counted in it, where the flush drops them.
      if (i_close_all[t]) begin
        if (i_lane_count != '0 && i_lanes[0].single)
          closed_passed_nxt[t] = passed[0][t] & list_live[t];
        if (i_idle && i_lane_count == '0) closed_passed_nxt[t] = horizon_passed[t] & list_live[t];
        closed_count_nxt = closed_count_nxt + CREDIT_W'(list_live_count[t]) +
            CREDIT_W'(line_count[t]);
        closing[t] = list_live[t];
      end

      for (int p = 0; p < LOOK; p++) begin
        for (int k = 0; k < LOOK - p; k++) begin
          if (shift[t] == 5'(k)) begin
            list_nxt[t][p] = scored[t][p+k];
            list_valid_nxt[t][p] = work_valid[t][p+k] && !i_close_all[t];
            list_dead_nxt[t][p] = dead[t][p+k];
          end
        end
      end
    end
    used_nxt = used_chosen + CREDIT_W'(opened_count);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_valid_r <= '0;
      horizon_r <= '0;
      base_r <= '0;
      base_up_r <= (TIME_W - NEAR_W)'(1);
      base_down_r <= '1;
      used_r <= '0;
      next_r <= '0;
      closed_count_r <= '0;
      closed_passed_r <= '0;
      close_r <= '0;
      close_all_r <= '0;
    end else begin
      list_valid_r <= list_valid_nxt;
      horizon_r <= i_horizon;
      base_r <= base_nxt;
      base_up_r <= base_up_nxt;
      base_down_r <= base_down_nxt;
      used_r <= used_nxt;
      next_r <= next_nxt;
      closed_count_r <= closed_count_nxt;
      closed_passed_r <= closed_passed_nxt;
      close_r <= closing;
      close_all_r <= i_close_all;
    end
  end

  always_ff @(posedge i_clk) begin
    list_r <= list_nxt;
    list_dead_r <= list_dead_nxt;
    release_r <= next_nxt;
    for (int t = 0; t < 2; t++) begin
      for (int i = 0; i < LOOK; i++) begin
        close_state_r[t][i].id <= work[t][i].opener.partner.id;
        close_state_r[t][i].mult <= scored[t][i].score.mult;
        close_state_r[t][i].best_valid <= scored[t][i].score.best_valid;
        close_state_r[t][i].best <= scored[t][i].score.best;
      end
    end
  end

  // a window's close reaches its slot a clock later, with the next single
  pcp_coinc_delay_slots #(
      .LINE_SLOTS(LINE_SLOTS)
  ) u_slots (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_free_id      (free_id),
      .o_free_found   (free_found),
      .i_alloc        (alloc),
      .i_alloc_tag    (alloc_tag),
      .i_alloc_crystal(alloc_crystal),
      .i_alloc_start  (alloc_start),
      .i_close        (close_r),
      .i_close_state  (close_state_r),
      .i_close_all    (close_all_r),
      .i_release      (release_r),
      .i_done         (i_done),
      .o_state        (o_line_state),
      .o_crystal      (o_line_crystal),
      .o_start        (o_line_start),
      .o_tag          (o_line_tag)
  );

  // matched lanes, with the windows that they saw
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) match_valid_r <= 1'b0;
    else if (o_pop != '0) match_valid_r <= 1'b1;
    else if (rank_move) match_valid_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (o_pop != '0) begin
      match_entry_r <= entries;
      match_single_r <= live;
      match_token_r <= token;
      match_dropped_r <= dropped;
      match_delay_full_r <= delay_full;
      for (int l = 0; l < LANES; l++) begin
        match_kept_r[l]   <= live[l] ? kept[l] : '0;
        match_sector_r[l] <= i_lanes[l].entry.sector;
        match_energy_r[l] <= i_lanes[l].entry.energy;
      end
      for (int t = 0; t < 2; t++) begin
        for (int i = 0; i < LOOK; i++) match_windows_r[t][i] <= work[t][i].opener.partner;
      end
      match_next_r <= next_nxt;
      match_last_r <= last_set;
      match_time_r <= last_time;
    end
  end

  // opener order and delayed multiplicity of each live single, and the losses
  // that a time mark takes
  arrival_t rank_arrival[LANES];
  entry_t ranked[LANES];
  sum_t ranked_sums[LANES][OPEN_MAX];
  logic [LANES-1:0] ranked_valid;
  logic [31:0] window_full_nxt;
  logic [31:0] delay_full_nxt;
  logic [3:0] delay_full_add;

  for (genvar l = 0; l < LANES; l++) begin : g_rank
    pcp_coinc_delay_rank u_rank (
        .i_settings(i_settings),
        .i_windows (match_windows_r),
        .i_kept    (match_kept_r[l]),
        .i_sector  (match_sector_r[l]),
        .i_energy  (match_energy_r[l]),
        .i_arrival (arrival_t'(match_entry_r[l].body)),
        .o_arrival (rank_arrival[l]),
        .o_sums    (ranked_sums[l])
    );
  end

  always_comb begin
    logic [31:0] window_full_acc;
    logic [31:0] delay_full_acc;
    token_t token_body;
    window_full_acc = window_full_r;
    delay_full_acc  = delay_full_r;
    delay_full_add  = '0;
    for (int l = 0; l < LANES; l++) begin
      ranked[l] = match_entry_r[l];
      ranked_valid[l] = match_token_r[l];
      token_body = token_t'(match_entry_r[l].body[$bits(token_t)-1:0]);
      if (match_single_r[l]) begin
        ranked[l].body  = ENTRY_BODY_W'(rank_arrival[l]);
        // a single without partners costs no clock further on
        ranked_valid[l] = (rank_arrival[l].prompt != '0) || (rank_arrival[l].delayed != '0);
      end
      if (match_token_r[l] && match_entry_r[l].kind == ITEM_TIME_MARK) begin
        token_body.window_full = window_full_acc;
        token_body.delay_full = delay_full_acc;
        ranked[l].body = ENTRY_BODY_W'(token_body);
        window_full_acc = '0;
        delay_full_acc = '0;
      end
      window_full_acc = count_add(window_full_acc, 4'(match_dropped_r[l]));
      delay_full_acc  = count_add(delay_full_acc, match_delay_full_r[l]);
      delay_full_add  = delay_full_add + match_delay_full_r[l];
    end
    window_full_nxt = window_full_acc;
    delay_full_nxt  = delay_full_acc;
  end

  assign out_drain = out_valid_r && (i_room || out_entry_valid_r == '0);
  assign rank_move = match_valid_r && (!out_valid_r || out_drain);
  assign advance   = !match_valid_r || rank_move;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_full_r <= '0;
      delay_full_r <= '0;
      delay_full_add_r <= '0;
      out_valid_r <= 1'b0;
      next_pub_r <= '0;
      last_valid_pub_r <= 1'b0;
    end else begin
      delay_full_add_r <= rank_move ? delay_full_add : '0;
      if (rank_move) begin
        window_full_r <= window_full_nxt;
        delay_full_r  <= delay_full_nxt;
        out_valid_r   <= 1'b1;
      end else if (out_drain) begin
        out_valid_r <= 1'b0;
      end
      if (out_drain) begin
        next_pub_r <= out_next_r;
        if (out_last_r) last_valid_pub_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rank_move) begin
      out_entry_r <= ranked;
      out_sums_r <= ranked_sums;
      out_entry_valid_r <= ranked_valid;
      out_single_r <= match_single_r;
      out_next_r <= match_next_r;
      out_last_r <= match_last_r;
      out_time_r <= match_time_r;
    end
    if (out_drain && out_last_r) last_time_pub_r <= out_time_r;
  end

  // best opener of each live single, on the way out
  arrival_t best_arrival[LANES];

  for (genvar l = 0; l < LANES; l++) begin : g_best
    pcp_coinc_delay_best u_best (
        .i_arrival(arrival_t'(out_entry_r[l].body)),
        .i_sums   (out_sums_r[l]),
        .o_arrival(best_arrival[l])
    );
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      o_entries[l] = out_entry_r[l];
      if (out_single_r[l]) o_entries[l].body = ENTRY_BODY_W'(best_arrival[l]);
    end
  end

  assign o_entry_valid = (out_valid_r && i_room) ? out_entry_valid_r : '0;
  assign o_line_empty[0] = list_live[0] == '0 && line_count[0] == '0;
  assign o_line_empty[1] = list_live[1] == '0 && line_count[1] == '0;
  assign o_next = next_pub_r;
  assign o_last_valid = last_valid_pub_r;
  assign o_last_time = last_time_pub_r;
  assign o_delay_full = delay_full_add_r;
  // windows that the waiting single or the horizon closed are not counted
  assign o_closed_count = closed_count_r - CREDIT_W'(ones(
      16'(closed_passed_r[0])
  )) - CREDIT_W'(ones(
      16'(closed_passed_r[1])
  ));

`ifndef SYNTHESIS
  initial begin
    assert (LINE_SLOTS >= DELAY_CREDITS + 2 && LINE_SLOTS <= (1 << LINE_ID_W))
    else $fatal(1, "pcp_coinc_delay: LINE_SLOTS %0d", LINE_SLOTS);
  end

  // one credit per open window of either tag
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used_r == CREDIT_W'(ones(
      16'(list_live[0])
  ) + ones(
      16'(list_live[1])
  )) + CREDIT_W'(line_count[0]) + CREDIT_W'(line_count[1]));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) used_r <= CREDIT_W'(DELAY_CREDITS));

  // each list stays packed
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((list_valid_r[0] + 1'b1) & list_valid_r[0]) == '0 &&
      ((list_valid_r[1] + 1'b1) & list_valid_r[1]) == '0);

  // windows leave in start order within a tag
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((removed[0] + 1'b1) & removed[0]) == '0 && ((removed[1] + 1'b1) & removed[1]) == '0);

  // the second lane never matches after the first lost windows
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live[1] |-> !live[0] || lost[0] == '0);
`endif

endmodule
