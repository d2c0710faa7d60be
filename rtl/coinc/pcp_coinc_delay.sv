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
    logic beyond;
    diff = start_sub(point, start);
    beyond = (diff[START_W-2:WINDOW_W] != '0) || above(16'(diff[WINDOW_W-1:0]), 16'(window));
    if (span[0]) return 2'b10;
    if (span[1] || diff[START_W-1]) return 2'b00;
    return {beyond, !beyond};
  endfunction

  // open windows in front of each line
  window_t list_r[2][LOOK];
  logic [1:0][LOOK-1:0] list_valid_r;
  window_t list_nxt[2][LOOK];
  logic [1:0][LOOK-1:0] list_valid_nxt;

  // the lines
  logic [1:0][1:0] line_push;
  logic [OPENER_W-1:0] line_in[2][2];
  logic [1:0][1:0] line_pop;
  logic [OPENER_W-1:0] line_out[2][2];
  logic [LINE_CW-1:0] line_count[2];
  opener_t line_head[2][2];

  // match state
  time_t base_r, base_nxt;
  logic [CREDIT_W-1:0] used_r, used_nxt;
  seq_t next_r, next_nxt;
  logic [31:0] window_full_r, window_full_nxt;
  logic [31:0] delay_full_r, delay_full_nxt;
  logic [CREDIT_W-1:0] closed_count_r, closed_count_nxt;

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
  logic [1:0][LOOK-1:0] match_kept_r[LANES];
  sector_t match_sector_r[LANES];
  energy_t match_energy_r[LANES];
  partner_t match_windows_r[2][LOOK];
  seq_t match_next_r;
  logic match_last_r;
  time_t match_time_r;

  // rank to the partner buffer
  logic out_valid_r;
  entry_t out_entry_r[LANES];
  logic [LANES-1:0] out_entry_valid_r;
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

  always_comb begin
    logic [4:0] position;
    work = list_r;
    work_valid = list_valid_r;
    for (int t = 0; t < 2; t++) begin
      line_pop[t] = '0;
      position = ones(16'(list_valid_r[t]));
      if (!i_close_all[t]) begin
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
    end
  end

  // each lane and the horizon against every window
  logic [LANES-1:0][1:0] span;
  start_t point[LANES];
  logic [1:0] horizon_span;
  logic [LANES-1:0][1:0][LOOK-1:0] covered;
  logic [LANES-1:0][1:0][LOOK-1:0] passed;
  logic [LANES-1:0][1:0][LOOK-1:0] pass;
  sum_t sum[LANES][2][LOOK];
  logic [1:0][LOOK-1:0] horizon_passed;
  logic [LANES-1:0][1:0] head_started;

  always_comb begin
    horizon_span = span_class(i_horizon, base_r);
    for (int t = 0; t < 2; t++) begin
      for (int i = 0; i < LOOK; i++) begin
        horizon_passed[t][i] = work_valid[t][i] && relation(
            horizon_span, i_horizon[START_W-1:0], work[t][i].opener.start, i_settings[t].window
        ) == 2'b10;
      end
    end
    for (int l = 0; l < LANES; l++) begin
      span[l]  = span_class(i_lanes[l].entry.stamp, base_r);
      point[l] = i_lanes[l].entry.stamp[START_W-1:0];
      for (int t = 0; t < 2; t++) begin
        for (int i = 0; i < LOOK; i++) begin
          logic [1:0] found;
          found = relation(span[l], point[l], work[t][i].opener.start, i_settings[t].window);
          covered[l][t][i] = work_valid[t][i] && found[0];
          passed[l][t][i] = work_valid[t][i] && found[1];
          pass[l][t][i] = pass_bit(i_settings[t].fov_mask, work[t][i].opener.partner.sector,
                                   i_lanes[l].entry.sector);
          sum[l][t][i] = energy_sum(work[t][i].opener.partner.energy, i_lanes[l].entry.energy);
        end
        head_started[l][t] = relation(span[l], point[l],
                                      line_head[t][line_pop[t]!='0].start, '0) != 2'b00;
      end
    end
  end

  // past OPEN_MAX windows, the ones that start earliest stay
  logic [1:0][LOOK-1:0][LOOK-1:0] starts_before;
  logic [LANES-1:0][1:0][LOOK-1:0] kept;
  logic [LANES-1:0][4:0] count;
  logic [LANES-1:0][4:0] lost;

  always_comb begin
    logic [LOOK-1:0] own_before;
    own_before = '0;
    for (int t = 0; t < 2; t++) begin
      for (int i = 0; i < LOOK; i++) begin
        for (int j = 0; j < LOOK; j++) begin
          start_t diff;
          diff = start_sub(work[t][i].opener.start, work[1-t][j].opener.start);
          starts_before[t][i][j] = (!diff[START_W-1] && diff != '0) || (diff == '0 && seq_before(
              work[1-t][j].opener.partner.seq, work[t][i].opener.partner.seq
          ));
        end
      end
    end
    kept = covered;
    lost = '0;
    for (int l = 0; l < LANES; l++) begin
      count[l] = ones(16'(covered[l][0])) + ones(16'(covered[l][1]));
      if (count[l] > 5'(OPEN_MAX)) begin
        for (int t = 0; t < 2; t++) begin
          for (int i = 0; i < LOOK; i++) begin
            for (int j = 0; j < LOOK; j++) own_before[j] = (j < i) && covered[l][t][j];
            if (ones(16'(own_before)) + ones(16'(covered[l][1-t] & starts_before[t][i])) >=
                5'(OPEN_MAX))
              kept[l][t][i] = 1'b0;
          end
        end
      end
      lost[l] = count[l] - ones(16'(kept[l][0])) - ones(16'(kept[l][1]));
    end
  end

  // lanes in order
  logic [LANES-1:0] live;
  logic [LANES-1:0] token;
  logic [1:0] opened_count;
  logic [3:0] delay_full_add;
  logic last_set;
  time_t last_time;
  entry_t entries[LANES];
  logic [1:0][LOOK-1:0] removed;

  always_comb begin
    logic stop;
    logic overflow;
    logic new_window;
    start_t new_start;
    logic [1:0] pushed;
    logic [4:0] lost_sum;
    logic [CREDIT_W-1:0] used;
    logic [31:0] window_full_acc;
    logic [31:0] delay_full_acc;
    seq_t next;
    time_t base;
    opener_t opener;
    token_t token_body;
    arrival_t arrival;

    stop = !advance || (i_close_all != '0);
    used = '0;
    opener = '0;
    token_body = '0;
    arrival = '0;
    overflow = 1'b0;
    new_window = 1'b0;
    new_start = '0;
    pushed = '0;
    lost_sum = '0;
    window_full_acc = window_full_r;
    delay_full_acc = delay_full_r;
    next = next_r;
    base = base_r;
    delay_full_add = '0;
    opened_count = '0;
    alloc = '0;
    alloc_tag = '0;
    alloc_crystal = '{default: '0};
    alloc_start = '{default: '0};
    line_push = '0;
    line_in = '{default: '0};
    live = '0;
    token = '0;
    last_set = 1'b0;
    last_time = '0;
    o_pop = '0;
    removed = '0;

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
        if (new_window && relation(span[l], point[l], new_start, '0) != 2'b00) stop = 1'b1;
        // the windows that the first lane closed past OPEN_MAX are still in the list
        if (overflow) stop = 1'b1;
        if (!free_found[opened_count[0]]) stop = 1'b1;
      end

      // windows passed by the last single matched, or by the one that waits
      if (lane.single && (!stop || l == int'(o_pop)) && i_lane_count > 3'(l)) removed = passed[l];

      if (!stop) begin
        o_pop = o_pop + 1'b1;
        if (lane.single || lane.dropped) begin
          last_set  = 1'b1;
          last_time = lane.entry.stamp;
        end
        if (lane.dropped) begin
          window_full_acc = count_add(window_full_acc, 4'd1);
        end else if (lane.single) begin
          live[l] = 1'b1;
          overflow = count[l] > 5'(OPEN_MAX);
          lost_sum = lost_sum + lost[l];
          delay_full_add = delay_full_add + 4'(lost[l]);
          delay_full_acc = count_add(delay_full_acc, 4'(lost[l]));

          // its own delayed window, while a credit is left after the closes so far
          used = used_r + CREDIT_W'(opened_count) - CREDIT_W'(lost_sum) -
              CREDIT_W'(ones(16'(passed[l][0]))) - CREDIT_W'(ones(16'(passed[l][1])));
          if (used < CREDIT_W'(DELAY_CREDITS)) begin
            opener.start = point[l] + START_W'(i_settings[lane.entry.tag].delay);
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
            new_window = 1'b1;
            new_start = opener.start;
          end else begin
            delay_full_add = delay_full_add + 1'b1;
            delay_full_acc = count_add(delay_full_acc, 4'd1);
          end
          arrival = '0;
          arrival.crystal = lane.entry.crystal;
          arrival.prompt = lane.partners;
          arrival.prompt_pass = lane.pass;
          arrival.prompt_seq = lane.partner_seq;
          entries[l].body = ENTRY_BODY_W'(arrival);
          next = lane.seq + 1'b1;
          base = lane.entry.stamp;
        end else begin
          token[l] = 1'b1;
          token_body = '0;
          token_body.flag = lane.entry.flag;
          token_body.sector = lane.entry.sector;
          token_body.code = lane.entry.code;
          token_body.value = lane.entry.value;
          if (lane.entry.kind == ITEM_TIME_MARK) begin
            token_body.window_full = window_full_acc;
            token_body.delay_full = delay_full_acc;
            window_full_acc = '0;
            delay_full_acc = '0;
          end
          entries[l].body = ENTRY_BODY_W'(token_body);
          next = lane.seq;
        end
      end
    end

    // the horizon closes windows while nothing waits before this stage
    if (i_idle && i_lane_count == '0) removed = horizon_passed;

    window_full_nxt = window_full_acc;
    delay_full_nxt = delay_full_acc;
    next_nxt = next;
    base_nxt = base;
    o_delay_full = delay_full_add;
  end

  // window updates, closes and the packed lists
  logic [1:0][LOOK-1:0] closing;
  window_t scored[2][LOOK];

  always_comb begin
    logic [1:0][LOOK-1:0] keep;
    logic [LOOK-1:0] still_open;
    logic [CREDIT_W-1:0] used;
    keep = '0;
    still_open = '0;
    list_nxt = '{default: '0};
    list_valid_nxt = '0;
    used = used_r + CREDIT_W'(opened_count);
    closed_count_nxt = '0;
    for (int t = 0; t < 2; t++) begin
      for (int i = 0; i < LOOK; i++) begin
        score_t score;
        logic died;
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
        closing[t][i] = work_valid[t][i] && (died || removed[t][i]);
      end

      // a full epoch hold closes every window of the old tag
      if (i_close_all[t]) begin
        still_open = work_valid[t] & ~closing[t];
        closed_count_nxt = closed_count_nxt + CREDIT_W'(ones(16'(still_open))) +
            CREDIT_W'(line_count[t]);
        used = used - CREDIT_W'(line_count[t]);
        closing[t] = work_valid[t];
      end
      used = used - CREDIT_W'(ones(16'(closing[t])));
      keep[t] = work_valid[t] & ~closing[t];

      for (int p = 0; p < LOOK; p++) begin
        list_nxt[t][p] = '0;
        list_valid_nxt[t][p] = 1'b0;
        for (int i = p; i < LOOK; i++) begin
          if (keep[t][i] && ones(16'(keep[t] & LOOK'((1 << i) - 1))) == 5'(p)) begin
            list_nxt[t][p] = scored[t][i];
            list_valid_nxt[t][p] = 1'b1;
          end
        end
      end
    end
    used_nxt = used;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_valid_r <= '0;
      base_r <= '0;
      used_r <= '0;
      next_r <= '0;
      window_full_r <= '0;
      delay_full_r <= '0;
      closed_count_r <= '0;
      close_r <= '0;
      close_all_r <= '0;
    end else begin
      list_valid_r <= list_valid_nxt;
      base_r <= base_nxt;
      used_r <= used_nxt;
      next_r <= next_nxt;
      window_full_r <= window_full_nxt;
      delay_full_r <= delay_full_nxt;
      closed_count_r <= closed_count_nxt;
      close_r <= closing;
      close_all_r <= i_close_all;
    end
  end

  always_ff @(posedge i_clk) begin
    list_r <= list_nxt;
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
      for (int l = 0; l < LANES; l++) begin
        match_kept_r[l] <= live[l] ? kept[l] : '0;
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

  // opener order, delayed multiplicity and best opener of each live single
  entry_t ranked[LANES];
  logic [LANES-1:0] ranked_valid;

  for (genvar l = 0; l < LANES; l++) begin : g_rank
    arrival_t arrival_in;
    arrival_t arrival_out;
    assign arrival_in = arrival_t'(match_entry_r[l].body);

    pcp_coinc_delay_rank u_rank (
        .i_settings(i_settings),
        .i_windows (match_windows_r),
        .i_kept    (match_kept_r[l]),
        .i_sector  (match_sector_r[l]),
        .i_energy  (match_energy_r[l]),
        .i_arrival (arrival_in),
        .o_arrival (arrival_out)
    );

    always_comb begin
      ranked[l] = match_entry_r[l];
      ranked_valid[l] = match_token_r[l];
      if (match_single_r[l]) begin
        ranked[l].body = ENTRY_BODY_W'(arrival_out);
        // a single without partners costs no clock further on
        ranked_valid[l] = (arrival_out.prompt != '0) || (arrival_out.delayed != '0);
      end
    end
  end

  assign out_drain = out_valid_r && (i_room || out_entry_valid_r == '0);
  assign rank_move = match_valid_r && (!out_valid_r || out_drain);
  assign advance = !match_valid_r || rank_move;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      next_pub_r <= '0;
      last_valid_pub_r <= 1'b0;
    end else begin
      if (rank_move) out_valid_r <= 1'b1;
      else if (out_drain) out_valid_r <= 1'b0;
      if (out_drain) begin
        next_pub_r <= out_next_r;
        if (out_last_r) last_valid_pub_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rank_move) begin
      out_entry_r <= ranked;
      out_entry_valid_r <= ranked_valid;
      out_next_r <= match_next_r;
      out_last_r <= match_last_r;
      out_time_r <= match_time_r;
    end
    if (out_drain && out_last_r) last_time_pub_r <= out_time_r;
  end

  assign o_entries = out_entry_r;
  assign o_entry_valid = (out_valid_r && i_room) ? out_entry_valid_r : '0;
  assign o_line_empty[0] = list_valid_r[0] == '0 && line_count[0] == '0;
  assign o_line_empty[1] = list_valid_r[1] == '0 && line_count[1] == '0;
  assign o_next = next_pub_r;
  assign o_last_valid = last_valid_pub_r;
  assign o_last_time = last_time_pub_r;
  assign o_closed_count = closed_count_r;

`ifndef SYNTHESIS
  initial begin
    assert (LINE_SLOTS >= DELAY_CREDITS + 2 && LINE_SLOTS <= (1 << LINE_ID_W))
    else $fatal(1, "pcp_coinc_delay: LINE_SLOTS %0d", LINE_SLOTS);
  end

  // one credit per open window of either tag
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used_r == CREDIT_W'(ones(
      16'(list_valid_r[0])
  ) + ones(
      16'(list_valid_r[1])
  )) + CREDIT_W'(line_count[0]) + CREDIT_W'(line_count[1]));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) used_r <= CREDIT_W'(DELAY_CREDITS));

  // each list stays packed
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((list_valid_r[0] + 1'b1) & list_valid_r[0]) == '0 &&
      ((list_valid_r[1] + 1'b1) & list_valid_r[1]) == '0);

  // windows close in start order within a tag
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((removed[0] + 1'b1) & removed[0]) == '0 && ((removed[1] + 1'b1) & removed[1]) == '0);

  // the second lane never matches after the first lost windows
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      live[1] |-> !live[0] || lost[0] == '0);
`endif

endmodule
