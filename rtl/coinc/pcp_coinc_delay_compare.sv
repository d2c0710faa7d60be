module pcp_coinc_delay_compare
  import pcp_pkg::*;
  import pcp_coinc_pkg::*;
(
    input  logic                                                  i_clk,
    input  logic                                                  i_rst_n,
    input  pairing_t                                              i_settings  [    2],
    input  logic                                                  i_advance,
    // from the admission
    input  delay_lane_t                                           i_lanes     [LANES],
    input  delay_group_t                                          i_group,
    input  opener_t                                               i_head      [    2][   2],
    input  logic         [               1:0][     1:0]           i_head_valid,
    input  logic         [TIME_W-1:START_W-2]                     i_base,
    input  logic         [   HIGH_PART_W-1:0]                     i_base_up,
    // windows open in the slots, from the resolve stage
    input  logic         [               1:0][LOOK-1:0]           i_open,
    output logic         [               1:0]                     o_free_count[    2],
    input  logic         [               1:0]                     i_load_count[    2],
    input  logic         [               1:0]                     i_load_first,
    output logic         [               1:0][LOOK-1:0]           o_load,
    // the windows in their slots, with their start order
    output partner_t                                              o_window    [    2][LOOK],
    output logic         [               1:0][LOOK-1:0][LOOK-1:0] o_older,
    output logic         [               1:0][LOOK-1:0][LOOK-1:0] o_cross,
    // to the resolve stage
    output delay_lane_t                                           o_lanes     [LANES],
    output delay_group_t                                          o_group,
    output logic         [         LANES-1:0][     1:0][LOOK-1:0] o_covered,
    output logic         [         LANES-1:0][     1:0][LOOK-1:0] o_passed,
    output logic         [         LANES-1:0][     1:0][LOOK-1:0] o_pass,
    output sum_t                                                  o_sum       [LANES][   2][LOOK]
);

  localparam int SLOT_W = $clog2(LOOK);

  // each window's start and end split at START_W, for compares without a
  // subtraction
  typedef struct packed {
    logic [HIGH_PART_W-1:0] high;
    start_t                 low;
  } point_t;

  point_t start_r[2][LOOK];
  point_t finish_r[2][LOOK];
  partner_t window_r[2][LOOK];
  logic [1:0][LOOK-1:0][LOOK-1:0] older_r;
  logic [1:0][LOOK-1:0][LOOK-1:0] cross_r;

  // a window that starts before another, or with it and opened earlier
  function automatic logic ranks_before(start_t start_a, seq_t seq_a, start_t start_b, seq_t seq_b);
    start_t diff;
    diff = start_sub(start_b, start_a);
    return (!diff[START_W-1] && diff != '0) || (diff == '0 && seq_before(seq_a, seq_b));
  endfunction

  // Loads from the line heads into the first two free slots, as the admission
  // chooses them. A slot closed in the resolve stage is free from the next
  // clock, after its last update.
  logic [SLOT_W-1:0] free_slot[2][2];
  opener_t loaded[2][2];
  point_t head_start[2][2];
  point_t head_finish[2][2];

  // A head lies less than 2^(START_W - 2) after the base, so its high part is
  // the base's or one more.
  function automatic point_t place_point(start_t low, logic [TIME_W-1:START_W-2] base,
                                         logic [HIGH_PART_W-1:0] base_up);
    point_t point;
    logic   carry;
    carry = base[START_W-1:START_W-2] == 2'b11 && low[START_W-1:START_W-2] == 2'b00;
    point.low = low;
    point.high = carry ? base_up : base[TIME_W-1:START_W];
    return point;
  endfunction

  always_comb begin
    for (int t = 0; t < 2; t++) begin
      logic [1:0] found;
      found = '0;
      free_slot[t] = '{default: '0};
      for (int i = LOOK - 1; i >= 0; i--) begin
        if (!i_open[t][i]) begin
          free_slot[t][1] = free_slot[t][0];
          free_slot[t][0] = SLOT_W'(i);
          found = {found[0], 1'b1};
        end
      end
      o_free_count[t] = {1'b0, found[0]} + {1'b0, found[1]};
      o_load[t] = '0;
      for (int h = 0; h < 2; h++) begin
        if (2'(h) < i_load_count[t]) o_load[t][free_slot[t][h]] = 1'b1;
      end
      for (int h = 0; h < 2; h++) begin
        loaded[t][h] = i_head[t][i_load_first[t]?1 : h];
        head_start[t][h] = place_point(loaded[t][h].start, i_base, i_base_up);
        head_finish[t][h] = place_point(loaded[t][h].finish, i_base, i_base_up);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < 2; t++) begin
      for (int h = 0; h < 2; h++) begin
        if (2'(h) < i_load_count[t]) begin
          start_r[t][free_slot[t][h]]  <= head_start[t][h];
          finish_r[t][free_slot[t][h]] <= head_finish[t][h];
          window_r[t][free_slot[t][h]] <= loaded[t][h].partner;
        end
      end
    end
  end

  // Start order of each head against the windows of the other tag and against
  // the other tag's heads, registered with the loads of the clock and written
  // into the order matrices in the next one, before the resolve stage reads
  // them.
  logic [1:0][1:0][LOOK-1:0] head_after_r;
  logic [1:0][1:0] heads_after_r;
  logic [1:0][1:0] loaded_r;
  logic [SLOT_W-1:0] loaded_slot_r[2][2];
  logic [1:0] loaded_first_r;
  logic [1:0][LOOK-1:0] open_before_r;

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < 2; t++) begin
      for (int g = 0; g < 2; g++) begin
        for (int j = 0; j < LOOK; j++) begin
          head_after_r[t][g][j] <= ranks_before(
              start_r[1-t][j].low,
              window_r[1-t][j].seq,
              i_head[t][g].start,
              i_head[t][g].partner.seq
          );
        end
      end
    end
    // [g0][g1]: head g1 of tag 1 ranks before head g0 of tag 0
    for (int g0 = 0; g0 < 2; g0++) begin
      for (int g1 = 0; g1 < 2; g1++) begin
        heads_after_r[g0][g1] <= ranks_before(
            i_head[1][g1].start,
            i_head[1][g1].partner.seq,
            i_head[0][g0].start,
            i_head[0][g0].partner.seq
        );
      end
    end
    loaded_slot_r  <= free_slot;
    loaded_first_r <= i_load_first;
    open_before_r  <= i_open;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) loaded_r <= '0;
    else begin
      for (int t = 0; t < 2; t++) loaded_r[t] <= {i_load_count[t] == 2'd2, i_load_count[t] != '0};
    end
  end

  // Within a tag the windows load in start order, so every window that was
  // open is older than a new one.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      older_r <= '0;
      cross_r <= '0;
    end else begin
      for (int t = 0; t < 2; t++) begin
        for (int h = 0; h < 2; h++) begin
          if (loaded_r[t][h]) begin
            for (int j = 0; j < LOOK; j++) older_r[t][j][loaded_slot_r[t][h]] <= 1'b0;
          end
        end
        for (int h = 0; h < 2; h++) begin
          if (loaded_r[t][h]) begin
            logic g;
            g = loaded_first_r[t] || h == 1;
            for (int j = 0; j < LOOK; j++) begin
              older_r[t][loaded_slot_r[t][h]][j] <= open_before_r[t][j] ||
                  (h == 1 && SLOT_W'(j) == loaded_slot_r[t][0]);
              cross_r[t][loaded_slot_r[t][h]][j] <= head_after_r[t][g][j];
              cross_r[1-t][j][loaded_slot_r[t][h]] <= !head_after_r[t][g][j];
            end
          end
        end
      end
      for (int h0 = 0; h0 < 2; h0++) begin
        for (int h1 = 0; h1 < 2; h1++) begin
          if (loaded_r[0][h0] && loaded_r[1][h1]) begin
            logic g0;
            logic g1;
            g0 = loaded_first_r[0] || h0 == 1;
            g1 = loaded_first_r[1] || h1 == 1;
            cross_r[0][loaded_slot_r[0][h0]][loaded_slot_r[1][h1]] <= heads_after_r[g0][g1];
            cross_r[1][loaded_slot_r[1][h1]][loaded_slot_r[0][h0]] <= !heads_after_r[g0][g1];
          end
        end
      end
    end
  end

  assign o_window = window_r;
  assign o_older  = older_r;
  assign o_cross  = cross_r;

  // every lane against every open window of both tags
  logic [LANES-1:0][1:0][LOOK-1:0] covered;
  logic [LANES-1:0][1:0][LOOK-1:0] passed;
  logic [LANES-1:0][1:0][LOOK-1:0] pass;
  sum_t sum[LANES][2][LOOK];

  logic [LANES-1:0] lane_valid;

  // A lane at or after a point: the high parts equal and the low ones in order,
  // or the lane's high part one more. Nothing in a list starts more than
  // 2^START_W after a lane, so any other high part lies far before it.
  function automatic logic at_or_after(time_t stamp, logic [HIGH_PART_W-1:0] stamp_up,
                                       point_t point);
    logic [HIGH_PART_W-1:0] high;
    high = stamp[TIME_W-1:START_W];
    if (high == point.high) return at_least(63'(stamp[START_W-1:0]), 63'(point.low));
    if (stamp_up == point.high) return 1'b0;
    return 1'b1;
  endfunction

  function automatic logic after(time_t stamp, logic [HIGH_PART_W-1:0] stamp_up, point_t point);
    logic [HIGH_PART_W-1:0] high;
    high = stamp[TIME_W-1:START_W];
    if (high == point.high) return !at_least(63'(point.low), 63'(stamp[START_W-1:0]));
    if (stamp_up == point.high) return 1'b0;
    return 1'b1;
  endfunction

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      lane_valid[l] = i_lanes[l].kind != LANE_NONE;
      for (int t = 0; t < 2; t++) begin
        for (int i = 0; i < LOOK; i++) begin
          logic begun;
          logic beyond;
          begun = at_or_after(i_lanes[l].entry.stamp, i_lanes[l].up, start_r[t][i]);
          beyond = after(i_lanes[l].entry.stamp, i_lanes[l].up, finish_r[t][i]);
          covered[l][t][i] = lane_valid[l] && i_open[t][i] && begun && !beyond;
          passed[l][t][i] = lane_valid[l] && i_open[t][i] && beyond;
          pass[l][t][i] =
              pass_bit(i_settings[t].fov_mask, window_r[t][i].sector, i_lanes[l].sector);
          sum[l][t][i] = energy_sum(window_r[t][i].energy, i_lanes[l].energy);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int l = 0; l < LANES; l++) o_lanes[l] <= '0;
      o_group <= '0;
    end else if (i_advance) begin
      o_lanes <= i_lanes;
      o_group <= i_group;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      o_covered <= covered;
      o_passed  <= passed;
      o_pass    <= pass;
      o_sum     <= sum;
    end
  end

`ifndef SYNTHESIS
  // a window is loaded only into a slot that no window holds
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_load & i_open) == '0);

  // a lane lies in a window or has passed it, not both
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (covered & passed) == '0);

  // The lists hold every window that started at or before an admitted live
  // single, so the oldest window still in a line starts after it.
  for (genvar l = 0; l < LANES; l++) begin : g_loaded_check
    for (genvar t = 0; t < 2; t++) begin : g_tag
      point_t oldest;
      assign oldest = place_point(i_head[t][0].start, i_base, i_base_up);
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_lanes[l].kind == LANE_LIVE && i_head_valid[t][0] |->
          stamp_before(
          i_lanes[l].entry.stamp, {oldest.high, oldest.low}
      ));
    end
  end
`endif

endmodule
