// left out of the top-level testbench when Verilator builds it, because that
// build was not tried with the checker
`ifndef VERILATOR
module pcp_merge_props_sva
  import pcp_pkg::*;
#(
    parameter int N_SECTORS = 16
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input single_t [N_SECTORS-1:0] i_single,
    input logic    [N_SECTORS-1:0] i_single_valid,
    input logic    [N_SECTORS-1:0] o_single_ready,
    input time_t   [N_SECTORS-1:0] i_horizon,
    input logic    [N_SECTORS-1:0] i_stale,
    input logic    [N_SECTORS-1:0] i_rejoin,
    input time_t                   o_frontier,
    input logic                    i_tm_pending,
    input time_t                   i_tm_commit_time,
    input item_t   [          1:0] o_items,
    input logic    [          1:0] o_valid,
    input logic                    i_ready
);

  localparam int PROGRESS_BOUND = 16;
  localparam int REJOIN_GUARD = 9;
  localparam int STALE_QUIET = 8;
  // more than the leaf, the nodes on one path and the output stage can hold
  localparam int HELD_MAX = 32;

  function automatic bit stamp_le(time_t a, time_t b);
    return (b - a) < TIME_HALF;
  endfunction

  function automatic bit key_le(time_t a_stamp, int a_sector, time_t b_stamp, int b_sector);
    if (a_stamp == b_stamp) begin
      return a_sector <= b_sector;
    end
    return stamp_le(a_stamp, b_stamp);
  endfunction

  logic [1:0] taken;
  logic [1:0] mark_taken;

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      taken[l] = o_valid[l] && i_ready && o_items[l].kind == ITEM_SINGLE;
      mark_taken[l] = o_valid[l] && i_ready && o_items[l].kind == ITEM_TIME_MARK;
    end
  end

  // Every check is worked out at the clock edge from the state before it and
  // registered, so each assertion reports one clock after its event. Sampling
  // logic that reads the held arrays combinationally missed their updates.

  // singles held by the merge, per sector in arrival order
  single_t held_r[N_SECTORS][HELD_MAX];
  int held_count_r[N_SECTORS];
  logic [1:0] unmatched_r;
  logic overflow_r;

  // order of the taken singles
  logic last_valid_r;
  time_t last_stamp_r;
  int last_sector_r;
  logic [1:0] order_fail_r;

  // time marks around the singles, and the commit flag
  logic mark_valid_r;
  time_t mark_r;
  logic since_mark_valid_r;
  time_t since_mark_stamp_r;
  logic flagged_r;
  logic mark_early_r;
  logic mark_late_r;
  logic flag_wrong_r;
  logic flag_twice_r;

  // progress of the earliest held single
  int stall_r;
  int guard_r;

  // rejoin time against the horizon of a sector declared stale
  logic [N_SECTORS-1:0] stale_prev_r;
  time_t horizon_prev_r[N_SECTORS];
  int still_r[N_SECTORS];
  logic [N_SECTORS-1:0] behind_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < N_SECTORS; s++) begin
        held_count_r[s] <= 0;
      end
      unmatched_r        <= '0;
      overflow_r         <= 1'b0;
      last_valid_r       <= 1'b0;
      order_fail_r       <= '0;
      mark_valid_r       <= 1'b0;
      since_mark_valid_r <= 1'b0;
      flagged_r          <= 1'b0;
      mark_early_r       <= 1'b0;
      mark_late_r        <= 1'b0;
      flag_wrong_r       <= 1'b0;
      flag_twice_r       <= 1'b0;
      stall_r            <= 0;
      guard_r            <= 0;
      stale_prev_r       <= '0;
      behind_r           <= '0;
      for (int s = 0; s < N_SECTORS; s++) begin
        still_r[s] <= 0;
      end
    end else begin
      logic [1:0] unmatched;
      logic [1:0] order_fail;
      logic last_valid;
      time_t last_stamp;
      int last_sector;
      logic overflow;
      logic found;
      time_t first_stamp;
      int first_sector;
      logic releasable;

      // earliest held single against every live sector's promise
      found = 1'b0;
      first_stamp = '0;
      first_sector = 0;
      for (int s = 0; s < N_SECTORS; s++) begin
        for (int i = 0; i < held_count_r[s]; i++) begin
          if (!found || !key_le(first_stamp, first_sector, held_r[s][i].stamp, s)) begin
            found = 1'b1;
            first_stamp = held_r[s][i].stamp;
            first_sector = s;
          end
        end
      end
      releasable = found;
      for (int s = 0; s < N_SECTORS; s++) begin
        if (i_single_valid[s]) begin
          if (!key_le(first_stamp, first_sector, i_single[s].stamp, s)) begin
            releasable = 1'b0;
          end
        end else if (!i_stale[s] || i_rejoin[s]) begin
          if (!stamp_le(first_stamp, i_horizon[s])) begin
            releasable = 1'b0;
          end
        end
      end

      // each taken single leaves the held set once, lane 0 first
      unmatched = '0;
      overflow  = 1'b0;
      for (int l = 0; l < 2; l++) begin
        if (taken[l] && int'(o_items[l].sector) >= N_SECTORS) begin
          unmatched[l] = 1'b1;
        end
      end
      for (int s = 0; s < N_SECTORS; s++) begin
        logic accept;
        logic [1:0] leaving;
        accept = i_single_valid[s] && o_single_ready[s];
        for (int l = 0; l < 2; l++) begin
          leaving[l] = taken[l] && int'(o_items[l].sector) == s;
        end
        if (accept || leaving != '0) begin
          single_t row[HELD_MAX];
          int count;
          row   = held_r[s];
          count = held_count_r[s];
          for (int l = 0; l < 2; l++) begin
            if (leaving[l]) begin
              int index;
              index = -1;
              for (int i = count - 1; i >= 0; i--) begin
                if (row[i].stamp == o_items[l].stamp && row[i].energy == o_items[l].energy &&
                    row[i].tag == o_items[l].tag &&
                    row[i].crystal[LOCAL_ID_W-1:0] == o_items[l].crystal_a[LOCAL_ID_W-1:0]) begin
                  index = i;
                end
              end
              if (index < 0) begin
                unmatched[l] = 1'b1;
              end else begin
                for (int i = index; i < HELD_MAX - 1; i++) begin
                  row[i] = row[i+1];
                end
                count--;
              end
            end
          end
          if (accept) begin
            if (count < HELD_MAX) begin
              row[count] = i_single[s];
              count++;
            end else begin
              overflow = 1'b1;
            end
          end
          held_r[s] <= row;
          held_count_r[s] <= count;
        end
      end

      // Local time may jump while every sector is stale, so the order check
      // restarts when the merge is empty then.
      order_fail = '0;
      last_valid = last_valid_r;
      if (&i_stale && !found) begin
        last_valid = 1'b0;
      end
      last_stamp  = last_stamp_r;
      last_sector = last_sector_r;
      for (int l = 0; l < 2; l++) begin
        if (taken[l]) begin
          if (last_valid && !key_le(
                  last_stamp, last_sector, o_items[l].stamp, o_items[l].sector
              )) begin
            order_fail[l] = 1'b1;
          end
          last_valid  = 1'b1;
          last_stamp  = o_items[l].stamp;
          last_sector = o_items[l].sector;
        end
      end
      unmatched_r <= unmatched;
      overflow_r <= overflow;
      order_fail_r <= order_fail;
      last_valid_r <= last_valid;
      last_stamp_r <= last_stamp;
      last_sector_r <= last_sector;

      // marks
      mark_early_r <= taken[0] && mark_valid_r && !stamp_le(mark_r, o_items[0].stamp);
      mark_late_r <= mark_taken[0] && since_mark_valid_r &&
          !(since_mark_stamp_r != o_items[0].stamp &&
            stamp_le(
          since_mark_stamp_r, o_items[0].stamp
      ));
      if (mark_taken[0]) begin
        since_mark_valid_r <= 1'b0;
      end else if (taken != '0) begin
        since_mark_valid_r <= 1'b1;
        since_mark_stamp_r <= taken[1] ? o_items[1].stamp : o_items[0].stamp;
      end
      flag_wrong_r <= mark_taken[0] &&
          o_items[0].flag != (i_tm_pending && i_tm_commit_time == o_items[0].stamp);
      flag_twice_r <= mark_taken[0] && o_items[0].flag && flagged_r;
      if (mark_taken[0]) begin
        mark_valid_r <= 1'b1;
        mark_r <= o_items[0].stamp;
      end
      if (!i_tm_pending) begin
        flagged_r <= 1'b0;
      end else if (mark_taken[0] && o_items[0].flag) begin
        flagged_r <= 1'b1;
      end

      // progress
      if (i_rejoin != '0) begin
        guard_r <= REJOIN_GUARD;
      end else if (guard_r != 0) begin
        guard_r <= guard_r - 1;
      end
      if (!releasable || !i_ready || o_valid[0] || guard_r != 0) begin
        stall_r <= 0;
      end else begin
        stall_r <= stall_r + 1;
      end

      // a sector whose horizon held still for STALE_QUIET clocks goes stale
      // with the rejoin time at or after that horizon
      stale_prev_r <= i_stale & ~i_rejoin;
      for (int s = 0; s < N_SECTORS; s++) begin
        horizon_prev_r[s] <= i_horizon[s];
        if (i_stale[s] || i_rejoin[s] || i_horizon[s] != horizon_prev_r[s]) begin
          still_r[s] <= 0;
        end else if (still_r[s] < STALE_QUIET) begin
          still_r[s] <= still_r[s] + 1;
        end
        behind_r[s] <= i_stale[s] && !stale_prev_r[s] && !i_rejoin[s] &&
            still_r[s] >= STALE_QUIET && i_horizon[s] == horizon_prev_r[s] &&
            !stamp_le(i_horizon[s], o_frontier);
      end
    end
  end

  p_held_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !overflow_r)
  else $error("pcp_merge: more than %0d singles of one sector held", HELD_MAX);

  p_single_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unmatched_r == '0)
  else $error("pcp_merge: a single left that was not held (lanes %b)", unmatched_r);

  p_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_fail_r == '0)
  else $error("pcp_merge: single out of order (lanes %b)", order_fail_r);

  p_single_after_mark :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !mark_early_r)
  else $error("pcp_merge: single before the time mark %0h left after it", mark_r);

  p_mark_after_singles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !mark_late_r)
  else $error("pcp_merge: time mark left after the single at %0h", since_mark_stamp_r);

  p_flag_at_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !flag_wrong_r)
  else $error("pcp_merge: time mark %0h flagged against the commit", mark_r);

  p_flag_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !flag_twice_r)
  else $error("pcp_merge: second flagged time mark %0h for one commit", mark_r);

  p_stale_horizon :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) behind_r == '0)
  else
    $error("pcp_merge: sector declared stale ahead of the rejoin time (sectors %b)",
           $sampled(behind_r));

  p_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stall_r < PROGRESS_BOUND)
  else $error("pcp_merge: no output for %0d clocks with a releasable single held", stall_r);

endmodule

bind pcp_merge pcp_merge_props_sva #(.N_SECTORS(N_SECTORS)) u_props (.*);
`endif
