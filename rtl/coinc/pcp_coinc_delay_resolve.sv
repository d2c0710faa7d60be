module pcp_coinc_delay_resolve
  import pcp_pkg::*;
  import pcp_coinc_pkg::*;
#(
    parameter int unsigned LINE_CW = 7
) (
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    input  logic                                              i_advance,
    input  logic         [         1:0]                       i_close_all,
    // from the compare stage
    input  delay_lane_t                                       i_lanes        [LANES],
    input  delay_group_t                                      i_group,
    input  logic         [   LANES-1:0][       1:0][LOOK-1:0] i_covered,
    input  logic         [   LANES-1:0][       1:0][LOOK-1:0] i_passed,
    input  logic         [   LANES-1:0][       1:0][LOOK-1:0] i_pass,
    input  sum_t                                              i_sum          [LANES][   2][LOOK],
    input  partner_t                                          i_window       [    2][LOOK],
    input  logic         [         1:0][  LOOK-1:0][LOOK-1:0] i_older,
    input  logic         [         1:0][  LOOK-1:0][LOOK-1:0] i_cross,
    input  logic         [         1:0][  LOOK-1:0]           i_load,
    input  logic         [ LINE_CW-1:0]                       i_line_count   [    2],
    input  seq_t                                              i_release,
    output logic         [         1:0][  LOOK-1:0]           o_open,
    // credits
    output logic         [CREDIT_W-1:0]                       o_return_closed[    2],
    output logic         [CREDIT_W-1:0]                       o_return_extra [    2],
    output logic         [ PLACE_W-1:0]                       o_return_place [    2],
    output logic         [CREDIT_W-1:0]                       o_hold_return,
    output logic         [CREDIT_W-1:0]                       o_hold_pending,
    output logic         [CREDIT_W-1:0]                       o_orphan,
    // final state to the delay-line slots
    output logic         [         1:0][  LOOK-1:0]           o_close,
    output line_close_t                                       o_close_state  [    2][LOOK],
    output logic         [         1:0]                       o_close_all,
    output seq_t                                              o_release,
    output logic         [CREDIT_W-1:0]                       o_closed_count,
    // to the rank stage
    output logic                                              o_valid,
    output entry_t                                            o_entries      [LANES],
    output logic         [   LANES-1:0]                       o_single,
    output logic         [   LANES-1:0]                       o_token,
    output logic         [   LANES-1:0][FULL_W-1:0]           o_window_full,
    output logic         [   LANES-1:0][       3:0]           o_delay_full,
    output logic         [         1:0][  LOOK-1:0]           o_kept         [LANES],
    output sector_t                                           o_sector       [LANES],
    output energy_t                                           o_energy       [LANES],
    output partner_t                                          o_windows      [    2][LOOK],
    output seq_t                                              o_next,
    output logic                                              o_last,
    output time_t                                             o_time
);

  logic [1:0][LOOK-1:0] open_r;
  window_state_t state_r[2][LOOK];
  logic [CREDIT_W-1:0] orphan_r;

  // what each lane does here
  logic [LANES-1:0] live;
  logic [LANES-1:0] closer;
  logic [LANES-1:0] horizon;
  logic [LANES-1:0] takes_orphan;

  always_comb begin
    // the stall gates the results at the end, off the window paths
    for (int l = 0; l < LANES; l++) begin
      live[l] = i_lanes[l].kind == LANE_LIVE;
      closer[l] = i_lanes[l].kind == LANE_LIVE || i_lanes[l].kind == LANE_PROBE;
      horizon[l] = i_lanes[l].kind == LANE_HORIZON;
    end
    takes_orphan[0] = closer[0];
    takes_orphan[1] = closer[1] && !closer[0];
  end

  // Lane 0 keeps the OPEN_MAX earliest of the windows it lies in that are not
  // full. Lane 1 moves only while one tag has windows, where a single lies in
  // at most OPEN_MAX of them, so it needs no rank.
  logic [1:0][LOOK-1:0] covered0;
  logic [1:0][LOOK-1:0] eligible0;
  logic [1:0][LOOK-1:0] keep0;
  logic [1:0][LOOK-1:0] lost0;
  logic [1:0][LOOK-1:0] covered1;
  logic [1:0][LOOK-1:0] keep1;
  logic [1:0][LOOK-1:0] lost1;
  logic [1:0][LOOK-1:0] closed0;
  logic [1:0][LOOK-1:0] closed1;
  logic [1:0][LOOK-1:0] closed_horizon;
  logic [1:0][LOOK-1:0] closed_hold;
  logic [1:0][LOOK-1:0] closing;

  // The horizon closes the windows it has passed before any lane of its
  // clock is applied. It never shares a clock with a lane, because it follows
  // the last one.
  always_comb begin
    for (int t = 0; t < 2; t++) begin
      for (int i = 0; i < LOOK; i++) begin
        closed_horizon[t][i] = open_r[t][i] &&
            ((horizon[0] && i_passed[0][t][i]) || (horizon[1] && i_passed[1][t][i]));
      end
    end
  end

  always_comb begin
    for (int t = 0; t < 2; t++) begin
      for (int i = 0; i < LOOK; i++) begin
        covered0[t][i]  = open_r[t][i] && live[0] && i_covered[0][t][i] && !closed_horizon[t][i];
        eligible0[t][i] = covered0[t][i] && state_r[t][i].count != 4'(OPEN_MAX);
      end
    end
    for (int t = 0; t < 2; t++) begin
      for (int i = 0; i < LOOK; i++) begin
        logic [4:0] ahead;
        logic full1;
        ahead = ones(16'(eligible0[t] & i_older[t][i])) + ones(16'(eligible0[1-t] & i_cross[t][i]));
        keep0[t][i] = eligible0[t][i] && ahead < 5'(OPEN_MAX);
        lost0[t][i] = covered0[t][i] && !keep0[t][i];
        covered1[t][i] = open_r[t][i] && live[1] && i_covered[1][t][i] && !lost0[t][i] &&
            !closed_horizon[t][i];
        full1 = state_r[t][i].count + 4'(keep0[t][i]) == 4'(OPEN_MAX);
        keep1[t][i] = covered1[t][i] && !full1;
        lost1[t][i] = covered1[t][i] && full1;
        closed0[t][i] = lost0[t][i] ||
            (open_r[t][i] && closer[0] && i_passed[0][t][i] && !closed_horizon[t][i]);
        closed1[t][i] = !closed0[t][i] && (lost1[t][i] ||
            (open_r[t][i] && closer[1] && i_passed[1][t][i] && !closed_horizon[t][i]));
        closed_hold[t][i] = i_close_all[t] && open_r[t][i] &&
            (!i_advance || (!closed0[t][i] && !closed1[t][i] && !closed_horizon[t][i]));
        closing[t][i] = (i_advance && (closed0[t][i] || closed1[t][i] || closed_horizon[t][i])) ||
            closed_hold[t][i];
      end
    end
  end

  // multiplicity, live count and best partner of every window, in place
  window_state_t state_nxt[2][LOOK];

  always_comb begin
    for (int t = 0; t < 2; t++) begin
      for (int i = 0; i < LOOK; i++) begin
        window_state_t state;
        logic first_better;
        logic second_better;
        logic second_beats_first;
        logic [1:0] wins;
        state = state_r[t][i];
        // the sum compares do not wait for the keep decision
        first_better = i_pass[0][t][i] &&
            (!state.score.best_valid || above(16'(i_sum[0][t][i]), 16'(state.score.best_sum)));
        second_better = i_pass[1][t][i] &&
            (!state.score.best_valid || above(16'(i_sum[1][t][i]), 16'(state.score.best_sum)));
        second_beats_first = i_pass[1][t][i] && above(16'(i_sum[1][t][i]), 16'(i_sum[0][t][i]));
        wins[0] = keep0[t][i] && first_better;
        wins[1] = keep1[t][i] && (wins[0] ? second_beats_first : second_better);
        state.count = state.count + 4'(keep0[t][i]) + 4'(keep1[t][i]);
        state.score.mult = mult_add(state.score.mult, {1'b0, keep0[t][i]} + {1'b0, keep1[t][i]});
        if (wins[1]) begin
          state.score.best_valid = 1'b1;
          state.score.best_sum = i_sum[1][t][i];
          state.score.best = i_lanes[1].entry.seq;
        end else if (wins[0]) begin
          state.score.best_valid = 1'b1;
          state.score.best_sum = i_sum[0][t][i];
          state.score.best = i_lanes[0].entry.seq;
        end
        if (!i_advance) state = state_r[t][i];
        if (i_load[t][i]) state = '0;
        state_nxt[t][i] = state;
      end
    end
  end

  // Credits. Each closer gives back the windows it closed and those it closed
  // without a slot in the line; the first also takes the windows that the
  // horizon closed before it. The two parts are handed over apart, and the
  // admission adds them in the next clock. The hold's credits are counted
  // over two clocks and then go to the pool.
  logic [CREDIT_W-1:0] orphan_nxt;
  logic [1:0][LOOK-1:0] hold_mask_r;
  logic [CREDIT_W-1:0] hold_lines_r;

  always_comb begin
    o_return_closed[0] = CREDIT_W'(ones(16'(closed0[0]))) + CREDIT_W'(ones(16'(closed0[1])));
    o_return_closed[1] = CREDIT_W'(ones(16'(closed1[0]))) + CREDIT_W'(ones(16'(closed1[1])));
    for (int l = 0; l < LANES; l++) begin
      o_return_extra[l] = CREDIT_W'(i_lanes[l].swept) + (takes_orphan[l] ? orphan_r : '0);
      if (!i_advance || !closer[l]) begin
        o_return_closed[l] = '0;
        o_return_extra[l]  = '0;
      end
    end
    orphan_nxt = (takes_orphan != '0) ? '0 : orphan_r;
    orphan_nxt = orphan_nxt + CREDIT_W'(ones(16'(closed_horizon[0]))) +
        CREDIT_W'(ones(16'(closed_horizon[1])));
    if (horizon[0]) orphan_nxt = orphan_nxt + CREDIT_W'(i_lanes[0].swept);
    if (!i_advance) orphan_nxt = orphan_r;
  end

  assign o_return_place[0] = i_lanes[0].place;
  assign o_return_place[1] = i_lanes[1].place;
  assign o_orphan = orphan_r;
  assign o_open = open_r;
  assign o_hold_pending = CREDIT_W'(ones(
      16'(hold_mask_r[0])
  )) + CREDIT_W'(ones(
      16'(hold_mask_r[1])
  )) + hold_lines_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
      orphan_r <= '0;
      hold_mask_r <= '0;
      hold_lines_r <= '0;
      o_hold_return <= '0;
      o_closed_count <= '0;
      o_close <= '0;
      o_close_all <= '0;
    end else begin
      open_r <= (open_r & ~closing) | i_load;
      orphan_r <= orphan_nxt;
      hold_mask_r <= closed_hold;
      hold_lines_r <= (i_close_all[0] ? CREDIT_W'(i_line_count[0]) : '0) +
          (i_close_all[1] ? CREDIT_W'(i_line_count[1]) : '0);
      o_hold_return <= o_hold_pending;
      o_closed_count <= o_hold_pending;
      o_close <= closing;
      o_close_all <= i_close_all;
    end
  end

  // a closed window's final state reaches its delay-line slot a clock later
  always_ff @(posedge i_clk) begin
    state_r   <= state_nxt;
    o_release <= i_release;
    for (int t = 0; t < 2; t++) begin
      for (int i = 0; i < LOOK; i++) begin
        o_close_state[t][i].id <= i_window[t][i].id;
        o_close_state[t][i].mult <= state_nxt[t][i].score.mult;
        o_close_state[t][i].best_valid <= state_nxt[t][i].score.best_valid;
        o_close_state[t][i].best <= state_nxt[t][i].score.best;
      end
    end
  end

  // the lanes to the rank stage, with the windows each one kept
  logic entries_valid;

  always_comb begin
    entries_valid = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      if (i_lanes[l].kind == LANE_LIVE || i_lanes[l].kind == LANE_DROPPED ||
          i_lanes[l].kind == LANE_TOKEN)
        entries_valid = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_valid <= 1'b0;
    else if (i_advance) o_valid <= entries_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      for (int l = 0; l < LANES; l++) begin
        o_entries[l] <= i_lanes[l].entry;
        o_single[l] <= i_lanes[l].kind == LANE_LIVE;
        o_token[l] <= i_lanes[l].kind == LANE_TOKEN;
        o_window_full[l] <= i_lanes[l].full;
        o_sector[l] <= i_lanes[l].sector;
        o_energy[l] <= i_lanes[l].energy;
      end
      o_kept[0] <= keep0;
      o_kept[1] <= keep1;
      o_delay_full[0] <= 4'(i_lanes[0].kind == LANE_LIVE && i_lanes[0].refused) + 4'(ones(
          16'(lost0[0])
      ) + ones(
          16'(lost0[1])
      ));
      o_delay_full[1] <= 4'(i_lanes[1].kind == LANE_LIVE && i_lanes[1].refused) + 4'(ones(
          16'(lost1[0])
      ) + ones(
          16'(lost1[1])
      ));
      o_windows <= i_window;
      o_next <= i_group.next;
      o_last <= i_group.last;
      o_time <= i_group.stamp;
    end
  end

