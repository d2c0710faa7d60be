module pcp_coinc_delay_match
  import pcp_pkg::*;
  import pcp_coinc_pkg::*;
#(
    parameter int unsigned DELAY_CREDITS = 64,
    localparam int unsigned LINE_DEPTH = 1 << $clog2(DELAY_CREDITS),
    localparam int unsigned LINE_CW = $clog2(LINE_DEPTH + 1)
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  pairing_t                         i_settings     [    2],
    input  match_t                           i_lanes        [LANES],
    input  logic        [             2:0]   i_lane_count,
    output logic        [             1:0]   o_pop,
    input  logic                             i_idle,
    input  time_t                            i_horizon,
    input  logic        [             1:0]   i_close_all,
    input  logic                             i_advance,
    // delay-line slots
    input  line_id_t                         i_free_id      [    2],
    input  logic        [             1:0]   i_free_found,
    output logic        [             1:0]   o_alloc,
    output logic        [             1:0]   o_alloc_tag,
    output crystal_t                         o_alloc_crystal[    2],
    output logic        [       TOF_W-1:0]   o_alloc_start  [    2],
    output logic        [             1:0][LOOK-1:0] o_close,
    output line_close_t                      o_close_state  [    2][LOOK],
    output logic        [             1:0]   o_close_all,
    output seq_t                             o_release,
    // to the rank stage
    output logic                             o_valid,
    output entry_t                           o_entries      [LANES],
    output logic        [       LANES-1:0]   o_single,
    output logic        [       LANES-1:0]   o_token,
    output logic        [       LANES-1:0][FULL_W-1:0] o_window_full,
    output logic        [       LANES-1:0][3:0] o_delay_full,
    output logic        [             1:0][LOOK-1:0] o_kept   [LANES],
    output sector_t                          o_sector       [LANES],
    output energy_t                          o_energy       [LANES],
    output partner_t                         o_windows      [    2][LOOK],
    output seq_t                             o_next,
    output logic                             o_last,
    output time_t                            o_time,
    // status
    output logic        [             1:0]   o_line_empty,
    output logic        [    CREDIT_W-1:0]   o_closed_count
);

  localparam int OPENER_W = $bits(opener_t);

  // Windows in front of each line. A window closed past OPEN_MAX stays in its
  // list as dead until a single passes it, so the list only ever loses a head.
  window_t list_r[2][LOOK];
  logic [1:0][LOOK-1:0] list_valid_r;
  logic [1:0][LOOK-1:0] list_dead_r;
  window_t list_nxt[2][LOOK];
  logic [1:0][LOOK-1:0] list_valid_nxt;
  logic [1:0][LOOK-1:0] list_dead_nxt;
  logic [1:0][LOOK-1:0] list_live;

  logic [1:0][1:0] line_push;
  logic [OPENER_W-1:0] line_in[2][2];
  logic [1:0][1:0] line_pop;
  logic [OPENER_W-1:0] line_out[2][2];
  logic [LINE_CW-1:0] line_count[2];
  logic [1:0][1:0] line_ready;
  opener_t line_head[2][2];

  time_t horizon_r;
  time_t base_r, base_nxt;
  logic [TIME_W-NEAR_W-1:0] base_up_r, base_up_nxt;
  logic [TIME_W-NEAR_W-1:0] base_down_r, base_down_nxt;
  seq_t next_r, next_nxt;
  logic [CREDIT_W-1:0] closed_count_r, closed_count_nxt;
  logic [1:0][LOOK-1:0] closed_passed_r, closed_passed_nxt;

  // Credits. The pool may be taken by the next single. The deferred credits
  // were given back by the last single and may be taken from the single after
  // the next on. Early credits were given back by the horizon or by a waiting
  // single, before the live single that closes their windows has moved.
  // The counts that come from the window compares are registered apart and
  // added in the next clock, so no adder follows the compares.
  logic [CREDIT_W-1:0] pool_base_r, pool_base_nxt;
  logic [1:0][4:0] pool_passed_r, pool_passed_nxt;
  logic [4:0] pool_lost_r, pool_lost_nxt;
  logic [1:0][4:0] pool_ahead_r, pool_ahead_nxt;
  logic [CREDIT_W-1:0] deferred_base_r, deferred_base_nxt;
  logic [1:0][4:0] deferred_passed_r, deferred_passed_nxt;
  logic [4:0] deferred_lost_r, deferred_lost_nxt;
  logic [CREDIT_W-1:0] early_base_r, early_base_nxt;
  logic [1:0][4:0] early_ahead_r, early_ahead_nxt;
  logic [CREDIT_W-1:0] pool;
  logic [CREDIT_W-1:0] deferred;
  logic [CREDIT_W-1:0] early;

  // the hold's windows that a single or the horizon passed count as early, not pooled
  assign pool = pool_base_r + CREDIT_W'(pool_passed_r[0]) + CREDIT_W'(pool_passed_r[1]) +
      CREDIT_W'(pool_lost_r) - CREDIT_W'(pool_ahead_r[0]) - CREDIT_W'(pool_ahead_r[1]);
  assign deferred = deferred_base_r + CREDIT_W'(deferred_passed_r[0]) +
      CREDIT_W'(deferred_passed_r[1]) + CREDIT_W'(deferred_lost_r);
  assign early = early_base_r + CREDIT_W'(early_ahead_r[0]) + CREDIT_W'(early_ahead_r[1]);

  for (genvar t = 0; t < 2; t++) begin : g_line
    pcp_coinc_delay_line #(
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
        .o_valid    (line_ready[t]),
        .o_count    (line_count[t])
    );
    assign line_head[t][0] = opener_t'(line_out[t][0]);
    assign line_head[t][1] = opener_t'(line_out[t][1]);
  end

  assign list_live = list_valid_r & ~list_dead_r;

  // A live window with one place left or none. Lane 1 waits behind a live lane 0
  // while one is open, so a window never fills and is found full in one clock.
  logic crowded;

  always_comb begin
    crowded = 1'b0;
    for (int t = 0; t < 2; t++) begin
      for (int i = 0; i < LOOK; i++) begin
        if (list_live[t][i] && list_r[t][i].taken >= TAKEN_W'(OPEN_MAX - 1)) crowded = 1'b1;
      end
    end
  end

  window_t work[2][LOOK];
  logic [1:0][LOOK-1:0] work_valid;
  logic [1:0][LOOK-1:0] work_live;
  logic [LANES-1:0][1:0][LOOK-1:0] covered;
  logic [LANES-1:0][1:0][LOOK-1:0] passed;
  logic [LANES-1:0][1:0][LOOK-1:0] pass;
  logic [LANES-1:0][1:0][LOOK-1:0] kept;
  sum_t sum[LANES][2][LOOK];
  logic [LANES-1:0][4:0] lost;
  logic [1:0][LOOK-1:0] horizon_passed;
  logic [LANES-1:0][1:0] head_started;
  logic [1:0] first_started;
  logic opened_reached;
  start_t opened_start[LANES];
  logic [TIME_W-NEAR_W-1:0] stamp_up[LANES];
  logic [TIME_W-NEAR_W-1:0] stamp_down[LANES];

  pcp_coinc_delay_compare u_compare (
      .i_settings      (i_settings),
      .i_lanes         (i_lanes),
      .i_list          (list_r),
      .i_list_valid    (list_valid_r),
      .i_list_dead     (list_dead_r),
      .i_line_head     (line_head),
      .i_line_ready    (line_ready),
      .i_base          (base_r),
      .i_base_up       (base_up_r),
      .i_base_down     (base_down_r),
      .i_horizon       (horizon_r),
      .o_line_pop      (line_pop),
      .o_work          (work),
      .o_work_valid    (work_valid),
      .o_work_live     (work_live),
      .o_covered       (covered),
      .o_passed        (passed),
      .o_pass          (pass),
      .o_kept          (kept),
      .o_sum           (sum),
      .o_lost          (lost),
      .o_horizon_passed(horizon_passed),
      .o_head_started  (head_started),
      .o_first_started (first_started),
      .o_opened_reached(opened_reached),
      .o_opened_start  (opened_start),
      .o_stamp_up      (stamp_up),
      .o_stamp_down    (stamp_down)
  );

  // window counts for the list shift and the credits
  logic [LANES-1:0][1:0][LOOK-1:0] own_passed;
  logic [LANES-1:0][1:0][4:0] own_count;
  logic [1:0][4:0] list_live_count;
  logic [1:0][4:0] lane_list_count;
  logic [1:0][4:0] horizon_list_count;
  logic [1:0][4:0] horizon_live_count;

  // windows passed by lane 1 count as its own only where lane 0 did not pass them
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      own_passed[l] = passed[l] & work_live;
      if (l == 1 && i_lane_count != '0 && i_lanes[0].single) own_passed[l] &= ~passed[0];
      for (int t = 0; t < 2; t++) own_count[l][t] = ones(16'(own_passed[l][t]));
    end
    for (int t = 0; t < 2; t++) begin
      list_live_count[t] = ones(16'(list_live[t]));
      lane_list_count[t] = ones(16'(passed[0][t] & list_live[t]));
      horizon_list_count[t] = ones(16'(horizon_passed[t] & list_live[t]));
      horizon_live_count[t] = ones(16'(horizon_passed[t] & work_live[t]));
    end
  end

  // the credit choice reads registers only
  logic pool_some;
  logic spare_one;
  logic spare_two;

  always_comb begin
    logic [CREDIT_W:0] spare;
    spare = {1'b0, pool} + {1'b0, deferred};
    pool_some = pool != '0;
    spare_one = spare != '0;
    spare_two = spare > (CREDIT_W + 1)'(1);
  end

  // lanes in order
  logic [LANES-1:0] live;
  logic [LANES-1:0] token;
  logic [LANES-1:0][FULL_W-1:0] window_full;
  logic [LANES-1:0] place;
  logic [LANES-1:0][3:0] delay_full;
  logic [1:0] opened_count;
  logic last_set;
  time_t last_time;
  entry_t entries[LANES];
  logic [1:0][LOOK-1:0] removed;
  logic waiting;
  logic waiting_lane;

  always_comb begin
    logic stop;
    logic both_tags;
    logic first_crowded;
    logic first_opens;
    logic opens;
    logic [1:0] places;
    logic [1:0] pushed;
    seq_t next;
    time_t base;
    opener_t opener;
    token_t token_body;
    arrival_t arrival;

    stop = !i_advance;
    opener = '0;
    token_body = '0;
    arrival = '0;
    both_tags = 1'b0;
    first_crowded = 1'b0;
    first_opens = 1'b0;
    opens = 1'b0;
    places = '0;
    pushed = '0;
    next = next_r;
    base = base_r;
    base_up_nxt = base_up_r;
    base_down_nxt = base_down_r;
    opened_count = '0;
    o_alloc = '0;
    o_alloc_tag = '0;
    o_alloc_crystal = '{default: '0};
    o_alloc_start = '{default: '0};
    line_push = '0;
    line_in = '{default: '0};
    live = '0;
    token = '0;
    window_full = '0;
    place = '0;
    delay_full = '0;
    last_set = 1'b0;
    last_time = '0;
    o_pop = '0;
    removed = '0;
    waiting = 1'b0;
    waiting_lane = 1'b0;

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
        // Lane 1 waits while lane 0 may lie in windows of both tags, the only
        // case in which lane 0 can lose windows, while a window of lane 0 may
        // fill, while lane 0 opens a window that lane 1 may reach, and for a
        // second free slot.
        if (l == 1 && (both_tags || first_crowded || (first_opens && opened_reached) ||
                       !i_free_found[1]))
          stop = 1'b1;
        if (!i_free_found[0]) stop = 1'b1;
      end

      // windows passed by the last single matched, or by the one that waits
      if (lane.single && (!stop || (l == int'(o_pop) && !both_tags)) && i_lane_count > 3'(l)) begin
        removed = passed[l];
        if (stop) begin
          waiting = 1'b1;
          waiting_lane = l[0];
        end
      end

      if (!stop) begin
        o_pop = o_pop + 1'b1;
        if (lane.single) begin
          last_set  = 1'b1;
          last_time = lane.entry.stamp;
        end
        if (lane.single || lane.dropped) begin
          place[l] = 1'b1;
          places   = places + 1'b1;
        end
        window_full[l] = lane.full;
        if (lane.single) begin
          live[l] = 1'b1;
          if (l == 0) begin
            both_tags = first_started[0] && first_started[1];
            first_crowded = crowded;
          end
          delay_full[l] = 4'(lost[l]);

          // the first single of the clock takes from the pool, the second also
          // from the deferred credits
          opens = (places == 2'd1) ? pool_some : (opened_count != '0) ? spare_two : spare_one;
          if (l == 0) first_opens = opens;
          if (opens) begin
            opener.start = opened_start[l];
            opener.partner.id = i_free_id[opened_count[0]];
            opener.partner.seq = lane.seq;
            opener.partner.sector = lane.entry.sector;
            opener.partner.energy = lane.entry.energy;
            o_alloc[opened_count[0]] = 1'b1;
            o_alloc_tag[opened_count[0]] = lane.entry.tag;
            o_alloc_crystal[opened_count[0]] = lane.entry.crystal;
            o_alloc_start[opened_count[0]] = opener.start[TOF_W-1:0];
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
        end else if (!lane.dropped) begin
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
      window_full = '0;
      place = '0;
      delay_full = '0;
      opened_count = '0;
      o_alloc = '0;
      line_push = '0;
      last_set = 1'b0;
      next = next_r;
      base = base_r;
      base_up_nxt = base_up_r;
      base_down_nxt = base_down_r;
      removed = '0;
        waiting = 1'b0;
      if (i_lane_count != '0 && i_lanes[0].single) begin
        removed = passed[0];
        waiting = 1'b1;
        waiting_lane = 1'b0;
      end
    end

    // the horizon closes windows while nothing waits before this stage
    if (i_idle && i_lane_count == '0) begin
      removed = horizon_passed;
    end

    next_nxt = next;
    base_nxt = base;
  end

  // Credits given back by each moved single: its own passed windows, its
  // losses, and the early credits if it is the first live one. Windows closed
  // ahead of their single, and those that the hold closes, are counted apart.
  always_comb begin
    logic [CREDIT_W-1:0] hold_total;
    logic [1:0][4:0] ahead_all;
    logic [1:0][4:0] ahead_hold;
    logic [CREDIT_W-1:0] pool_deferred;
    logic first_early;
    logic second_early;

    ahead_all = '0;
    ahead_hold = '0;
    hold_total = '0;
    for (int t = 0; t < 2; t++) begin
      logic [4:0] ahead;
      ahead = '0;
      if (i_idle && i_lane_count == '0)
        ahead = i_close_all[t] ? horizon_list_count[t] : horizon_live_count[t];
      else if (waiting) ahead = i_close_all[t] ? lane_list_count[t] : own_count[waiting_lane][t];
      ahead_all[t] = ahead;
      if (i_close_all[t]) begin
        ahead_hold[t] = ahead;
        hold_total = hold_total + CREDIT_W'(list_live_count[t]) + CREDIT_W'(line_count[t]);
      end
    end

    // the early credits go with the first live single that moves
    first_early = live[0] || (live[1] && !place[0]);
    second_early = live[1] && place[0] && !live[0];
    pool_deferred = pool + deferred;

    pool_base_nxt = pool + hold_total;
    pool_passed_nxt = '0;
    pool_lost_nxt = '0;
    pool_ahead_nxt = ahead_hold;
    deferred_base_nxt = deferred;
    deferred_passed_nxt = '0;
    deferred_lost_nxt = '0;
    early_base_nxt = (first_early || second_early) ? '0 : early;
    early_ahead_nxt = ahead_all;

    if (place == 2'b11) begin
      pool_base_nxt = pool_deferred - CREDIT_W'(opened_count) + (first_early ? early : '0);
      pool_passed_nxt = live[0] ? own_count[0] : '0;
      pool_lost_nxt = live[0] ? lost[0] : '0;
      deferred_base_nxt = second_early ? early : '0;
      deferred_passed_nxt = live[1] ? own_count[1] : '0;
      deferred_lost_nxt = live[1] ? lost[1] : '0;
    end else if (place != '0) begin
      pool_base_nxt = pool_deferred - CREDIT_W'(opened_count);
      deferred_base_nxt = first_early ? early : '0;
      deferred_passed_nxt = live[0] ? own_count[0] : live[1] ? own_count[1] : '0;
      deferred_lost_nxt = live[0] ? lost[0] : live[1] ? lost[1] : '0;
    end
  end

  // window updates and closes; the lists lose the windows passed at their heads
  logic [1:0][LOOK-1:0] closing;
  window_t scored[2][LOOK];

  always_comb begin
    logic [1:0][LOOK-1:0] dead;
    logic [1:0][LOOK-1:0] shift;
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
        logic [LANES-1:0] take;
        logic [LANES-1:0] wins;
        logic first_better;
        logic second_better;
        logic second_beats_first;
        score = work[t][i].score;
        died  = 1'b0;
        // the sum compares do not wait for the keep decision
        first_better = pass[0][t][i] &&
            (!score.best_valid || above(16'(sum[0][t][i]), 16'(score.best_sum)));
        second_better = pass[1][t][i] &&
            (!score.best_valid || above(16'(sum[1][t][i]), 16'(score.best_sum)));
        second_beats_first = pass[1][t][i] && above(16'(sum[1][t][i]), 16'(sum[0][t][i]));
        for (int l = 0; l < LANES; l++) begin
          take[l] = live[l] && kept[l][t][i];
          if (live[l] && covered[l][t][i] && !kept[l][t][i]) died = 1'b1;
        end
        wins[0] = take[0] && first_better;
        wins[1] = take[1] && (wins[0] ? second_beats_first : second_better);
        score.mult = mult_add(score.mult, {1'b0, take[0]} + {1'b0, take[1]});
        scored[t][i].taken = work[t][i].taken + TAKEN_W'(take[0]) + TAKEN_W'(take[1]);
        if (wins[1]) begin
          score.best_valid = 1'b1;
          score.best_sum = sum[1][t][i];
          score.best = i_lanes[1].seq;
        end else if (wins[0]) begin
          score.best_valid = 1'b1;
          score.best_sum = sum[0][t][i];
          score.best = i_lanes[0].seq;
        end
        scored[t][i].opener = work[t][i].opener;
        scored[t][i].score = score;
        dead[t][i] = (work_valid[t][i] && !work_live[t][i]) || died;
        closing[t][i] = work_live[t][i] && (died || removed[t][i]);
      end

      // A full epoch hold closes every window of the old tag. The windows just
      // taken from the line are still counted in it, where the flush drops them.
      if (i_close_all[t]) begin
        if (i_lane_count != '0 && i_lanes[0].single) closed_passed_nxt[t] = passed[0][t] & list_live[t];
        if (i_idle && i_lane_count == '0) closed_passed_nxt[t] = horizon_passed[t] & list_live[t];
        closed_count_nxt = closed_count_nxt + CREDIT_W'(list_live_count[t]) +
            CREDIT_W'(line_count[t]);
        closing[t] = list_live[t];
      end

      // the removed windows are a prefix, so the shift is where it ends
      for (int k = 0; k < LOOK; k++) begin
        shift[t][k] = (k == 0 || removed[t][(k+LOOK-1)%LOOK]) && !removed[t][k];
      end
      for (int p = 0; p < LOOK; p++) begin
        for (int k = 0; k < LOOK - p; k++) begin
          if (shift[t][k]) begin
            list_nxt[t][p] = scored[t][p+k];
            list_valid_nxt[t][p] = work_valid[t][p+k] && !i_close_all[t];
            list_dead_nxt[t][p] = dead[t][p+k];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_valid_r <= '0;
      horizon_r <= '0;
      base_r <= '0;
      base_up_r <= (TIME_W - NEAR_W)'(1);
      base_down_r <= '1;
      pool_base_r <= CREDIT_W'(DELAY_CREDITS);
      pool_passed_r <= '0;
      pool_lost_r <= '0;
      pool_ahead_r <= '0;
      deferred_base_r <= '0;
      deferred_passed_r <= '0;
      deferred_lost_r <= '0;
      early_base_r <= '0;
      early_ahead_r <= '0;
      next_r <= '0;
      closed_count_r <= '0;
      closed_passed_r <= '0;
      o_close <= '0;
      o_close_all <= '0;
    end else begin
      list_valid_r <= list_valid_nxt;
      horizon_r <= i_horizon;
      base_r <= base_nxt;
      base_up_r <= base_up_nxt;
      base_down_r <= base_down_nxt;
      pool_base_r <= pool_base_nxt;
      pool_passed_r <= pool_passed_nxt;
      pool_lost_r <= pool_lost_nxt;
      pool_ahead_r <= pool_ahead_nxt;
      deferred_base_r <= deferred_base_nxt;
      deferred_passed_r <= deferred_passed_nxt;
      deferred_lost_r <= deferred_lost_nxt;
      early_base_r <= early_base_nxt;
      early_ahead_r <= early_ahead_nxt;
      next_r <= next_nxt;
      closed_count_r <= closed_count_nxt;
      closed_passed_r <= closed_passed_nxt;
      o_close <= closing;
      o_close_all <= i_close_all;
    end
  end

  // a window's close reaches its slot a clock later, with the next single
  always_ff @(posedge i_clk) begin
    list_r <= list_nxt;
    list_dead_r <= list_dead_nxt;
    o_release <= next_nxt;
    for (int t = 0; t < 2; t++) begin
      for (int i = 0; i < LOOK; i++) begin
        o_close_state[t][i].id <= work[t][i].opener.partner.id;
        o_close_state[t][i].mult <= scored[t][i].score.mult;
        o_close_state[t][i].best_valid <= scored[t][i].score.best_valid;
        o_close_state[t][i].best <= scored[t][i].score.best;
      end
    end
  end

  // matched lanes, with the windows that they saw
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_valid <= 1'b0;
    else if (o_pop != '0) o_valid <= 1'b1;
    else if (i_advance) o_valid <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (o_pop != '0) begin
      o_entries <= entries;
      o_single <= live;
      o_token <= token;
      o_window_full <= window_full;
      o_delay_full <= delay_full;
      for (int l = 0; l < LANES; l++) begin
        o_kept[l]   <= live[l] ? kept[l] : '0;
        o_sector[l] <= i_lanes[l].entry.sector;
        o_energy[l] <= i_lanes[l].entry.energy;
      end
      for (int t = 0; t < 2; t++) begin
        for (int i = 0; i < LOOK; i++) o_windows[t][i] <= work[t][i].opener.partner;
      end
      o_next <= next_nxt;
      o_last <= last_set;
      o_time <= last_time;
    end
  end

  assign o_line_empty[0] = list_live[0] == '0 && line_count[0] == '0;
  assign o_line_empty[1] = list_live[1] == '0 && line_count[1] == '0;
  // windows that the waiting single or the horizon closed are not counted
  assign o_closed_count = closed_count_r - CREDIT_W'(ones(
      16'(closed_passed_r[0])
  )) - CREDIT_W'(ones(
      16'(closed_passed_r[1])
  ));

`ifndef SYNTHESIS
  logic [CREDIT_W-1:0] open_count;
  assign open_count = CREDIT_W'(list_live_count[0]) + CREDIT_W'(list_live_count[1]) +
      CREDIT_W'(line_count[0]) + CREDIT_W'(line_count[1]);

  // every credit is open, pooled, deferred or early
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      open_count + pool + deferred + early == CREDIT_W'(DELAY_CREDITS));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      open_count <= CREDIT_W'(DELAY_CREDITS) && pool <= CREDIT_W'(DELAY_CREDITS) &&
      deferred <= CREDIT_W'(DELAY_CREDITS) && early <= CREDIT_W'(DELAY_CREDITS));

  // an opener takes a credit that the single before it did not give back
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (CREDIT_W + 1)'(opened_count) <=
      {1'b0, pool} + ((place == 2'b11) ? {1'b0, deferred} : '0));

  // the lanes move in order and a popped lane was there
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      3'(o_pop) <= i_lane_count && o_pop != 2'd3);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc[1] |-> o_alloc[0]);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_alloc & ~i_free_found) == '0);

  // each list stays packed
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((list_valid_r[0] + 1'b1) & list_valid_r[0]) == '0 &&
      ((list_valid_r[1] + 1'b1) & list_valid_r[1]) == '0);

  // windows leave in start order within a tag
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((removed[0] + 1'b1) & removed[0]) == '0 && ((removed[1] + 1'b1) & removed[1]) == '0);

  // a delayed window takes at most OPEN_MAX live singles, none once full
  for (genvar t = 0; t < 2; t++) begin : g_full
    for (genvar i = 0; i < LOOK; i++) begin : g_window
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          list_valid_r[t][i] |-> list_r[t][i].taken <= TAKEN_W'(OPEN_MAX));

      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          list_valid_r[t][i] && list_r[t][i].taken == TAKEN_W'(OPEN_MAX) |->
          !kept[0][t][i] && !kept[1][t][i]);
    end
  end

  // the windows that a lane leaves out fit its loss count
  for (genvar l = 0; l < LANES; l++) begin : g_lost
    assert property (@(posedge i_clk) disable iff (!i_rst_n) live[l] |-> lost[l] < 5'd15);
  end

  // the second lane never matches after the first lost windows
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live[1] |-> !live[0] || lost[0] == '0);

  // a dropped single closes nothing
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      waiting |-> i_lanes[waiting_lane].single);

  // the hold counts as closed the windows whose credits it gave to the pool, not
  // those passed in its clock, whose credits count as early
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_close_all != '0 |->
      o_closed_count == closed_count_r - CREDIT_W'(pool_ahead_r[0]) - CREDIT_W'(pool_ahead_r[1]));
`endif

endmodule
