module pcp_coinc_delay
  import pcp_pkg::*;
  import pcp_coinc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input pairing_t i_settings[2],
    input match_t i_lanes[LANES],
    input lane_head_t i_heads[LANES],
    input logic [LANES-1:0] i_lane_valid,
    output logic [1:0] o_take,
    output lane_t o_lanes[LANES],
    output logic [LANES-1:0] o_lane_valid,
    output line_pos_t o_base[2],
    output look_t o_look[2][LOOK],
    output crystal_t o_crystal[2][LINE_ROWS][LINE_BANKS],
    output logic [TOF_W-1:0] o_start_tof[2][LINE_ROWS][LINE_BANKS],
    input logic [1:0][LINE_ROWS-1:0][LINE_BANKS-1:0] i_hit,
    input seq_t i_last_hit[2][LINE_ROWS][LINE_BANKS],
    input seq_t i_emit,
    output logic [1:0] o_line_empty,
    input logic [1:0] i_close_all,
    output logic [LINE_COUNT_W-1:0] o_closed_count,
    output logic [3:0] o_delay_full,
    output logic [1:0] o_push,
    output line_pos_t o_push_slot[2],
    output logic [1:0] o_push_tag,
    output logic o_bound_valid,
    output time_t o_bound
);

  // an end position decoded for the bank reads: its bank, and the row each bank reads
  typedef struct packed {
    logic [LINE_BANKS-1:0]                bank;
    logic [LINE_BANKS-1:0][LINE_ROWS-1:0] row_at;
  } end_decode_t;

  function automatic end_decode_t decode_end(line_pos_t pos);
    end_decode_t result;
    for (int b = 0; b < LINE_BANKS; b++) begin
      logic [ROW_W-1:0] row;
      result.bank[b] = pos.bank == BANK_W'(b);
      row = (BANK_W'(b) < pos.bank) ? pos.row + 1'b1 : pos.row;
      for (int r = 0; r < LINE_ROWS; r++) result.row_at[b][r] = row == ROW_W'(r);
    end
    return result;
  endfunction

  line_ptr_t head_r[2], head_nxt[2];
  line_ptr_t end_r[2], end_nxt[2];
  line_ptr_t end_prev_r[2];
  logic [1:0][LINE_BANKS-1:0] end_bank_r;
  end_decode_t passed_decode[LANES][2];
  end_decode_t end_decode_nxt[2];
  logic [LINE_ROWS-1:0] end_row_at_r[2][LINE_BANKS];
  line_ptr_t end_seen_r[2];
  line_ptr_t tail_r[2], tail_nxt[2];
  logic [LINE_COUNT_W-1:0] open_r[2], open_nxt[2];
  logic [1:0][1:0] fresh_r, fresh_nxt;
  logic [3:0] drop_late_r[2], drop_late_nxt[2];
  logic [3:0] pass_late[2];
  logic [3:0] pass_count_r[LANES][2], pass_count_nxt[LANES][2];
  logic [1:0] pass_lane_r;
  logic [1:0] close_all_r;
  logic [LINE_COUNT_W-1:0] close_base_r, close_base_nxt;
  logic [1:0][3:0] close_pass;
  logic [1:0] close_lane_r, close_lane_nxt;
  logic [3:0] close_drop_r, close_drop_nxt;
  logic [1:0][LINE_ROWS-1:0][LINE_BANKS-1:0] drop_at_r;
  logic [3:0] drop_line_r[2];
  logic [3:0] dropped_count_r;
  logic [1:0][LOOK-1:0] look_dropped;
  logic [1:0][LINE_ROWS-1:0][LINE_BANKS-1:0] closed_r, closed_nxt;
  logic [1:0][LINE_ROWS-1:0][LINE_BANKS-1:0] held_r, held_nxt;
  time_t ref_r, ref_nxt;
  lane_t lane_r[LANES], lane_nxt[LANES];
  logic [LANES-1:0] lane_valid_r, lane_valid_nxt;
  line_pos_t base_r[2];
  look_t look_r[2][LOOK];

  // entries at the end pointer and past it
  start_t look_start[2][LOOK];
  look_t look[2][LOOK];
  logic [1:0][LOOK-1:0] look_closed;
  logic [1:0][LOOK-1:0] look_valid;
  line_ptr_t look_end[2][LOOK+1];
  logic [1:0][LINE_BANKS-1:0] end_bank;
  logic [1:0][1:0] head_hit;
  seq_t head_last[2][2];

  // new openers, and the same a clock later when they are stored
  logic [LANES-1:0] store_r;
  logic [1:0] store_tag_r;
  line_pos_t store_slot_r[LANES];
  start_t store_start_r[LANES];
  opener_t store_opener_r[LANES];
  logic [LANES-1:0] blocked;
  logic count_ok_r, count_ok_nxt;
  logic excess_r;
  logic excess;
  logic both_first;
  logic [1:0] tags;
  start_t push_start[LANES];
  opener_t push_opener[LANES];
  logic [LANES-1:0] push_lane;
  line_pos_t push_slot[LANES];

  // per lane and line, positions from the end pointer
  logic [LANES-1:0] live;
  logic [LANES-1:0] far;
  logic [LANES-1:0][1:0][LOOK-1:0] started;
  logic [LANES-1:0][1:0][LOOK-1:0] ended;
  logic [LANES-1:0][1:0][LOOK-1:0] covered;
  logic [LANES-1:0][1:0][LOOK-1:0] run;
  logic [LANES-1:0][1:0][LOOK-1:0] run_open;
  logic [LANES-1:0] overflow;
  line_ptr_t passed_end[LANES][2];
  logic [1:0][LOOK-1:0] taken_drop;
  logic [LOOK-1:0][LOOK-1:0] other_first;
  line_pos_t rank_end[2];
  logic [1:0] wait_r, wait_nxt;
  logic [1:0][LINE_ROWS-1:0][LINE_BANKS-1:0] leaving;
  logic [LINE_COUNT_W-1:0] open_now[2];
  logic [LANES-1:0] opens;
  logic [LANES-1:0] room;
  logic second_clear;
  logic [1:0] take;
  logic last_first;
  logic last_second;

  assign tags[0] = i_heads[0].tag;
  assign tags[1] = i_heads[1].tag;

  // One line per epoch tag. Entry k past the end pointer lies in bank
  // (end bank + k) mod LINE_BANKS, so each bank is read at one row and the
  // banks are then turned into place.
  for (genvar l = 0; l < 2; l++) begin : g_line
    start_t start_r[LINE_ROWS][LINE_BANKS];
    opener_t opener_r[LINE_ROWS][LINE_BANKS];
    start_t bank_start[LINE_BANKS];
    look_t bank_look[LINE_BANKS];
    logic [LINE_BANKS-1:0] bank_closed;
    logic [LINE_BANKS-1:0] bank_held;
    logic [LINE_BANKS-1:0] bank_dropped;

    always_comb begin
      line_pos_t head_pos[2];
      for (int b = 0; b < LINE_BANKS; b++) begin
        end_bank[l][b] = end_bank_r[l][b];
        bank_start[b] = '0;
        bank_look[b] = '0;
        bank_closed[b] = 1'b0;
        bank_held[b] = 1'b0;
        bank_dropped[b] = 1'b0;
        for (int r = 0; r < LINE_ROWS; r++) begin
          bank_start[b] = bank_start[b] | (start_r[r][b] & {START_W{end_row_at_r[l][b][r]}});
          bank_look[b] = bank_look[b]
              | (look_t'({opener_r[r][b].energy, opener_r[r][b].sector, opener_r[r][b].seq})
              & {$bits(look_t) {end_row_at_r[l][b][r]}});
          bank_closed[b] = bank_closed[b] | (closed_r[l][r][b] && end_row_at_r[l][b][r]);
          bank_held[b] = bank_held[b] | (held_r[l][r][b] && end_row_at_r[l][b][r]);
          bank_dropped[b] = bank_dropped[b] | (drop_at_r[l][r][b] && end_row_at_r[l][b][r]);
        end
        // an opener pushed in the last clock is read from its store register
        for (int i = 0; i < LANES; i++) begin
          if (store_r[i] && store_tag_r[i] == l[0] && store_slot_r[i].bank == BANK_W'(b)
              && end_row_at_r[l][b][store_slot_r[i].row]) begin
            bank_start[b] = store_start_r[i];
            bank_look[b] = look_t'({
              store_opener_r[i].energy, store_opener_r[i].sector, store_opener_r[i].seq
            });
            bank_closed[b] = 1'b0;
            bank_held[b] = 1'b1;
            bank_dropped[b] = 1'b0;
          end
        end
      end
      for (int k = 0; k < LOOK; k++) begin
        look_start[l][k] = '0;
        look[l][k] = '0;
        look_closed[l][k] = 1'b0;
        look_valid[l][k] = 1'b0;
        look_dropped[l][k] = 1'b0;
        for (int e = 0; e < LINE_BANKS; e++) begin
          look_dropped[l][k] = look_dropped[l][k] | (bank_dropped[(e+k)%LINE_BANKS] && end_bank[l][e]);
          look_valid[l][k] = look_valid[l][k] | (bank_held[(e+k)%LINE_BANKS] && end_bank[l][e]);
          look_start[l][k] = look_start[l][k]
              | (bank_start[(e+k)%LINE_BANKS] & {START_W{end_bank[l][e]}});
          look[l][k] = look[l][k] |
              (bank_look[(e+k)%LINE_BANKS] & {$bits(look_t) {end_bank[l][e]}});
          look_closed[l][k] = look_closed[l][k] | (bank_closed[(e+k)%LINE_BANKS] && end_bank[l][e]);
        end
      end
      for (int k = 0; k <= LOOK; k++) look_end[l][k] = line_ptr_add(end_r[l], BANK_W'(k));

      head_pos[0] = head_r[l].pos;
      head_pos[1] = line_pos_add(head_r[l].pos, BANK_W'(1));
      for (int n = 0; n < 2; n++) begin
        head_hit[l][n]  = 1'b0;
        head_last[l][n] = '0;
        if (head_pos[n].bank < BANK_W'(LINE_BANKS)) begin
          head_hit[l][n]  = i_hit[l][head_pos[n].row][head_pos[n].bank];
          head_last[l][n] = i_last_hit[l][head_pos[n].row][head_pos[n].bank];
        end
      end
    end

    // new openers, a clock after the push; qualified by held_r
    always_ff @(posedge i_clk) begin
      for (int i = 0; i < LANES; i++) begin
        if (store_r[i] && store_tag_r[i] == l[0] && store_slot_r[i].bank < BANK_W'(LINE_BANKS))
        begin
          start_r[store_slot_r[i].row][store_slot_r[i].bank]  <= store_start_r[i];
          opener_r[store_slot_r[i].row][store_slot_r[i].bank] <= store_opener_r[i];
        end
      end
    end

    for (genvar r = 0; r < LINE_ROWS; r++) begin : g_row
      for (genvar b = 0; b < LINE_BANKS; b++) begin : g_bank
        assign o_crystal[l][r][b]   = opener_r[r][b].crystal;
        assign o_start_tof[l][r][b] = start_r[r][b][TOF_W-1:0];
      end
    end
  end

  // where each lane falls against the delayed windows; start times are compared
  // modulo 2^START_W unless the lane is far past every entry
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      logic [TIME_W-1:FAR_SHIFT] distance;
      live[i] = i_lane_valid[i] && i_heads[i].single;
      distance = (TIME_W - FAR_SHIFT)'(time_sub(i_heads[i].stamp, ref_r) >> FAR_SHIFT);
      far[i] = distance != '0;
      blocked[i] = 1'b0;
      for (int l = 0; l < 2; l++) begin
        start_t stamp;
        start_t span;
        stamp = i_heads[i].stamp[START_W-1:0];
        span  = START_W'(time_sub('0, TIME_W'(i_settings[l].window) + 1'b1));
        for (int k = 0; k < LOOK; k++) begin
          start_t diff;
          start_t over;
          start_t sum;
          start_t carry;
          // stamp - start and stamp - start - (window + 1), the second in carry-save form
          diff = START_W'(time_sub(TIME_W'(stamp), TIME_W'(look_start[l][k])));
          sum = stamp ^ ~look_start[l][k] ^ span;
          carry = START_W'({
            (stamp & ~look_start[l][k]) | (stamp & span) | (~look_start[l][k] & span), 1'b0
          });
          over = START_W'(prefix_add(TIME_W'(sum), TIME_W'(carry), 1'b1));
          started[i][l][k] = live[i] && look_valid[l][k] && (far[i] || !diff[START_W-1]);
          ended[i][l][k] = started[i][l][k] && (far[i] || !over[START_W-1]);
          covered[i][l][k] = started[i][l][k] && !ended[i][l][k] && !look_closed[l][k];
        end
        for (int k = 0; k < LOOK; k++) begin
          run[i][l][k] = &(ended[i][l] | ~LOOK'((1 << (k + 1)) - 1));
        end
        run_open[i][l] = run[i][l] & ~look_closed[l];
        passed_end[i][l] = '0;
        passed_decode[i][l] = '0;
        for (int k = 0; k <= LOOK; k++) begin
          if ((k == 0 || run[i][l][k-1]) && (k == LOOK || !run[i][l][k])) begin
            passed_end[i][l] = passed_end[i][l] | look_end[l][k];
            passed_decode[i][l] = passed_decode[i][l] | decode_end(look_end[l][k].pos);
          end
        end
      end
      overflow[i] = started[i][0][LOOK-1] || started[i][1][LOOK-1];
    end
  end

  // Past OPEN_MAX windows around the first lane, the ones that start latest close.
  // That only happens with windows of both lines around it, and then the lane waits
  // two clocks: the windows and their order are registered in the first, ranked in
  // the second, and the drops are taken from registers in the third.
  always_comb begin
    // covered windows start within a window of the lane, so their start times
    // order them without the lane
    for (int k = 0; k < LOOK; k++) begin
      for (int m = 0; m < LOOK; m++) begin
        start_t gap;
        gap = START_W'(time_sub(TIME_W'(look_start[0][k]), TIME_W'(look_start[1][m])));
        other_first[k][m] = (gap != '0 && !gap[START_W-1]) ||
            (gap == '0 && seq_before(look[1][m].seq, look[0][k].seq));
      end
    end
    both_first = covered[0][0] != '0 && covered[0][1] != '0;
    excess = both_first && excess_r;
    for (int l = 0; l < 2; l++) taken_drop[l] = both_first ? covered[0][l] & look_dropped[l] : '0;
  end

  pcp_coinc_rank u_rank (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_covered  (covered[0]),
      .i_order    (other_first),
      .i_end      (rank_end),
      .o_drop_at  (drop_at_r),
      .o_drop_line(drop_line_r),
      .o_dropped  (dropped_count_r),
      .o_excess   (excess_r)
  );

  // windows opened, passed or dropped in the last clock reach the open count a clock late
  always_comb begin
    for (int l = 0; l < 2; l++) begin
      open_now[l] = open_r[l] + LINE_COUNT_W'(fresh_r[l][0]) + LINE_COUNT_W'(fresh_r[l][1])
          - LINE_COUNT_W'(drop_late_r[l]) - LINE_COUNT_W'(pass_late[l]);
    end
  end

  // Openers and their room in the line. At most DELAY_LINE_DEPTH windows are open,
  // so the first lane finds room when the line is below it or it closes one.
  always_comb begin
    logic [LINE_COUNT_W:0] total;
    logic spare_one;
    logic spare_two;
    logic second_one;
    logic second_two;
    logic [1:0] fill_ok;
    logic [1:0] fill_ok_two;
    logic same;
    total = (LINE_COUNT_W + 1)'(open_now[0]) + (LINE_COUNT_W + 1)'(open_now[1]);
    spare_one = total < (LINE_COUNT_W + 1)'(DELAY_LINE_DEPTH);
    spare_two = total < (LINE_COUNT_W + 1)'(DELAY_LINE_DEPTH - 1);
    second_one = run_open[1] != '0;
    second_two = two_set(32'(run_open[1]));
    opens[0] = live[0] && (spare_one || run_open[0] != '0 || excess);
    opens[1] = live[1] && (spare_two || (spare_one && (second_one || !opens[0])) || second_two
        || (second_one && !opens[0]));
    for (int t = 0; t < 2; t++) begin
      fill_ok[t] = line_ptr_diff(tail_r[t], head_r[t]) < LINE_COUNT_W'(LINE_DEPTH);
      fill_ok_two[t] = line_ptr_diff(tail_r[t], head_r[t]) < LINE_COUNT_W'(LINE_DEPTH - 1);
    end
    same = tags[0] == tags[1];
    room[0] = !opens[0] || fill_ok[tags[0]];
    room[1] = same ? fill_ok_two[tags[1]] : fill_ok[tags[1]];
  end

  // a second single at least DELAY_MIN after the first could fall in its new window
  always_comb begin
    time_t gap;
    gap = time_sub(i_heads[1].stamp, i_heads[0].stamp);
    second_clear = !opens[0] || ((gap[TIME_W-1:13] == '0) && above(16'(DELAY_MIN), 16'(gap[12:0])));
  end

  // The second lane is taken only where it cannot wait on the first: no windows
  // dropped, windows of one line around each lane (at most OPEN_MAX), and room in
  // the line for both openers. Otherwise it is taken a clock later as the first.
  always_comb begin
    take = 2'd0;
    if (i_lane_valid[0] && (!live[0] || (!overflow[0] && room[0] && !blocked[0]
        && (!both_first || count_ok_r)))) begin
      take = 2'd1;
      if (i_lane_valid[1] && !both_first && (!live[1]
          || (!overflow[1] && room[1] && second_clear && !blocked[1]
          && (covered[1][0] == '0 || covered[1][1] == '0)))) begin
        take = 2'd2;
      end
    end
  end

  assign o_take = take;
  assign rank_end[0] = end_r[0].pos;
  assign rank_end[1] = end_r[1].pos;
  assign o_push_slot = push_slot;

  // the end pointers follow the last live single looked at, taken or not
  assign last_second = take == 2'd2 && live[1];
  assign last_first = live[0] && !last_second;

  // Next state. Every choice that waits on take is prepared beside it, so that
  // take only selects.
  always_comb begin
    logic [1:0][1:0] pushes;
    logic [3:0] first_full;
    logic [3:0] second_full;
    logic first_taken;
    logic second_taken;
    logic same_push;
    line_ptr_t tail_one[2];
    line_ptr_t tail_two[2];

    first_taken  = take != 2'd0 && live[0];
    second_taken = take == 2'd2 && live[1];
    same_push    = first_taken && opens[0] && tags[0] == tags[1];

    ref_nxt = ref_r;
    if (last_second) ref_nxt = i_heads[1].stamp;
    else if (first_taken) ref_nxt = i_heads[0].stamp;

    // passed windows close for good, dropped ones are counted as DELAY_FULL
    for (int l = 0; l < 2; l++) begin
      end_nxt[l] = end_r[l];
      end_decode_nxt[l].bank = end_bank_r[l];
      for (int b = 0; b < LINE_BANKS; b++) end_decode_nxt[l].row_at[b] = end_row_at_r[l][b];
      if (last_second) begin
        end_nxt[l] = passed_end[1][l];
        end_decode_nxt[l] = passed_decode[1][l];
      end else if (last_first) begin
        end_nxt[l] = passed_end[0][l];
        end_decode_nxt[l] = passed_decode[0][l];
      end
      drop_late_nxt[l] = (first_taken && both_first) ? drop_line_r[l] : '0;
    end

    // new windows at the tails
    for (int t = 0; t < 2; t++) begin
      tail_one[t] = line_ptr_add(tail_r[t], BANK_W'(1));
      tail_two[t] = line_ptr_add(tail_r[t], BANK_W'(2));
      pushes[t][0] = first_taken && opens[0] && tags[0] == t[0];
      pushes[t][1] = second_taken && opens[1] && tags[1] == t[0];
      tail_nxt[t] = (pushes[t] == 2'b11) ? tail_two[t] : (pushes[t] != '0) ? tail_one[t]
          : tail_r[t];
    end
    push_lane[0] = first_taken && opens[0];
    push_lane[1] = second_taken && opens[1];
    push_slot[0] = tail_r[tags[0]].pos;
    push_slot[1] = same_push ? tail_one[tags[1]].pos : tail_r[tags[1]].pos;
    o_push = push_lane;
    o_push_tag = tags;

    closed_nxt = closed_r;
    held_nxt = held_r & ~leaving;
    if (first_taken && both_first) closed_nxt = closed_nxt | drop_at_r;
    for (int i = 0; i < LANES; i++) begin
      if (store_r[i] && store_slot_r[i].bank < BANK_W'(LINE_BANKS)) begin
        closed_nxt[store_tag_r[i]][store_slot_r[i].row][store_slot_r[i].bank] = 1'b0;
        held_nxt[store_tag_r[i]][store_slot_r[i].row][store_slot_r[i].bank]   = 1'b1;
      end
    end
    // the registered count and drops hold while the first lane waits and the windows
    // around it stay as they are
    wait_nxt = '0;
    if (take == 2'd0 && live[0] && !overflow[0] && i_close_all == '0 && store_r == '0) begin
      wait_nxt = (wait_r == 2'd2) ? 2'd2 : wait_r + 1'b1;
    end
    count_ok_nxt   = wait_nxt == 2'd2;

    lane_valid_nxt = (take == 2'd2) ? 2'b11 : (take == 2'd1) ? 2'b01 : 2'b00;
    for (int i = 0; i < LANES; i++) begin
      lane_nxt[i].match = i_lanes[i];
      for (int l = 0; l < 2; l++) lane_nxt[i].windows[l] = covered[i][l] & ~taken_drop[l];
    end

    // losses at each single; the sums up to each time mark are made downstream
    first_full = first_taken ? (excess ? dropped_count_r : '0) + 4'(!opens[0]) : '0;
    second_full = 4'(second_taken && !opens[1]);
    lane_nxt[0].full = first_full;
    lane_nxt[1].full = second_full;

    // ahead close of a line that the epoch hold gives up on; its count is made
    // from registers a clock later
    close_base_nxt = '0;
    close_lane_nxt = {last_second, last_first};
    close_drop_nxt = '0;
    for (int l = 0; l < 2; l++) begin
      open_nxt[l]  = open_now[l];
      fresh_nxt[l] = pushes[l];
      if (i_close_all[l]) begin
        close_base_nxt = open_now[l];
        close_drop_nxt = drop_late_nxt[l];
        open_nxt[l] = '0;
        drop_late_nxt[l] = '0;
        end_nxt[l] = tail_r[l];
        end_decode_nxt[l] = decode_end(tail_r[l].pos);
      end
    end
  end

  // windows behind the end pointer leave once their pairs are out
  always_comb begin
    head_nxt = head_r;
    leaving  = '0;
    for (int l = 0; l < 2; l++) begin
      logic leave_first;
      logic leave_second;
      line_pos_t second_pos;
      second_pos = line_pos_add(head_r[l].pos, BANK_W'(1));
      leave_first = head_r[l] != end_seen_r[l] &&
          (!head_hit[l][0] || seq_before(head_last[l][0], i_emit));
      leave_second = line_ptr_add(head_r[l], BANK_W'(1)) != end_seen_r[l] &&
          (!head_hit[l][1] || seq_before(head_last[l][1], i_emit));
      if (leave_first) begin
        head_nxt[l] = line_ptr_add(head_r[l], leave_second ? BANK_W'(2) : BANK_W'(1));
        if (head_r[l].pos.bank < BANK_W'(LINE_BANKS)) begin
          leaving[l][head_r[l].pos.row][head_r[l].pos.bank] = 1'b1;
        end
        if (leave_second && second_pos.bank < BANK_W'(LINE_BANKS)) begin
          leaving[l][second_pos.row][second_pos.bank] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      push_start[i] = START_W
          '(time_add(TIME_W'(i_heads[i].stamp[START_W-1:0]), TIME_W'(i_settings[tags[i]].delay)));
      push_opener[i].crystal = i_lanes[i].entry.crystal;
      push_opener[i].energy = i_lanes[i].entry.energy;
      push_opener[i].sector = i_lanes[i].entry.sector;
      push_opener[i].seq = i_lanes[i].seq;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      closed_r <= '0;
      held_r <= '0;
      store_r <= '0;
      count_ok_r <= 1'b0;
      wait_r <= '0;
      fresh_r <= '0;
      head_r <= '{default: '0};
      end_r <= '{default: '0};
      end_bank_r <= {2{LINE_BANKS'(1)}};
      for (int l = 0; l < 2; l++) begin
        for (int b = 0; b < LINE_BANKS; b++) end_row_at_r[l][b] <= LINE_ROWS'(1);
      end
      end_prev_r <= '{default: '0};
      end_seen_r <= '{default: '0};
      tail_r <= '{default: '0};
      open_r <= '{default: '0};
      drop_late_r <= '{default: '0};
      pass_lane_r <= '0;
      close_all_r <= '0;
      close_base_r <= '0;
      close_lane_r <= '0;
      close_drop_r <= '0;
      lane_valid_r <= '0;
    end else begin
      closed_r <= closed_nxt;
      held_r <= held_nxt;
      store_r <= push_lane;
      count_ok_r <= count_ok_nxt;
      wait_r <= wait_nxt;
      fresh_r <= fresh_nxt;
      head_r <= head_nxt;
      end_r <= end_nxt;
      for (int l = 0; l < 2; l++) begin
        end_bank_r[l] <= end_decode_nxt[l].bank;
        for (int b = 0; b < LINE_BANKS; b++) end_row_at_r[l][b] <= end_decode_nxt[l].row_at[b];
      end
      end_prev_r <= end_r;
      end_seen_r <= end_prev_r;
      tail_r <= tail_nxt;
      open_r <= open_nxt;
      drop_late_r <= drop_late_nxt;
      pass_lane_r <= {last_second, last_first};
      close_all_r <= i_close_all;
      close_base_r <= close_base_nxt;
      close_lane_r <= close_lane_nxt;
      close_drop_r <= close_drop_nxt;
      lane_valid_r <= lane_valid_nxt;
    end
  end

  // qualified by lane_valid_r and the line pointers
  always_ff @(posedge i_clk) begin
    lane_r <= lane_nxt;
    ref_r <= ref_nxt;
    store_tag_r <= tags;
    store_slot_r <= push_slot;
    store_start_r <= push_start;
    store_opener_r <= push_opener;
    base_r[0] <= end_r[0].pos;
    base_r[1] <= end_r[1].pos;
    look_r <= look;
  end

  assign o_lanes = lane_r;
  assign o_lane_valid = lane_valid_r;
  assign o_base = base_r;
  assign o_look = look_r;
  assign o_closed_count = close_base_r - LINE_COUNT_W'(close_drop_r)
      - (close_lane_r[1] ? LINE_COUNT_W'(close_pass[1]) : '0)
      - (close_lane_r[0] ? LINE_COUNT_W'(close_pass[0]) : '0);

  // Windows passed by each lane are counted without waiting on the take, and the
  // lane that was taken last picks its count a clock later, where the open count
  // and the ahead close use it.
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      for (int l = 0; l < 2; l++) pass_count_nxt[i][l] = count_look(run_open[i][l]);
    end
    for (int l = 0; l < 2; l++) begin
      pass_late[l] = pass_lane_r[1] ? pass_count_r[1][l] : pass_lane_r[0] ? pass_count_r[0][l] : '0;
      if (close_all_r[l]) pass_late[l] = '0;
    end
    for (int i = 0; i < LANES; i++) begin
      close_pass[i] = close_all_r[1] ? pass_count_r[i][1] : close_all_r[0] ? pass_count_r[i][0] : '0;
    end
  end

  // qualified by pass_lane_r and close_all_r
  always_ff @(posedge i_clk) begin
    pass_count_r <= pass_count_nxt;
  end
  assign o_delay_full = (lane_valid_r[0] ? lane_r[0].full : '0)
      + (lane_valid_r[1] ? lane_r[1].full : '0);

  always_comb begin
    for (int l = 0; l < 2; l++) o_line_empty[l] = head_r[l] == tail_r[l];
    o_bound_valid = 1'b0;
    o_bound = '0;
    for (int i = LANES - 1; i >= 0; i--) begin
      if (lane_valid_r[i] && lane_r[i].match.single) begin
        o_bound_valid = 1'b1;
        o_bound = lane_r[i].match.entry.stamp;
      end
    end
  end

`ifndef SYNTHESIS
  // one epoch per line keeps at most OPEN_MAX windows around a live single
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live[0] |-> count_look(
      covered[0][0]
  ) <= 4'(OPEN_MAX) && count_look(
      covered[0][1]
  ) <= 4'(OPEN_MAX));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) take != '0 && live[0] |-> count_look(
      covered[0][0] & ~taken_drop[0]
  ) + count_look(
      covered[0][1] & ~taken_drop[1]
  ) <= 4'(OPEN_MAX));

  // a lane with windows of both lines is taken only with its drops registered
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take != '0 && live[0] && both_first
      |-> count_look(
      taken_drop[0]
  ) + count_look(
      taken_drop[1]
  ) == (excess ? dropped_count_r : '0));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      open_now[0] + open_now[1] <= LINE_COUNT_W'(DELAY_LINE_DEPTH));

  // the entries held are exactly those from the head to the tail
  function automatic logic [LINE_COUNT_W-1:0] held_count(
      logic [LINE_ROWS-1:0][LINE_BANKS-1:0] held);
    logic [LINE_COUNT_W-1:0] count;
    count = '0;
    for (int r = 0; r < LINE_ROWS; r++) count = count + LINE_COUNT_W'(ones(16'(held[r])));
    return count;
  endfunction

  function automatic logic [LINE_COUNT_W-1:0] stored_count(logic [1:0] store, logic [1:0] tag,
                                                           logic line);
    return LINE_COUNT_W'(store[0] && tag[0] == line) + LINE_COUNT_W'(store[1] && tag[1] == line);
  endfunction

  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_count(
      held_r[0]
  ) + stored_count(
      store_r, store_tag_r, 1'b0
  ) == line_ptr_diff(
      tail_r[0], head_r[0]
  ) && held_count(
      held_r[1]
  ) + stored_count(
      store_r, store_tag_r, 1'b1
  ) == line_ptr_diff(
      tail_r[1], head_r[1]
  ));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) line_ptr_diff(
      tail_r[0], head_r[0]
  ) <= LINE_COUNT_W'(LINE_DEPTH) && line_ptr_diff(
      tail_r[1], head_r[1]
  ) <= LINE_COUNT_W'(LINE_DEPTH));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) line_ptr_diff(
      end_r[0], head_r[0]
  ) <= line_ptr_diff(
      tail_r[0], head_r[0]
  ) && line_ptr_diff(
      end_r[1], head_r[1]
  ) <= line_ptr_diff(
      tail_r[1], head_r[1]
  ));

  // the decoded end positions follow the end pointers
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      end_bank_r[0][end_r[0].pos.bank] && end_bank_r[1][end_r[1].pos.bank]
      && end_row_at_r[0][0][end_r[0].pos.bank == '0 ? end_r[0].pos.row : end_r[0].pos.row + 1'b1]);

  // every position holds a bank below LINE_BANKS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      end_r[0].pos.bank < BANK_W'(LINE_BANKS) && end_r[1].pos.bank < BANK_W'(LINE_BANKS)
      && tail_r[0].pos.bank < BANK_W'(LINE_BANKS) && tail_r[1].pos.bank < BANK_W'(LINE_BANKS)
      && head_r[0].pos.bank < BANK_W'(LINE_BANKS) && head_r[1].pos.bank < BANK_W'(LINE_BANKS));
`endif

endmodule
