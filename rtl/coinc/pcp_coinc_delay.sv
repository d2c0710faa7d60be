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

  // delay-line slots
  logic [LINE_SLOTS-1:0] busy_r;
  logic [LINE_SLOTS-1:0] slot_tag_r;
  narrow_t slot_state_r[LINE_SLOTS];
  seq_t slot_release_r[LINE_SLOTS];
  crystal_t slot_crystal_r[LINE_SLOTS];
  logic [TOF_W-1:0] slot_start_r[LINE_SLOTS];

  logic [CREDIT_W-1:0] used_r, used_nxt;
  seq_t next_r, next_nxt;
  logic [31:0] window_full_r, window_full_nxt;
  logic [31:0] delay_full_r, delay_full_nxt;
  logic last_valid_r, last_valid_nxt;
  time_t last_time_r, last_time_nxt;
  logic [CREDIT_W-1:0] closed_count_r, closed_count_nxt;

  // free slots for the openers of one clock
  logic [LINE_SLOTS-1:0] free;
  line_id_t free_id[2];
  logic [1:0] free_found;

  always_comb begin
    logic [LINE_SLOTS-1:0] rest;
    free = ~busy_r;
    rest = free;
    for (int k = 0; k < 2; k++) begin
      free_found[k] = 1'b0;
      free_id[k] = '0;
      for (int s = LINE_SLOTS - 1; s >= 0; s--) begin
        if (rest[s]) begin
          free_found[k] = 1'b1;
          free_id[k] = line_id_t'(s);
        end
      end
      if (free_found[k]) rest[free_id[k]] = 1'b0;
    end
  end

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

  // per-clock work: refill, lanes in order, then closes
  window_t work[2][LOOK];
  logic [1:0][LOOK-1:0] work_valid;
  logic [1:0][LOOK-1:0] closed;
  score_t closed_score[2][LOOK];
  opener_t opened_data[2];
  logic [1:0] opened_tag;
  crystal_t opened_crystal[2];
  logic [1:0] opened_count;

  always_comb begin
    logic stop;
    logic [CREDIT_W-1:0] used;
    logic [3:0] delay_full_add;
    logic [31:0] window_full_acc;
    logic [31:0] delay_full_acc;
    logic new_window;
    time_t new_start;
    seq_t next;
    logic [1:0] pushed;
    logic [1:0][LOOK-1:0] covered;
    logic [1:0][LOOK-1:0] passed;
    logic [1:0][LOOK-1:0] kept;
    logic [1:0][LOOK-1:0][WINDOW_W-1:0] offset;
    logic [1:0][LOOK-1:0][3:0] rank;
    logic [4:0] count;
    arrival_t arrival;
    sum_t best_sum;
    logic [OPEN_MAX-1:0][SUM_W-1:0] sums;
    logic [3:0] lost;
    logic [3:0] earlier;
    sum_t sum;
    score_t score;
    opener_t opener;
    token_t token;
    int position;

    // the lists take up to two windows from their lines before the match, so a
    // window pushed in the last clock is matched in this one
    work = list_r;
    work_valid = list_valid_r;
    for (int t = 0; t < 2; t++) begin
      line_pop[t] = '0;
      position = int'(ones(16'(list_valid_r[t])));
      if (!i_close_all[t]) begin
        for (int k = 0; k < 2; k++) begin
          if (position < LOOK && line_count[t] > LINE_CW'(k)) begin
            work[t][position] = '0;
            work[t][position].opener = line_head[t][k];
            work_valid[t][position] = 1'b1;
            position = position + 1;
            line_pop[t] = line_pop[t] + 1'b1;
          end
        end
      end
    end
    closed = '0;
    for (int t = 0; t < 2; t++)
    for (int i = 0; i < LOOK; i++) closed_score[t][i] = list_r[t][i].score;
    used = used_r;
    delay_full_add = '0;
    window_full_acc = window_full_r;
    delay_full_acc = delay_full_r;
    new_window = 1'b0;
    new_start = '0;
    next = next_r;
    opened_count = '0;
    opened_tag = '0;
    opened_data[0] = '0;
    opened_data[1] = '0;
    opened_crystal[0] = '0;
    opened_crystal[1] = '0;
    line_push = '0;
    line_in = '{default: '0};
    pushed = '0;
    o_pop = '0;
    o_entry_valid = '0;
    last_valid_nxt = last_valid_r;
    last_time_nxt = last_time_r;
    stop = !i_room || (i_close_all != '0);

    for (int l = 0; l < LANES; l++) begin
      match_t lane;
      entry_t entry;
      lane = i_lanes[l];
      entry = '0;
      entry.kind = lane.entry.kind;
      entry.tag = lane.entry.tag;
      entry.stamp = lane.entry.stamp;
      entry.seq = lane.seq;
      o_entries[l] = entry;
      covered = '0;
      passed = '0;
      kept = '0;
      offset = '0;
      rank = '0;
      count = '0;
      arrival = '0;
      best_sum = '0;
      sums = '0;
      lost = '0;
      earlier = '0;
      sum = '0;
      score = '0;
      opener = '0;
      token = '0;

      if (i_lane_count <= 3'(l)) stop = 1'b1;

      // a live single waits until both lists hold every window started before it
      if (!stop && lane.single) begin
        for (int t = 0; t < 2; t++) begin
          // past two windows taken, the second one stands for those behind it
          if (line_count[t] > LINE_CW'(line_pop[t]) && !stamp_before(
                  lane.entry.stamp, line_head[t][line_pop[t]!='0].start
              ))
            stop = 1'b1;
        end
        if (new_window && !stamp_before(lane.entry.stamp, new_start)) stop = 1'b1;
        if (!free_found[opened_count[0]]) stop = 1'b1;
      end

      if (!stop) begin
        o_pop = o_pop + 1'b1;
        if (lane.single || lane.dropped) begin
          last_valid_nxt = 1'b1;
          last_time_nxt  = lane.entry.stamp;
        end
        if (lane.dropped) begin
          window_full_acc = window_full_acc + 1'b1;
        end else if (lane.single) begin
          for (int t = 0; t < 2; t++) begin
            for (int i = 0; i < LOOK; i++) begin
              offset[t][i] = WINDOW_W'(time_sub(lane.entry.stamp, work[t][i].opener.start));
              covered[t][i] = work_valid[t][i] &&
                  in_window(work[t][i].opener.start, lane.entry.stamp, i_settings[t].window);
              passed[t][i] = work_valid[t][i] &&
                  past_window(work[t][i].opener.start, lane.entry.stamp, i_settings[t].window);
            end
          end
          count = ones(16'(covered[0])) + ones(16'(covered[1]));

          // past OPEN_MAX windows, the ones that start earliest stay
          kept  = covered;
          if (count > 5'(OPEN_MAX)) begin
            for (int t = 0; t < 2; t++) begin
              for (int i = 0; i < LOOK; i++) begin
                earlier = '0;
                for (int j = 0; j < LOOK; j++) begin
                  if (j < i && covered[t][j]) earlier = earlier + 1'b1;
                  if (covered[1-t][j] && (above(
                          16'(offset[1-t][j]), 16'(offset[t][i])
                      ) || (offset[1-t][j] == offset[t][i] && seq_before(
                          work[1-t][j].opener.seq, work[t][i].opener.seq
                      ))))
                    earlier = earlier + 1'b1;
                end
                if (earlier >= 4'(OPEN_MAX)) kept[t][i] = 1'b0;
              end
            end
          end
          lost = 4'(count) - 4'(ones(16'(kept[0])) + ones(16'(kept[1])));

          // opener order of the kept windows
          for (int t = 0; t < 2; t++) begin
            for (int i = 0; i < LOOK; i++) begin
              rank[t][i] = '0;
              for (int j = 0; j < LOOK; j++) begin
                if (j < i && kept[t][j]) rank[t][i] = rank[t][i] + 1'b1;
                if (kept[1-t][j] && seq_before(work[1-t][j].opener.seq, work[t][i].opener.seq))
                  rank[t][i] = rank[t][i] + 1'b1;
              end
            end
          end

          arrival = '0;
          arrival.crystal = lane.entry.crystal;
          arrival.prompt = lane.partners;
          arrival.prompt_pass = lane.pass;
          arrival.prompt_seq = lane.partner_seq;
          sums = '0;
          for (int t = 0; t < 2; t++) begin
            for (int i = 0; i < LOOK; i++) begin
              if (kept[t][i]) begin
                for (int k = 0; k < OPEN_MAX; k++) begin
                  if (rank[t][i] == 4'(k)) begin
                    arrival.delayed[k] = 1'b1;
                    arrival.delayed_pass[k] = pass_bit(i_settings[t].fov_mask,
                                                       work[t][i].opener.sector, lane.entry.sector);
                    arrival.delayed_id[k] = work[t][i].opener.id;
                    sums[k] = energy_sum(work[t][i].opener.energy, lane.entry.energy);
                  end
                end
              end
            end
          end
          arrival.live_mult = mult_add('0, 2'(ones(16'(kept[0])) + ones(16'(kept[1]))));
          best_sum = '0;
          for (int k = 0; k < OPEN_MAX; k++) begin
            if (arrival.delayed[k] && arrival.delayed_pass[k] && (!arrival.live_best_valid || above(
                    16'(sums[k]), 16'(best_sum)
                ))) begin
              arrival.live_best_valid = 1'b1;
              arrival.live_best = arrival.delayed_id[k];
              best_sum = sums[k];
            end
          end
          if (count > 5'(3)) arrival.live_mult = 2'd3;

          // windows that keep the single, and windows that close
          for (int t = 0; t < 2; t++) begin
            for (int i = 0; i < LOOK; i++) begin
              if (kept[t][i]) begin
                score = work[t][i].score;
                score.mult = mult_add(score.mult, 2'd1);
                sum = energy_sum(work[t][i].opener.energy, lane.entry.energy);
                if (pass_bit(
                        i_settings[t].fov_mask, work[t][i].opener.sector, lane.entry.sector
                    ) && (!score.best_valid || above(
                        16'(sum), 16'(score.best_sum)
                    ))) begin
                  score.best_valid = 1'b1;
                  score.best_sum = sum;
                  score.best = lane.seq;
                end
                work[t][i].score = score;
              end
              if (passed[t][i] || (covered[t][i] && !kept[t][i])) begin
                work_valid[t][i] = 1'b0;
                closed[t][i] = 1'b1;
                closed_score[t][i] = work[t][i].score;
                used = used - 1'b1;
              end
            end
          end

          // its own delayed window, while a credit is left
          delay_full_add = delay_full_add + lost;
          delay_full_acc = delay_full_acc + 32'(lost);
          if (used < CREDIT_W'(DELAY_CREDITS)) begin
            opener.start = time_add(lane.entry.stamp, TIME_W'(i_settings[lane.entry.tag].delay));
            opener.id = free_id[opened_count[0]];
            opener.seq = lane.seq;
            opener.sector = lane.entry.sector;
            opener.energy = lane.entry.energy;
            opened_data[opened_count[0]] = opener;
            opened_tag[opened_count[0]] = lane.entry.tag;
            opened_crystal[opened_count[0]] = lane.entry.crystal;
            opened_count = opened_count + 1'b1;
            line_in[lane.entry.tag][pushed[lane.entry.tag]] = opener;
            line_push[lane.entry.tag][pushed[lane.entry.tag]] = 1'b1;
            pushed[lane.entry.tag] = 1'b1;
            used = used + 1'b1;
            new_window = 1'b1;
            new_start = opener.start;
          end else begin
            delay_full_add = delay_full_add + 1'b1;
            delay_full_acc = delay_full_acc + 1'b1;
          end
          next = lane.seq + 1'b1;
          // a single without partners costs no clock further on
          entry.body = ENTRY_BODY_W'(arrival);
          o_entries[l] = entry;
          o_entry_valid[l] = (arrival.prompt != '0) || (arrival.delayed != '0);
        end else begin
          token = '0;
          token.flag = lane.entry.flag;
          token.sector = lane.entry.sector;
          token.code = lane.entry.code;
          token.value = lane.entry.value;
          if (lane.entry.kind == ITEM_TIME_MARK) begin
            token.window_full = window_full_acc;
            token.delay_full = delay_full_acc;
            window_full_acc = '0;
            delay_full_acc = '0;
          end
          entry.body = ENTRY_BODY_W'(token);
          o_entries[l] = entry;
          o_entry_valid[l] = 1'b1;
          next = lane.seq;
        end
      end
    end

    // Windows passed by a single that waits close now. It is the next single at
    // this stage, so its count sees them closed either way.
    for (int l = 0; l < LANES; l++) begin
      if (l == int'(o_pop) && i_lane_count > 3'(l) && i_lanes[l].single) begin
        for (int t = 0; t < 2; t++) begin
          for (int i = 0; i < LOOK; i++) begin
            if (work_valid[t][i] && past_window(
                    work[t][i].opener.start, i_lanes[l].entry.stamp, i_settings[t].window
                )) begin
              work_valid[t][i] = 1'b0;
              closed[t][i] = 1'b1;
              closed_score[t][i] = work[t][i].score;
              used = used - 1'b1;
            end
          end
        end
      end
    end

    // the horizon closes windows while nothing waits before this stage
    if (i_idle && i_lane_count == '0) begin
      for (int t = 0; t < 2; t++) begin
        for (int i = 0; i < LOOK; i++) begin
          if (work_valid[t][i] && past_window(
                  work[t][i].opener.start, i_horizon, i_settings[t].window
              )) begin
            work_valid[t][i] = 1'b0;
            closed[t][i] = 1'b1;
            closed_score[t][i] = work[t][i].score;
            used = used - 1'b1;
          end
        end
      end
    end

    // a full epoch hold closes every window of the old tag
    closed_count_nxt = '0;
    for (int t = 0; t < 2; t++) begin
      if (i_close_all[t]) begin
        closed_count_nxt = closed_count_nxt + CREDIT_W'(ones(16'(work_valid[t]))) +
            CREDIT_W'(line_count[t]);
        used = used - CREDIT_W'(ones(16'(work_valid[t]))) - CREDIT_W'(line_count[t]);
        for (int i = 0; i < LOOK; i++) begin
          if (work_valid[t][i]) begin
            closed[t][i] = 1'b1;
            closed_score[t][i] = work[t][i].score;
          end
        end
        work_valid[t] = '0;
      end
    end

    // the lists keep their order
    for (int t = 0; t < 2; t++) begin
      position = 0;
      list_valid_nxt[t] = '0;
      for (int i = 0; i < LOOK; i++) list_nxt[t][i] = work[t][i];
      for (int i = 0; i < LOOK; i++) begin
        if (work_valid[t][i]) begin
          list_nxt[t][position] = work[t][i];
          list_valid_nxt[t][position] = 1'b1;
          position = position + 1;
        end
      end
    end

    used_nxt = used;
    next_nxt = next;
    window_full_nxt = window_full_acc;
    delay_full_nxt = delay_full_acc;
    o_delay_full = delay_full_add;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_valid_r <= '0;
      used_r <= '0;
      next_r <= '0;
      window_full_r <= '0;
      delay_full_r <= '0;
      last_valid_r <= 1'b0;
      closed_count_r <= '0;
    end else begin
      list_valid_r <= list_valid_nxt;
      used_r <= used_nxt;
      next_r <= next_nxt;
      window_full_r <= window_full_nxt;
      delay_full_r <= delay_full_nxt;
      last_valid_r <= last_valid_nxt;
      closed_count_r <= closed_count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    list_r <= list_nxt;
    last_time_r <= last_time_nxt;
  end

  // delay-line slots: taken by an opener, final when its window closes, free once
  // every anchor up to the single after the close is decided
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < LINE_SLOTS; s++) begin
      if (!i_rst_n) begin
        busy_r[s] <= 1'b0;
      end else begin
        if (busy_r[s] && slot_state_r[s].final_bit && seq_at_or_before(slot_release_r[s], i_done))
          busy_r[s] <= 1'b0;
        for (int k = 0; k < 2; k++) begin
          if (k < int'(opened_count) && opened_data[k].id == line_id_t'(s)) begin
            busy_r[s] <= 1'b1;
            slot_tag_r[s] <= opened_tag[k];
            slot_crystal_r[s] <= opened_crystal[k];
            slot_start_r[s] <= opened_data[k].start[TOF_W-1:0];
            slot_state_r[s] <= '0;
          end
        end
        for (int t = 0; t < 2; t++) begin
          if (i_close_all[t] && busy_r[s] && slot_tag_r[s] == t[0] && !slot_state_r[s].final_bit)
          begin
            slot_state_r[s].final_bit <= 1'b1;
            slot_release_r[s] <= next_nxt;
          end
          for (int i = 0; i < LOOK; i++) begin
            if (closed[t][i] && work[t][i].opener.id == line_id_t'(s)) begin
              slot_state_r[s].final_bit <= 1'b1;
              slot_state_r[s].mult <= closed_score[t][i].mult;
              slot_state_r[s].best_valid <= closed_score[t][i].best_valid;
              slot_state_r[s].best <= closed_score[t][i].best;
              slot_release_r[s] <= next_nxt;
            end
          end
        end
      end
    end
  end

  for (genvar s = 0; s < LINE_SLOTS; s++) begin : g_slot
    assign o_line_state[s]   = slot_state_r[s];
    assign o_line_crystal[s] = slot_crystal_r[s];
    assign o_line_start[s]   = slot_start_r[s];
  end

  assign o_line_tag = slot_tag_r;
  assign o_line_empty[0] = list_valid_r[0] == '0 && line_count[0] == '0;
  assign o_line_empty[1] = list_valid_r[1] == '0 && line_count[1] == '0;
  assign o_next = next_r;
  assign o_last_valid = last_valid_r;
  assign o_last_time = last_time_r;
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
`endif

endmodule
