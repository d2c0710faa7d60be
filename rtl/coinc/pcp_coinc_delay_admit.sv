module pcp_coinc_delay_admit
  import pcp_pkg::*;
  import pcp_coinc_pkg::*;
#(
    parameter int unsigned DELAY_CREDITS = 64,
    localparam int unsigned LINE_CW = $clog2((1 << $clog2(DELAY_CREDITS)) + 1)
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  match_t                                 i_lanes        [LANES],
    input  hand_extra_t                            i_extra        [LANES],
    input  logic         [               2:0]      i_lane_count,
    output logic         [               1:0]      o_pop,
    input  logic                                   i_idle,
    input  time_t                                  i_horizon,
    input  logic         [               1:0]      i_close_all,
    input  logic                                   i_advance,
    // lines
    input  opener_t                                i_head         [    2][2],
    input  logic         [               1:0][1:0] i_head_valid,
    input  opener_t                                i_third        [    2],
    input  logic         [               1:0]      i_third_valid,
    input  logic         [       LINE_CW-1:0]      i_line_count   [    2],
    input  logic         [               1:0]      i_free_count   [    2],
    output logic         [               1:0]      o_load_count   [    2],
    output logic         [               1:0]      o_load_first,
    output logic         [               1:0][1:0] o_sweep,
    output logic         [               1:0][1:0] o_push,
    output opener_t                                o_push_data    [    2][2],
    output logic         [TIME_W-1:START_W-2]      o_base,
    output logic         [   HIGH_PART_W-1:0]      o_base_up,
    input  logic         [               1:0]      i_list_open,
    // delay-line slots
    input  line_id_t                               i_free_id      [    2],
    input  logic         [               1:0]      i_free_found,
    output logic         [               1:0]      o_alloc,
    output logic         [               1:0]      o_alloc_tag,
    output crystal_t                               o_alloc_crystal[    2],
    output logic         [         TOF_W-1:0]      o_alloc_start  [    2],
    output logic         [               1:0][1:0] o_line_close,
    output line_id_t                               o_line_close_id[    2][2],
    // credits
    input  logic         [      CREDIT_W-1:0]      i_return_closed[    2],
    input  logic         [      CREDIT_W-1:0]      i_return_extra [    2],
    input  logic         [       PLACE_W-1:0]      i_return_place [    2],
    input  logic         [      CREDIT_W-1:0]      i_hold_return,
    output logic         [      CREDIT_W-1:0]      o_pool,
    output logic         [      CREDIT_W-1:0]      o_held,
    // to the compare stage
    output delay_lane_t                            o_lanes        [LANES],
    output delay_group_t                           o_group,
    output seq_t                                   o_next
);

  logic [CREDIT_W-1:0] pool_r, pool_nxt;
  logic [CREDIT_W-1:0] held_r  [1<<PLACE_W];
  logic [CREDIT_W-1:0] held_nxt[1<<PLACE_W];
  logic [PLACE_W-1:0] place_r, place_nxt;
  seq_t next_r, next_nxt;
  time_t base_r, base_nxt;
  logic [HIGH_PART_W-1:0] base_up_r, base_up_nxt;
  delay_lane_t  lanes_nxt [LANES];
  delay_group_t group_nxt;

  assign o_base = base_r[TIME_W-1:START_W-2];
  assign o_base_up = base_up_r;

  // The horizon against the base, a clock late, so that no subtraction
  // follows the base. It is used only while the base has not moved since.
  time_t horizon_r;
  logic [HIGH_PART_W-1:0] horizon_up_r;
  logic horizon_before_r;
  logic horizon_far_r;
  logic base_moved_r;

  always_ff @(posedge i_clk) begin
    time_t diff;
    diff = time_sub(i_horizon, base_r);
    horizon_r <= i_horizon;
    horizon_up_r <= i_horizon[TIME_W-1:START_W] + 1'b1;
    horizon_before_r <= diff[TIME_W-1];
    horizon_far_r <= diff[TIME_W-2:GAP_W] != '0;
  end

  // A lane less than 2^GAP_W after the base lies less than 2^(START_W - 2)
  // after it, and so do the heads, so the low bits place the lane against
  // them. A far lane has passed them all.
  logic [LANES-1:0] present;
  logic [LANES-1:0] live;
  logic [LANES-1:0] single;
  logic [LANES-1:0] far;
  logic [LANES-1:0][1:0][2:0] started;
  logic [1:0][1:0] passed;
  logic [1:0][1:0] horizon_passed;
  logic [1:0][1:0] lane_sweep;
  logic sweeping;
  logic [1:0] block0;
  logic [1:0] block1;
  logic go;
  logic horizon_lane;
  logic [1:0] base_top_up;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      present[l] = i_lane_count > 3'(l);
      live[l] = i_lanes[l].single;
      single[l] = i_lanes[l].single || i_lanes[l].dropped;
    end
    base_top_up = base_r[START_W-1:START_W-2] + 1'b1;
    // The stall and the hold gate the results at the end, off the lane paths.
    go = i_advance && i_close_all == '0;
    horizon_lane = i_lane_count == '0 && i_idle && !base_moved_r && !horizon_before_r;
    far[0] = &i_extra[0].gap;
    far[1] = (live[0] && far[0]) || &i_extra[1].gap;
    for (int t = 0; t < 2; t++) begin
      for (int h = 0; h < 2; h++) begin
        for (int l = 0; l < LANES; l++) begin
          start_t point;
          point = i_lanes[l].entry.stamp[START_W-1:0];
          started[l][t][h] = i_head_valid[t][h] &&
              (far[l] || near_at_least(point, i_head[t][h].start, base_top_up));
          if (l == 0)
            passed[t][h] = far[l] || !near_at_least(i_head[t][h].finish, point, base_top_up);
        end
        horizon_passed[t][h] = i_head_valid[t][h] &&
            (horizon_far_r ||
             !near_at_least(i_head[t][h].finish, horizon_r[START_W-1:0], base_top_up));
      end
      for (int l = 0; l < LANES; l++) begin
        started[l][t][2] = i_third_valid[t] &&
            (far[l] ||
             near_at_least(i_lanes[l].entry.stamp[START_W-1:0], i_third[t].start, base_top_up));
      end
    end

    // The heads that the live single in lane 0, or the horizon, has passed are
    // closed in their line, the next ones are loaded into free slots, and a
    // lane waits while the first head left in the line has started.
    sweeping = present[0] && live[0];
    for (int t = 0; t < 2; t++) begin
      logic [1:0] gone;
      logic [1:0] left;
      logic [1:0] room;
      logic [1:0] first;
      logic [1:0] loads;
      if (sweeping) gone = {started[0][t][1] && passed[t][1], started[0][t][0] && passed[t][0]};
      else if (horizon_lane) gone = horizon_passed[t];
      else gone = '0;
      first = gone[0] ? (gone[1] ? 2'd2 : 2'd1) : 2'd0;
      lane_sweep[t] = go ? {first == 2'd2, first != 2'd0} : 2'b00;
      left = {1'b0, i_head_valid[t][0]} + {1'b0, i_head_valid[t][1]} - first;
      room = 2'd2 - first;
      if (i_free_count[t] < left && i_free_count[t] < room) loads = i_free_count[t];
      else if (left < room) loads = left;
      else loads = room;
      o_load_count[t] = loads;
      if (!go) o_load_count[t] = '0;
      o_load_first[t] = first[0];
      block0[t] = started[0][t][first+loads];
      block1[t] = started[1][t][first+loads];
    end
  end

  // credits that the lanes may take: the pool and those held back to their places
  // The credits that the resolve stage gave back in the clock before wait in
  // registers and count with the held ones, so no adder follows that stage.
  logic [CREDIT_W-1:0] returned_r[2];
  logic [CREDIT_W-1:0] returned_extra_r[2];
  logic [PLACE_W-1:0] returned_place_r[2];
  logic [CREDIT_W-1:0] held[1<<PLACE_W];
  logic avail_first;
  logic avail_one;
  logic avail_two;
  logic [CREDIT_W-1:0] held_first;
  logic [CREDIT_W-1:0] held_second;
  logic [CREDIT_W-1:0] terms[7];
  logic [6:0] some;
  logic [6:0] more;

  always_comb begin
    logic first_returned;
    for (int p = 0; p < (1 << PLACE_W); p++) begin
      held[p] = held_r[p];
      for (int k = 0; k < 2; k++) begin
        if (returned_place_r[k] == PLACE_W'(p))
          held[p] = held[p] + returned_r[k] + returned_extra_r[k];
      end
    end
    held_first = held[place_r];
    held_second = held[place_r+1'b1];
    first_returned = 1'b0;
    for (int k = 0; k < 2; k++) begin
      if (returned_place_r[k] == place_r && (returned_r[k] != '0 || returned_extra_r[k] != '0))
        first_returned = 1'b1;
    end
    avail_first = pool_r != '0 || held_r[place_r] != '0 || first_returned;
    // lane 1 sees its own place too; whether one or two credits are left is
    // found from flags of the terms, without adding them
    for (int k = 0; k < 2; k++) begin
      logic at_first;
      logic at_second;
      at_first = returned_place_r[k] == place_r;
      at_second = single[0] && returned_place_r[k] == place_r + 1'b1;
      terms[3+2*k] = (at_first || at_second) ? returned_r[k] : '0;
      terms[4+2*k] = (at_first || at_second) ? returned_extra_r[k] : '0;
    end
    terms[0] = pool_r;
    terms[1] = held_r[place_r];
    terms[2] = single[0] ? held_r[place_r+1'b1] : '0;
    for (int k = 0; k < 7; k++) begin
      some[k] = terms[k] != '0;
      more[k] = terms[k] > CREDIT_W'(1);
    end
    avail_one = some != '0;
    avail_two = more != '0 || two_set(32'(some));
  end

  // lanes in order
  logic [LANES-1:0] move;
  logic [LANES-1:0] opens;
  logic both_tags;
  logic [1:0] places;

  always_comb begin
    logic wait0;
    logic wait1;
    both_tags = (i_list_open[0] || i_line_count[0] != '0) && (i_list_open[1] || i_line_count[1] != '0);

    wait0 = live[0] && (block0 != '0 || !i_free_found[0]);
    move[0] = present[0] && !wait0;
    opens[0] = move[0] && live[0] && avail_first;

    wait1 = both_tags || (live[1] &&
        (block1 != '0 || !i_free_found[1] || (opens[0] && i_extra[1].reach)));
    move[1] = move[0] && present[1] && !wait1;
    opens[1] = move[1] && live[1] && (opens[0] ? avail_two : avail_one);

    places = {1'b0, move[0] && single[0]} + {1'b0, move[1] && single[1]};
  end

  assign o_pop   = go ? {1'b0, move[0]} + {1'b0, move[1]} : 2'd0;

  assign o_sweep = lane_sweep;

  // Openers take their slot and credit and enter their tag's line. The data
  // of each write is chosen by whether lane 0 opens, so only the write enables
  // wait for lane 1.
  opener_t opener[LANES];

  always_comb begin
    logic [1:0] first_tag;
    for (int l = 0; l < LANES; l++) begin
      opener[l].start = i_extra[l].start;
      opener[l].finish = i_extra[l].finish;
      opener[l].partner.id = i_free_id[l==1&&opens[0]];
      opener[l].partner.seq = i_lanes[l].seq;
      opener[l].partner.sector = i_lanes[l].entry.sector;
      opener[l].partner.energy = i_lanes[l].entry.energy;
    end
    first_tag = opens[0] ? (i_lanes[0].entry.tag ? 2'b10 : 2'b01) : 2'b00;
    o_push = '0;
    for (int t = 0; t < 2; t++) begin
      o_push_data[t][0] = first_tag[t] ? opener[0] : opener[1];
      o_push_data[t][1] = opener[1];
      if (first_tag[t]) o_push[t][0] = 1'b1;
      if (opens[1] && i_lanes[1].entry.tag == t[0]) o_push[t][first_tag[t]] = 1'b1;
    end
    o_alloc = {opens[0] && opens[1], opens[0] || opens[1]};
    o_alloc_tag[0] = opens[0] ? i_lanes[0].entry.tag : i_lanes[1].entry.tag;
    o_alloc_tag[1] = i_lanes[1].entry.tag;
    o_alloc_crystal[0] = opens[0] ? i_lanes[0].entry.crystal : i_lanes[1].entry.crystal;
    o_alloc_crystal[1] = i_lanes[1].entry.crystal;
    o_alloc_start[0] = opens[0] ? i_extra[0].start[TOF_W-1:0] : i_extra[1].start[TOF_W-1:0];
    o_alloc_start[1] = i_extra[1].start[TOF_W-1:0];
    if (!go) begin
      o_push  = '0;
      o_alloc = '0;
    end
  end

  // the high part of each lane plus one, for the compare stage and the loader
  logic [HIGH_PART_W-1:0] stamp_up[LANES];

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      stamp_up[l] = i_lanes[l].entry.stamp[TIME_W-1:START_W] + 1'b1;
    end
  end

  // the lanes as they enter the compare stage
  always_comb begin
    logic [2:0] swept;
    logic [PLACE_W-1:0] place;
    swept = 3'(o_sweep[0][0]) + 3'(o_sweep[0][1]) + 3'(o_sweep[1][0]) + 3'(o_sweep[1][1]);
    place = place_r;
    next_nxt = next_r;
    base_nxt = base_r;
    base_up_nxt = base_up_r;
    group_nxt = '0;
    group_nxt.stamp = o_group.stamp;
    for (int l = 0; l < LANES; l++) begin
      match_t   lane;
      arrival_t arrival;
      token_t   token_body;
      lane = i_lanes[l];
      arrival = '0;
      token_body = '0;
      lanes_nxt[l] = '0;
      lanes_nxt[l].kind = LANE_NONE;
      lanes_nxt[l].entry.kind = lane.entry.kind;
      lanes_nxt[l].entry.tag = lane.entry.tag;
      lanes_nxt[l].entry.stamp = lane.entry.stamp;
      lanes_nxt[l].entry.seq = lane.seq;
      lanes_nxt[l].up = stamp_up[l];
      lanes_nxt[l].sector = lane.entry.sector;
      lanes_nxt[l].energy = lane.entry.energy;
      lanes_nxt[l].place = place;
      if (l == 0) lanes_nxt[l].swept = swept;
      if (move[l]) begin
        lanes_nxt[l].full = lane.full;
        if (lane.single) begin
          lanes_nxt[l].kind = LANE_LIVE;
          lanes_nxt[l].refused = !opens[l];
          arrival.crystal = lane.entry.crystal;
          arrival.prompt = lane.partners;
          arrival.prompt_pass = lane.pass;
          arrival.prompt_seq = lane.partner_seq;
          lanes_nxt[l].entry.body = ENTRY_BODY_W'(arrival);
          next_nxt = lane.seq + 1'b1;
          base_nxt = lane.entry.stamp;
          base_up_nxt = stamp_up[l];
          group_nxt.last = 1'b1;
          group_nxt.stamp = lane.entry.stamp;
        end else if (lane.dropped) begin
          lanes_nxt[l].kind = LANE_DROPPED;
        end else begin
          lanes_nxt[l].kind = LANE_TOKEN;
          token_body.flag = lane.entry.flag;
          token_body.sector = lane.entry.sector;
          token_body.code = lane.entry.code;
          token_body.value = lane.entry.value;
          lanes_nxt[l].entry.body = ENTRY_BODY_W'(token_body);
          next_nxt = lane.seq;
        end
      end else if (present[l] && live[l] && (l == 0 || move[0])) begin
        lanes_nxt[l].kind = LANE_PROBE;
      end
      if (single[l]) place = place + 1'b1;
    end
    // the horizon follows the lanes that move, in the first free lane
    if (horizon_lane && !move[1]) begin
      lanes_nxt[move[0]] = '0;
      lanes_nxt[move[0]].kind = LANE_HORIZON;
      lanes_nxt[move[0]].entry.stamp = horizon_r;
      lanes_nxt[move[0]].up = horizon_up_r;
      lanes_nxt[0].swept = swept;
    end
    group_nxt.next = next_nxt;
  end

  // Credits. A credit given back by a single at place p joins the pool once
  // place p + RETURN_PLACES is reached, so the held counts are kept by place.
  // The sums for each number of places are formed from registers, and the
  // lanes only select among them.
  always_comb begin
    logic [CREDIT_W-1:0] sum[3];
    logic [CREDIT_W-1:0] less_one[3];
    logic [CREDIT_W-1:0] less_two[3];
    logic [1:0] taken;
    logic [PLACE_W-1:0] second;
    sum[0] = pool_r + i_hold_return;
    sum[1] = sum[0] + held_first;
    sum[2] = sum[1] + held_second;
    taken  = {1'b0, opens[0]} + {1'b0, opens[1]};
    // every choice is formed ahead, and the lanes select one
    for (int k = 0; k < 3; k++) begin
      less_one[k] = sum[k] - CREDIT_W'(1);
      less_two[k] = sum[k] - CREDIT_W'(2);
    end
    if (!go) pool_nxt = sum[0];
    else if (taken == 2'd2) pool_nxt = less_two[places];
    else if (taken == 2'd1) pool_nxt = less_one[places];
    else pool_nxt = sum[places];
    second = place_r + 1'b1;
    for (int p = 0; p < (1 << PLACE_W); p++) begin
      if (go && ((places != '0 && PLACE_W'(p) == place_r) ||
                 (places == 2'd2 && PLACE_W'(p) == second)))
        held_nxt[p] = '0;
      else held_nxt[p] = held[p];
    end
    place_nxt = go ? place_r + PLACE_W'(places) : place_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pool_r <= CREDIT_W'(DELAY_CREDITS);
      held_r <= '{default: '0};
      returned_r <= '{default: '0};
      returned_extra_r <= '{default: '0};
      returned_place_r <= '{default: '0};
      place_r <= '0;
      next_r <= '0;
      base_r <= '0;
      base_up_r <= HIGH_PART_W'(1);
      base_moved_r <= 1'b0;
      o_line_close <= '0;
      for (int l = 0; l < LANES; l++) o_lanes[l] <= '0;
      o_group <= '0;
    end else begin
      pool_r <= pool_nxt;
      held_r <= held_nxt;
      for (int k = 0; k < 2; k++) begin
        returned_r[k] <= i_return_closed[k];
        returned_extra_r[k] <= i_return_extra[k];
        returned_place_r[k] <= i_return_place[k] + PLACE_W'(RETURN_PLACES);
      end
      place_r <= place_nxt;
      o_line_close <= o_sweep;
      base_moved_r <= go && ((move[0] && live[0]) || (move[1] && live[1]));
      if (go) begin
        next_r <= next_nxt;
        base_r <= base_nxt;
        base_up_r <= base_up_nxt;
      end
      if (i_advance) begin
        if (go) begin
          o_lanes <= lanes_nxt;
          o_group <= group_nxt;
        end else begin
          for (int l = 0; l < LANES; l++) o_lanes[l] <= '0;
          o_group.last <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < 2; t++) begin
      for (int h = 0; h < 2; h++) o_line_close_id[t][h] <= i_head[t][h].partner.id;
    end
  end

  assign o_next = next_r;
  assign o_pool = pool_r;

  always_comb begin
    o_held = '0;
    for (int p = 0; p < (1 << PLACE_W); p++) o_held = o_held + held[p];
  end

`ifndef SYNTHESIS
  // a lane moves only behind the lanes ahead of it, and a popped lane was there
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      3'(o_pop) <= i_lane_count && (!move[1] || move[0]));

  // lane 1 never moves while both tags have windows open or queued
  assert property (@(posedge i_clk) disable iff (!i_rst_n) both_tags |-> !(go && move[1]));

  // an opener takes a credit from the pool or one held back to its place
  assert property (@(posedge i_clk) disable iff (!i_rst_n) go && opens[0] |-> avail_first);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_alloc & ~i_free_found) == '0 && (!o_alloc[1] || o_alloc[0]));

  // a credit given back is held for a place that the admission has not passed
  for (genvar k = 0; k < 2; k++) begin : g_return_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_return_closed[k] != '0 || i_return_extra[k] != '0 |->
        PLACE_W'(i_return_place[k] + PLACE_W'(RETURN_PLACES) - place_r) >= PLACE_W'(places));
  end

  // the line and the sweeps never take more than the two heads
  for (genvar t = 0; t < 2; t++) begin : g_sweep_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_sweep[t] & i_head_valid[t]) == o_sweep[t] &&
        3'(o_sweep[t][0]) + 3'(o_sweep[t][1]) + 3'(o_load_count[t]) <= 3'd2);
  end

  // nothing moves in a clock of the full epoch hold
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_close_all != '0 |-> o_pop == '0);
`endif

endmodule
