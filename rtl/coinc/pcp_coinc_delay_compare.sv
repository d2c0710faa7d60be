module pcp_coinc_delay_compare
  import pcp_pkg::*;
  import pcp_coinc_pkg::*;
(
    input  pairing_t                                    i_settings      [     2],
    input  match_t                                      i_lanes         [ LANES],
    input  window_t                                     i_list          [     2] [LOOK],
    input  logic     [          1:0][       LOOK-1:0]   i_list_valid,
    input  logic     [          1:0][       LOOK-1:0]   i_list_dead,
    input  opener_t                                     i_line_head     [     2] [   2],
    input  logic     [          1:0][            1:0]   i_line_ready,
    input  time_t                                       i_base,
    input  logic     [TIME_W-NEAR_W-1:0]                i_base_up,
    input  logic     [TIME_W-NEAR_W-1:0]                i_base_down,
    input  time_t                                       i_horizon,
    output logic     [          1:0][            1:0]   o_line_pop,
    output window_t                                     o_work          [     2] [LOOK],
    output logic     [          1:0][       LOOK-1:0]   o_work_valid,
    output logic     [          1:0][       LOOK-1:0]   o_work_live,
    output logic     [    LANES-1:0][1:0][LOOK-1:0]     o_covered,
    output logic     [    LANES-1:0][1:0][LOOK-1:0]     o_passed,
    output logic     [    LANES-1:0][1:0][LOOK-1:0]     o_pass,
    output logic     [    LANES-1:0][1:0][LOOK-1:0]     o_kept,
    output sum_t                                        o_sum           [ LANES] [   2][LOOK],
    output logic     [    LANES-1:0][            4:0]   o_lost,
    output logic     [          1:0][       LOOK-1:0]   o_horizon_passed,
    output logic     [    LANES-1:0][            1:0]   o_head_started,
    output logic     [          1:0]                    o_first_started,
    output logic                                        o_opened_reached,
    output start_t                                      o_opened_start  [ LANES],
    output logic     [TIME_W-NEAR_W-1:0]                o_stamp_up      [ LANES],
    output logic     [TIME_W-NEAR_W-1:0]                o_stamp_down    [ LANES]
);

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

  // Refill from the line heads, so a window pushed in one clock is matched in
  // the next. The list is packed, so its first two gaps follow from the valid
  // bits next to them.
  always_comb begin
    o_work = i_list;
    o_work_valid = i_list_valid;
    for (int t = 0; t < 2; t++) begin
      logic [1:0] ready;
      ready = i_line_ready[t];
      for (int i = 0; i < LOOK; i++) begin
        logic first_gap;
        logic second_gap;
        first_gap = !i_list_valid[t][i] && (i == 0 || i_list_valid[t][(i+LOOK-1)%LOOK]);
        second_gap = i > 0 && !i_list_valid[t][(i+LOOK-1)%LOOK] &&
            (i == 1 || i_list_valid[t][(i+LOOK-2)%LOOK]);
        if (first_gap && ready[0]) begin
          o_work[t][i] = '0;
          o_work[t][i].opener = i_line_head[t][0];
          o_work_valid[t][i] = 1'b1;
        end
        if (second_gap && ready[1]) begin
          o_work[t][i] = '0;
          o_work[t][i].opener = i_line_head[t][1];
          o_work_valid[t][i] = 1'b1;
        end
      end
      o_line_pop[t] = {1'b0, ready[0] && !i_list_valid[t][LOOK-1]} +
          {1'b0, ready[1] && !i_list_valid[t][LOOK-2]};
    end
    // refilled positions are never dead
    o_work_live = o_work_valid & ~(i_list_valid & i_list_dead);
  end

  // each lane and the horizon against every window
  logic [LANES-1:0][1:0] span;
  start_t point[LANES];
  logic [1:0] horizon_span;
  logic [LANES-1:0][1:0][LOOK-1:0] covered;

  always_comb begin
    horizon_span = span_class(i_horizon, i_base);
    for (int t = 0; t < 2; t++) begin
      for (int i = 0; i < LOOK; i++) begin
        o_horizon_passed[t][i] = o_work_valid[t][i] &&
            relation(horizon_span, i_horizon[START_W-1:0], o_work[t][i].opener.start,
                     i_settings[t].window) == 2'b10;
      end
    end
    // A lane is near when its high bits are those of the base or one step from
    // them. Equal compares are shorter than the subtract that the horizon takes.
    for (int l = 0; l < LANES; l++) begin
      logic [TIME_W-NEAR_W-1:0] high;
      high = i_lanes[l].entry.stamp[TIME_W-1:NEAR_W];
      span[l] = {1'b0, high != i_base[TIME_W-1:NEAR_W] && high != i_base_up && high != i_base_down};
      o_stamp_up[l] = high + 1'b1;
      o_stamp_down[l] = high - 1'b1;
      point[l] = i_lanes[l].entry.stamp[START_W-1:0];
      for (int t = 0; t < 2; t++) begin
        for (int i = 0; i < LOOK; i++) begin
          logic [1:0] found;
          found = relation(span[l], point[l], o_work[t][i].opener.start, i_settings[t].window);
          covered[l][t][i] = o_work_live[t][i] && found[0];
          o_passed[l][t][i] = o_work_valid[t][i] && found[1];
          o_pass[l][t][i] = pass_bit(i_settings[t].fov_mask, o_work[t][i].opener.partner.sector,
                                     i_lanes[l].entry.sector);
          o_sum[l][t][i] = energy_sum(o_work[t][i].opener.partner.energy, i_lanes[l].entry.energy);
        end
        o_head_started[l][t] = relation(
            span[l], point[l], i_line_head[t][o_line_pop[t]!='0].start, '0
        ) != 2'b00;
      end
      o_opened_start[l] = point[l] + START_W'(i_settings[i_lanes[l].entry.tag].delay);
    end
    o_covered = covered;
  end

  // Lane 0 against the earliest window of each tag, for the stall of lane 1.
  // The list head and the line head are read before the refill, so these stay
  // off the path through the list count.
  always_comb begin
    for (int t = 0; t < 2; t++) begin
      start_t first;
      logic   present;
      first   = i_list_valid[t][0] ? i_list[t][0].opener.start : i_line_head[t][0].start;
      present = i_list_valid[t][0] || i_line_ready[t][0];
      o_first_started[t] = present && relation(span[0], point[0], first, '0) != 2'b00;
    end
    o_opened_reached = relation(span[1], point[1], o_opened_start[0], '0) != 2'b00;
  end

  // Past OPEN_MAX windows, the ones that start earliest stay. A window that
  // holds OPEN_MAX live singles is left out first. Refilled windows hold none,
  // so the full bits come from the list registers.
  logic [1:0][LOOK-1:0][LOOK-1:0] starts_before;
  logic [1:0][LOOK-1:0] full;

  always_comb begin
    logic [LOOK-1:0] own_before;
    logic [LANES-1:0][4:0] count;
    logic [LANES-1:0][4:0] total;
    logic [LANES-1:0] overflow;
    logic [LANES-1:0][1:0][LOOK-1:0] open_in;
    own_before = '0;
    for (int t = 0; t < 2; t++) begin
      for (int i = 0; i < LOOK; i++) begin
        full[t][i] = i_list_valid[t][i] && i_list[t][i].taken == TAKEN_W'(OPEN_MAX);
      end
    end
    for (int t = 0; t < 2; t++) begin
      for (int i = 0; i < LOOK; i++) begin
        for (int j = 0; j < LOOK; j++) begin
          start_t diff;
          diff = start_sub(o_work[t][i].opener.start, o_work[1-t][j].opener.start);
          starts_before[t][i][j] = (!diff[START_W-1] && diff != '0) ||
              (diff == '0 &&
               seq_before(o_work[1-t][j].opener.partner.seq, o_work[t][i].opener.partner.seq));
        end
      end
    end
    // the order by start and opener is total, so exactly OPEN_MAX stay
    for (int l = 0; l < LANES; l++) open_in[l] = covered[l] & ~full;
    o_kept = open_in;
    for (int l = 0; l < LANES; l++) begin
      count[l] = ones(16'(open_in[l][0])) + ones(16'(open_in[l][1]));
      total[l] = ones(16'(covered[l][0])) + ones(16'(covered[l][1]));
      overflow[l] = count[l] > 5'(OPEN_MAX);
      o_lost[l] = total[l] - (overflow[l] ? 5'(OPEN_MAX) : count[l]);
      for (int t = 0; t < 2; t++) begin
        for (int i = 0; i < LOOK; i++) begin
          for (int j = 0; j < LOOK; j++) own_before[j] = (j < i) && open_in[l][t][j];
          if (overflow[l] && ones(
                  16'(own_before)
              ) + ones(
                  16'(open_in[l][1-t] & starts_before[t][i])
              ) >= 5'(OPEN_MAX))
            o_kept[l][t][i] = 1'b0;
        end
      end
    end
  end

endmodule