`ifndef SYNTHESIS
  // within one tag no live single lies in more than OPEN_MAX windows
  for (genvar l = 0; l < LANES; l++) begin : g_open_max
    for (genvar t = 0; t < 2; t++) begin : g_tag
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_advance && i_lanes[l].kind == LANE_LIVE |->
          ones(
          16'(open_r[t] & i_covered[l][t])
      ) <= 5'(OPEN_MAX));
    end
  end

  // a lane keeps at most OPEN_MAX windows, and lane 1 never needs the rank
  logic [1:0][LOOK-1:0] second_open;
  assign second_open = covered1 & ~lost1;

  assert property (@(posedge i_clk) disable iff (!i_rst_n) ones(
      16'(keep0[0])
  ) + ones(
      16'(keep0[1])
  ) <= 5'(OPEN_MAX) && ones(
      16'(second_open[0])
  ) + ones(
      16'(second_open[1])
  ) <= 5'(OPEN_MAX));

  // no slot is loaded while this stage can still update it
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_load & open_r) == '0);

  // a window takes at most OPEN_MAX live singles
  for (genvar t = 0; t < 2; t++) begin : g_count
    for (genvar i = 0; i < LOOK; i++) begin : g_slot
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          open_r[t][i] |-> state_r[t][i].count <= 4'(OPEN_MAX));
    end
  end

  // only live singles, waiting singles and the horizon close windows
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (closed0 == '0 || closer[0]) && (closed1 == '0 || closer[1]));

  // a lane's losses fit its count
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ones(
      16'(lost0[0])
  ) + ones(
      16'(lost0[1])
  ) <= 5'd14 && ones(
      16'(lost1[0])
  ) + ones(
      16'(lost1[1])
  ) <= 5'd14);
`endif

endmodule
