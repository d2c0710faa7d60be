module pcp_coinc_delay
  import pcp_pkg::*;
  import pcp_coinc_pkg::*;
(
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  match_t                                     i_lanes        [LANES],
    input  logic    [       LANES-1:0]                 i_lane_valid,
    output logic    [             1:0]                 o_take,
    output lane_t                                      o_lanes        [LANES],
    output logic    [       LANES-1:0]                 o_lane_valid,
    output opener_t                                    o_opener       [    2][LINE_DEPTH],
    input  logic    [             1:0][LINE_DEPTH-1:0] i_hit,
    input  seq_t                                       i_last_hit     [    2][LINE_DEPTH],
    input  seq_t                                       i_emit,
    output logic    [             1:0]                 o_line_empty,
    input  logic    [             1:0]                 i_close_all,
    output logic    [LINE_COUNT_W-1:0]                 o_closed_count,
    output logic    [             3:0]                 o_delay_full,
    output logic    [             1:0]                 o_push,
    output logic    [             1:0][    LINE_W-1:0] o_push_slot,
    output logic    [             1:0]                 o_push_tag,
    output logic                                       o_pending_valid,
    output time_t                                      o_pending
);

  localparam int PTR_W = LINE_PTR_W;

  typedef logic [PTR_W-1:0] ptr_t;

  opener_t line_r[2][LINE_DEPTH];
  logic [1:0][LANES-1:0] line_write;
  logic [LINE_W-1:0] line_write_index[2][LANES];
  opener_t line_entry[LANES];
  logic [1:0][LINE_DEPTH-1:0] closed_r, closed_nxt;
  ptr_t head_r[2], head_nxt[2];
  ptr_t end_r[2], end_nxt[2];
  ptr_t end_seen_r[2];
  ptr_t tail_r[2], tail_nxt[2];
  logic [LINE_COUNT_W-1:0] open_r[2], open_nxt[2];
  logic [31:0] delay_full_r, delay_full_nxt;
  lane_t lane_r[LANES], lane_nxt[LANES];
  logic [LANES-1:0] lane_valid_r, lane_valid_nxt;

  // per lane and line, positions from the end pointer
  logic [LANES-1:0] live;
  logic [LANES-1:0][1:0][LOOK-1:0] started;
  logic [LANES-1:0][1:0][LOOK-1:0] ended;
  logic [LANES-1:0][1:0][LOOK-1:0] covered;
  logic [WINDOW_W-1:0] age[LANES][2][LOOK];
  logic [LANES-1:0] overflow;
  logic [LANES-1:0][1:0][PTR_W-1:0] passed;
  logic [LANES-1:0][1:0][LINE_COUNT_W-1:0] passed_open;
  logic [1:0][LOOK-1:0] dropped;
  logic [3:0] dropped_count;
  logic [3:0] second_count;
  logic [LANES-1:0] opens;
  logic [LANES-1:0] room;
  logic second_clear;
  logic [1:0] take;

  // where each lane falls against the delayed windows
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      live[i] = i_lane_valid[i] && i_lanes[i].single;
      for (int l = 0; l < 2; l++) begin
        ptr_t used;
        logic run;
        logic [LINE_COUNT_W-1:0] count;
        used = line_ptr_diff(tail_r[l], end_r[l]);
        run = 1'b1;
        passed[i][l] = '0;
        count = '0;
        for (int k = 0; k < LOOK; k++) begin
          logic [LINE_W-1:0] index;
          time_t diff;
          index = line_index(line_ptr_add(end_r[l], ptr_t'(k)));
          diff = i_lanes[i].info.stamp - line_r[l][index].start;
          age[i][l][k] = diff[WINDOW_W-1:0];
          started[i][l][k] = live[i] && (ptr_t'(k) < used) && !diff[TIME_W-1];
          ended[i][l][k] = started[i][l][k] && ((diff[TIME_W-1:WINDOW_W] != '0)
              || (diff[WINDOW_W-1:0] > line_r[l][index].window));
          covered[i][l][k] = started[i][l][k] && !ended[i][l][k] && !closed_r[l][index];
          run = run && ended[i][l][k];
          if (run) begin
            passed[i][l] = passed[i][l] + 1'b1;
            count = count + LINE_COUNT_W'(!closed_r[l][index]);
          end
        end
        passed_open[i][l] = count;
      end
      overflow[i] = started[i][0][LOOK-1] || started[i][1][LOOK-1];
    end
  end

  // past OPEN_MAX windows around the first lane, the ones that start latest close
  always_comb begin
    logic [LOOK-1:0][LOOK-1:0] other_first;
    logic [LINE_W-1:0] own;
    logic [LINE_W-1:0] other;
    logic [4:0] rank0;
    logic [4:0] rank1;
    rank0 = '0;
    rank1 = '0;
    for (int k = 0; k < LOOK; k++) begin
      for (int m = 0; m < LOOK; m++) begin
        own = line_index(line_ptr_add(end_r[0], ptr_t'(k)));
        other = line_index(line_ptr_add(end_r[1], ptr_t'(m)));
        other_first[k][m] = (age[0][1][m] > age[0][0][k]) || ((age[0][1][m] == age[0][0][k])
            && seq_before(line_r[1][other].seq, line_r[0][own].seq));
      end
    end
    dropped = '0;
    if (count_look(covered[0][0]) + count_look(covered[0][1]) > 4'(OPEN_MAX)) begin
      for (int k = 0; k < LOOK; k++) begin
        rank0 = 5'(count_look(covered[0][0] & LOOK'((1 << k) - 1)));
        rank1 = 5'(count_look(covered[0][1] & LOOK'((1 << k) - 1)));
        for (int m = 0; m < LOOK; m++) begin
          rank0 = rank0 + 5'(covered[0][1][m] && other_first[k][m]);
          rank1 = rank1 + 5'(covered[0][0][m] && !other_first[m][k]);
        end
        dropped[0][k] = covered[0][0][k] && rank0 >= 5'(OPEN_MAX);
        dropped[1][k] = covered[0][1][k] && rank1 >= 5'(OPEN_MAX);
      end
    end
    dropped_count = count_look(dropped[0]) + count_look(dropped[1]);
    second_count  = count_look(covered[1][0]) + count_look(covered[1][1]);
  end

  // openers and their room in the line
  always_comb begin
    logic [LINE_COUNT_W+1:0] total;
    logic [LINE_COUNT_W+1:0] first_after;
    logic [LINE_COUNT_W+1:0] second_after;
    logic same;
    logic [1:0] tags;
    total = (LINE_COUNT_W + 2)'(open_r[0]) + (LINE_COUNT_W + 2)'(open_r[1]);
    first_after = total - (LINE_COUNT_W + 2)'(passed_open[0][0])
        - (LINE_COUNT_W + 2)'(passed_open[0][1]) - (LINE_COUNT_W + 2)'(dropped_count);
    opens[0] = live[0] && first_after < (LINE_COUNT_W + 2)'(DELAY_LINE_DEPTH);
    second_after = total - (LINE_COUNT_W + 2)'(passed_open[1][0])
        - (LINE_COUNT_W + 2)'(passed_open[1][1]) + (LINE_COUNT_W + 2)'(opens[0]);
    opens[1] = live[1] && second_after < (LINE_COUNT_W + 2)'(DELAY_LINE_DEPTH);
    tags[0] = i_lanes[0].info.tag;
    tags[1] = i_lanes[1].info.tag;
    same = opens[0] && tags[0] == tags[1];
    room[0] = !opens[0] || (line_ptr_diff(tail_r[tags[0]], head_r[tags[0]]) < ptr_t'(LINE_DEPTH));
    room[1] = !opens[1] ||
        (line_ptr_diff(tail_r[tags[1]], head_r[tags[1]]) + ptr_t'(same) < ptr_t'(LINE_DEPTH));
  end

  // a second single at least DELAY_MIN after the first cannot fall in its window
  always_comb begin
    time_t gap;
    gap = i_lanes[1].info.stamp - i_lanes[0].info.stamp;
    second_clear = !opens[0] || ((gap[TIME_W-1:13] == '0) && (gap[12:0] < 13'(DELAY_MIN)));
  end

  always_comb begin
    take = 2'd0;
    if (i_lane_valid[0] && (!live[0] || (!overflow[0] && room[0]))) begin
      take = 2'd1;
      if (i_lane_valid[1] && (dropped_count == '0) && (!live[1]
          || (!overflow[1] && room[1] && second_clear && second_count <= 4'(OPEN_MAX)))) begin
        take = 2'd2;
      end
    end
  end

  assign o_take = take;

  always_comb begin
    int last;
    logic [31:0] count;
    logic [1:0] tags;
    logic [1:0][LINE_COUNT_W-1:0] pushed;
    logic [LINE_COUNT_W-1:0] closing;
    logic [LINE_W-1:0] slot;
    logic [LINE_W-1:0] index;

    closed_nxt = closed_r;
    head_nxt = head_r;
    end_nxt = end_r;
    tail_nxt = tail_r;
    open_nxt = open_r;
    delay_full_nxt = delay_full_r;
    lane_nxt = lane_r;
    lane_valid_nxt = '0;
    o_delay_full = '0;
    o_closed_count = '0;
    tags[0] = i_lanes[0].info.tag;
    tags[1] = i_lanes[1].info.tag;
    pushed = '0;
    slot = '0;
    index = '0;
    o_push = '0;
    o_push_slot = '0;
    o_push_tag = tags;

    // passed windows close for good
    last = -1;
    if (take == 2'd0 && live[0]) last = 0;
    for (int i = 0; i < LANES; i++) if (take > 2'(i) && live[i]) last = i;
    if (last >= 0) begin
      for (int l = 0; l < 2; l++) begin
        end_nxt[l]  = line_ptr_add(end_r[l], passed[last][l]);
        open_nxt[l] = open_r[l] - passed_open[last][l];
      end
    end

    count = delay_full_r;
    for (int i = 0; i < LANES; i++) begin
      lane_nxt[i] = '0;
      lane_nxt[i].match = i_lanes[i];
      for (int l = 0; l < 2; l++) begin
        lane_nxt[i].base[l] = line_index(end_r[l]);
        lane_nxt[i].windows[l] = covered[i][l] & ~dropped[l];
      end
      if (take > 2'(i)) begin
        lane_valid_nxt[i] = 1'b1;
        if (live[i]) begin
          if (i == 0) begin
            for (int l = 0; l < 2; l++) begin
              for (int k = 0; k < LOOK; k++) begin
                if (dropped[l][k])
                  closed_nxt[l][line_index(line_ptr_add(end_r[l], ptr_t'(k)))] = 1'b1;
              end
              open_nxt[l] = open_nxt[l] - LINE_COUNT_W'(count_look(dropped[l]));
            end
            count = count + 32'(dropped_count);
            o_delay_full = o_delay_full + dropped_count;
          end
          if (opens[i]) begin
            slot = line_index(tail_nxt[tags[i]]);
            closed_nxt[tags[i]][slot] = 1'b0;
            o_push[i] = 1'b1;
            o_push_slot[i] = slot;
            tail_nxt[tags[i]] = line_ptr_add(tail_nxt[tags[i]], ptr_t'(1));
            pushed[tags[i]] = pushed[tags[i]] + 1'b1;
          end else begin
            count = count + 1'b1;
            o_delay_full = o_delay_full + 1'b1;
          end
        end
        if (i_lanes[i].item.kind == ITEM_TIME_MARK) begin
          lane_nxt[i].delay_full = count;
          count = '0;
        end
      end
    end
    delay_full_nxt = count;

    // ahead close of a line that the epoch hold gives up on
    closing = '0;
    for (int l = 0; l < 2; l++) begin
      if (i_close_all[l]) begin
        closing = closing + open_nxt[l];
        open_nxt[l] = '0;
        end_nxt[l] = tail_r[l];
      end
      open_nxt[l] = open_nxt[l] + pushed[l];
    end
    o_closed_count = closing;

    // windows behind the end pointer leave once their pairs are out
    for (int l = 0; l < 2; l++) begin
      for (int n = 0; n < 2; n++) begin
        index = line_index(head_nxt[l]);
        if (head_nxt[l] != end_seen_r[l] && (!i_hit[l][index] || seq_before(
                i_last_hit[l][index], i_emit
            ))) begin
          head_nxt[l] = line_ptr_add(head_nxt[l], ptr_t'(1));
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      closed_r <= '0;
      head_r <= '{default: '0};
      end_r <= '{default: '0};
      end_seen_r <= '{default: '0};
      tail_r <= '{default: '0};
      open_r <= '{default: '0};
      delay_full_r <= '0;
      lane_valid_r <= '0;
    end else begin
      closed_r <= closed_nxt;
      head_r <= head_nxt;
      end_r <= end_nxt;
      end_seen_r <= end_r;
      tail_r <= tail_nxt;
      open_r <= open_nxt;
      delay_full_r <= delay_full_nxt;
      lane_valid_r <= lane_valid_nxt;
    end
  end

  // new openers, qualified by the pointers
  always_comb begin
    logic [1:0] tags;
    ptr_t slot[2];
    tags[0] = i_lanes[0].info.tag;
    tags[1] = i_lanes[1].info.tag;
    slot[0] = tail_r[0];
    slot[1] = tail_r[1];
    line_write = '0;
    line_write_index = '{default: '0};
    for (int i = 0; i < LANES; i++) begin
      line_entry[i].start = i_lanes[i].info.stamp + time_t'(i_lanes[i].info.delay);
      line_entry[i].window = i_lanes[i].info.window;
      line_entry[i].crystal = i_lanes[i].info.crystal;
      line_entry[i].energy = i_lanes[i].info.energy;
      line_entry[i].policy = i_lanes[i].info.policy;
      line_entry[i].pass = i_lanes[i].info.pass;
      line_entry[i].seq = i_lanes[i].seq;
      if (take > 2'(i) && opens[i]) begin
        line_write[tags[i]][i] = 1'b1;
        line_write_index[tags[i]][i] = line_index(slot[tags[i]]);
        slot[tags[i]] = line_ptr_add(slot[tags[i]], ptr_t'(1));
      end
    end
  end

  // each line keeps its fields in three arrays, to stay under 4,096 bits each
  for (genvar l = 0; l < 2; l++) begin : g_line
    time_t start_r[LINE_DEPTH];
    logic [CRYSTAL_W+ENERGY_W+MAX_SECTORS-1:0] pair_r[LINE_DEPTH];
    logic [WINDOW_W+$bits(policy_e)+SEQ_W-1:0] order_r[LINE_DEPTH];

    always_ff @(posedge i_clk) begin
      for (int i = 0; i < LANES; i++) begin
        if (line_write[l][i]) begin
          start_r[line_write_index[l][i]] <= line_entry[i].start;
          pair_r[line_write_index[l][i]] <= {
            line_entry[i].crystal, line_entry[i].energy, line_entry[i].pass
          };
          order_r[line_write_index[l][i]] <= {
            line_entry[i].window, line_entry[i].policy, line_entry[i].seq
          };
        end
      end
    end

    always_comb begin
      for (int j = 0; j < LINE_DEPTH; j++) begin
        line_r[l][j].start = start_r[j];
        {line_r[l][j].crystal, line_r[l][j].energy, line_r[l][j].pass} = pair_r[j];
        {line_r[l][j].window, line_r[l][j].policy, line_r[l][j].seq} = order_r[j];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    lane_r <= lane_nxt;
  end

  assign o_lanes = lane_r;
  assign o_lane_valid = lane_valid_r;
  assign o_opener = line_r;

  always_comb begin
    for (int l = 0; l < 2; l++) o_line_empty[l] = head_r[l] == tail_r[l];
    o_pending_valid = 1'b0;
    o_pending = '0;
    for (int i = LANES - 1; i >= 0; i--) begin
      if (lane_valid_r[i] && lane_r[i].match.single) begin
        o_pending_valid = 1'b1;
        o_pending = lane_r[i].match.info.stamp;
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
      covered[0][0] & ~dropped[0]
  ) + count_look(
      covered[0][1] & ~dropped[1]
  ) <= 4'(OPEN_MAX));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) line_ptr_diff(
      tail_r[0], head_r[0]
  ) <= ptr_t'(LINE_DEPTH) && line_ptr_diff(
      tail_r[1], head_r[1]
  ) <= ptr_t'(LINE_DEPTH));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) line_ptr_diff(
      end_r[0], head_r[0]
  ) <= line_ptr_diff(
      tail_r[0], head_r[0]
  ) && line_ptr_diff(
      end_r[1], head_r[1]
  ) <= line_ptr_diff(
      tail_r[1], head_r[1]
  ));
`endif

endmodule
