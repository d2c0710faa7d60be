// left out of the Verilator builds, like the port checker beside it
`ifndef VERILATOR
module pcp_merge_order_sva
  import pcp_pkg::*;
  import pcp_merge_pkg::*;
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
    input time_t                   o_frontier
);

  localparam int STALE_QUIET = 8;
  localparam int SETTLE = 6;
  localparam time_t NONE = '1;

  // Times compare modulo 2^48. Until the frontier, the rejoin time, the floor
  // or a horizon first leaves its reset value all ones, it stands for a time
  // before every other.
  function automatic bit at_or_before(time_t a, time_t b);
    return (b - a) < TIME_HALF;
  endfunction

  function automatic bit precedes(time_t a, time_t b);
    return a != b && at_or_before(a, b);
  endfunction

  function automatic bit key_le(time_t a_stamp, int a_sector, time_t b_stamp, int b_sector);
    if (a_stamp == b_stamp) begin
      return a_sector <= b_sector;
    end
    return at_or_before(a_stamp, b_stamp);
  endfunction

  function automatic time_t earliest(time_t a, time_t b);
    return at_or_before(a, b) ? a : b;
  endfunction

  function automatic time_t latest(time_t a, time_t b);
    return at_or_before(a, b) ? b : a;
  endfunction

  function automatic int height(int slot);
    int h;
    h = 0;
    while ((slot << h) < LEAF_BASE) begin
      h++;
    end
    return h;
  endfunction

  function automatic bit present(int slot);
    return slot >= 1 && (slot << height(slot)) - LEAF_BASE < N_SECTORS;
  endfunction

  function automatic bit below(int upper, int lower);
    for (int k = 1; k <= TREE_LEVELS; k++) begin
      if ((lower >> k) == upper) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit respects(time_t stamp, int sector, bound_t b);
    if (!b.valid) begin
      return 1'b1;
    end
    if (b.incl) begin
      return key_le(b.stamp, b.sector, stamp, sector);
    end
    return !key_le(stamp, sector, b.stamp, b.sector);
  endfunction

  // queues of the tree, leaves padded to the node depth
  entry_t [NODE_DEPTH-1:0] entry[TREE_SLOTS];
  logic [COUNT_W-1:0] count[TREE_SLOTS];
  bound_t bound[TREE_SLOTS];

  for (genvar n = 1; n < LEAF_BASE; n++) begin : g_node_tap
    assign entry[n] = pcp_merge.g_node[n].u_node.u_queue.entry_r;
    assign count[n] = pcp_merge.g_node[n].u_node.u_queue.count_r;
    assign bound[n] = pcp_merge.g_node[n].u_node.bound_r;
  end

  for (genvar k = 0; k < MAX_SECTORS; k++) begin : g_leaf_tap
    assign entry[LEAF_BASE+k] = {{(NODE_DEPTH - LEAF_DEPTH) {entry_t'('0)}},
                                 pcp_merge.g_leaf[k].u_leaf.u_queue.entry_r};
    assign count[LEAF_BASE+k] = pcp_merge.g_leaf[k].u_leaf.u_queue.count_r;
    assign bound[LEAF_BASE+k] = pcp_merge.g_leaf[k].u_leaf.bound_r;
  end

  assign entry[0] = '0;
  assign count[0] = '0;
  assign bound[0] = '0;

  // sector inputs as the formal environment records them
  logic [N_SECTORS-1:0] valid_prev_r;
  logic [N_SECTORS-1:0] ready_prev_r;
  logic [N_SECTORS-1:0] stale_prev_r;
  logic [N_SECTORS-1:0] live_prev_r;
  single_t [N_SECTORS-1:0] single_prev_r;
  time_t [N_SECTORS-1:0] horizon_prev_r;
  logic [N_SECTORS-1:0] promise_valid_r;
  time_t [N_SECTORS-1:0] promise_r;
  logic [N_SECTORS-1:0] taken_valid_r;
  time_t [N_SECTORS-1:0] taken_r;
  logic [N_SECTORS-1:0][2:0] quiet_r;
  int still_r[N_SECTORS];
  time_t frontier_prev_r;
  logic frontier_prev_shown_r;
  logic frontier_shown_r;
  logic lead_shown_r;
  logic floor_shown_r;
  logic [N_SECTORS-1:0] horizon_shown_r;
  logic [2:0] age_r;
  logic started_r;
  logic kept_r;
  longint unsigned kept_clocks_r;
  longint unsigned clocks_r;

  logic [N_SECTORS-1:0] live_horizon;
  logic frontier_set;
  logic lead_set;
  logic floor_set;
  logic frontier_prev_set;

  always_comb begin
    for (int s = 0; s < N_SECTORS; s++) begin
      live_horizon[s] = horizon_shown_r[s] || i_horizon[s] != NONE;
    end
  end

  assign frontier_set = frontier_shown_r || pcp_merge.frontier_r != NONE;
  assign lead_set = lead_shown_r || pcp_merge.lead_r != NONE;
  assign floor_set = floor_shown_r || pcp_merge.floor_r != NONE;
  assign frontier_prev_set = frontier_prev_shown_r || frontier_prev_r != NONE;

  // The lemmas are proved for sector inputs that keep the formal
  // environment's rules, so they are checked only until a test first breaks one
  // of those rules, as the rejoin and marker tests do on purpose.
  logic rules_kept;

  always_comb begin
    rules_kept = 1'b1;
    for (int s = 0; s < N_SECTORS; s++) begin
      if (i_rejoin[s]) begin
        rules_kept &= stale_prev_r[s] && !valid_prev_r[s] && !i_single_valid[s] &&
            i_horizon[s] == frontier_prev_r;
      end else begin
        rules_kept &= !(stale_prev_r[s] && !i_stale[s]);
        if (horizon_shown_r[s] && live_prev_r[s] && !i_stale[s]) begin
          rules_kept &= at_or_before(horizon_prev_r[s], i_horizon[s]);
        end
      end
      if (age_r < 3'(SETTLE) || quiet_r[s] != '0) begin
        rules_kept &= !i_stale[s];
      end
      if (quiet_r[s] != '0) begin
        rules_kept &= !i_single_valid[s];
      end
      if (i_stale[s] && stale_prev_r[s] && !valid_prev_r[s]) begin
        rules_kept &= !i_single_valid[s];
      end
      if (valid_prev_r[s] && !ready_prev_r[s]) begin
        rules_kept &= i_single_valid[s] && i_single[s] == single_prev_r[s];
      end
      if (i_single_valid[s]) begin
        rules_kept &= (!promise_valid_r[s] || precedes(promise_r[s], i_single[s].stamp)) &&
            (!taken_valid_r[s] || at_or_before(taken_r[s], i_single[s].stamp));
        if (!i_stale[s]) begin
          rules_kept &= at_or_before(i_single[s].stamp, i_horizon[s]);
        end
      end
      if (i_stale[s] && !stale_prev_r[s] && !i_rejoin[s]) begin
        rules_kept &= still_r[s] >= STALE_QUIET && i_horizon[s] == horizon_prev_r[s];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clocks_r      <= 0;
      kept_clocks_r <= 0;
    end else begin
      clocks_r      <= clocks_r + 1;
      kept_clocks_r <= kept_clocks_r + longint'(kept_r);
      if (kept_r && !rules_kept) begin
        $display("order lemmas: the sector inputs leave the formal environment at clock %0d",
                 clocks_r);
      end
    end
  end

  final begin
    $display("order lemmas checked on %0d of %0d clocks after the last reset", kept_clocks_r,
             clocks_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_prev_r    <= '0;
      ready_prev_r    <= '0;
      stale_prev_r    <= '0;
      live_prev_r     <= '0;
      promise_valid_r <= '0;
      taken_valid_r   <= '0;
      quiet_r         <= '0;
      age_r           <= '0;
      started_r       <= 1'b0;
      kept_r          <= 1'b1;
      frontier_prev_shown_r <= 1'b0;
      frontier_shown_r <= 1'b0;
      lead_shown_r <= 1'b0;
      floor_shown_r <= 1'b0;
      horizon_shown_r <= '0;
      for (int s = 0; s < N_SECTORS; s++) begin
        still_r[s] <= 0;
      end
    end else begin
      valid_prev_r <= i_single_valid;
      ready_prev_r <= o_single_ready;
      stale_prev_r <= i_stale & ~i_rejoin;
      live_prev_r  <= ~(i_stale & ~i_rejoin);
      started_r    <= 1'b1;
      kept_r       <= kept_r && rules_kept;
      frontier_prev_shown_r <= frontier_prev_set;
      frontier_shown_r <= frontier_set;
      lead_shown_r <= lead_set;
      floor_shown_r <= floor_set;
      horizon_shown_r <= live_horizon;
      if (age_r != 3'd7) begin
        age_r <= age_r + 1'b1;
      end
      for (int s = 0; s < N_SECTORS; s++) begin
        if (i_rejoin[s]) begin
          quiet_r[s] <= 3'(SETTLE);
        end else if (quiet_r[s] != '0) begin
          quiet_r[s] <= quiet_r[s] - 1'b1;
        end
        if (i_stale[s] || i_rejoin[s] || i_horizon[s] != horizon_prev_r[s]) begin
          still_r[s] <= 0;
        end else if (still_r[s] < STALE_QUIET) begin
          still_r[s] <= still_r[s] + 1;
        end
        if ((!i_stale[s] || i_rejoin[s]) && !i_single_valid[s] && live_horizon[s]) begin
          promise_valid_r[s] <= 1'b1;
          promise_r[s] <= i_horizon[s];
        end
        if (i_single_valid[s] && o_single_ready[s]) begin
          taken_valid_r[s] <= 1'b1;
          taken_r[s] <= i_single[s].stamp;
        end
      end
    end
    single_prev_r   <= i_single;
    horizon_prev_r  <= i_horizon;
    frontier_prev_r <= o_frontier;
  end

  // the earliest time any later single of a sector can carry; a sector that
  // has shown nothing yet gives no such time
  logic [N_SECTORS-1:0] future_valid;
  time_t [N_SECTORS-1:0] future;
  logic [N_SECTORS-1:0] pending;
  logic [N_SECTORS-1:0] drained;
  time_t rejoin_low;

  assign rejoin_low = earliest(pcp_merge.lead_r, frontier_prev_r);

  always_comb begin
    for (int s = 0; s < N_SECTORS; s++) begin
      pending[s] = valid_prev_r[s] && !ready_prev_r[s];
      drained[s] = stale_prev_r[s] && !valid_prev_r[s];
      future_valid[s] = 1'b1;
      if (pending[s]) begin
        future[s] = single_prev_r[s].stamp;
      end else if (drained[s]) begin
        future[s] = rejoin_low + 1'b1;
        future_valid[s] = lead_set && frontier_prev_set;
      end else if (promise_valid_r[s]) begin
        future[s] = promise_r[s] + 1'b1;
        if (taken_valid_r[s]) begin
          future[s] = latest(future[s], taken_r[s]);
        end
      end else begin
        future[s] = taken_r[s];
        future_valid[s] = taken_valid_r[s];
      end
    end
  end

  // A sector without such a time may still send the earliest time of all, so
  // only a horizon bound at all ones lets it pass.
  function automatic bit ahead_of(time_t stamp, int sector, int s);
    return future_valid[s] && key_le(stamp, sector, future[s], s);
  endfunction

  function automatic bit future_respects(int s, bound_t b);
    if (!future_valid[s]) begin
      return !b.valid || (!b.incl && b.stamp == NONE);
    end
    return respects(future[s], s, b);
  endfunction

  function automatic bit future_after(time_t t, bit t_set, int s);
    if (!t_set) begin
      return 1'b1;
    end
    return future_valid[s] && precedes(t, future[s]);
  endfunction

  function automatic bit stale_pass(int s, int h);
    bit recent;
    recent = h > 0 && int'(quiet_r[s]) >= 7 - h && int'(pcp_merge.guard_r) >= 10 - h;
    return (drained[s] || recent) && future_after(pcp_merge.floor_r, floor_set, s);
  endfunction

  logic sorted_ok;
  logic heap_ok;
  logic frontier_ok;
  logic stale_ok;
  logic pending_ok;
  logic taken_ok;
  logic ahead_ok;
  logic held_bound_ok;
  logic future_bound_ok;
  logic floor_ok;
  logic cand_ok;
  logic out_ok;
  logic newest_ok;

  always_comb begin
    bit all_stale;
    sorted_ok = 1'b1;
    heap_ok = 1'b1;
    frontier_ok = 1'b1;
    stale_ok = 1'b1;
    pending_ok = 1'b1;
    taken_ok = 1'b1;
    ahead_ok = 1'b1;
    held_bound_ok = 1'b1;
    future_bound_ok = 1'b1;
    floor_ok = 1'b1;
    cand_ok = 1'b1;
    out_ok = 1'b1;
    newest_ok = 1'b1;
    all_stale = stale_prev_r == '1;

    // the tree is walked only while the checks apply, to keep long tests fast
    if (kept_r) begin
      for (int n = 1; n < TREE_SLOTS; n++) begin
        if (present(n)) begin
          for (int i = 0; i < int'(count[n]); i++) begin
            entry_t e;
            e = entry[n][i];

            // each queue in key order, under its own slot
            if (n >= LEAF_BASE) begin
              sorted_ok &= int'(e.sector) == n - LEAF_BASE;
            end else begin
              sorted_ok &= below(n, LEAF_BASE + int'(e.sector));
            end
            if (i > 0) begin
              sorted_ok &= key_le(entry[n][i-1].single.stamp, entry[n][i-1].sector, e.single.stamp,
                                  e.sector);
            end

            // nothing held at or before the frontier or the candidate, nor after the
            // rejoin time while every sector is stale, nor after its sector's last take
            if (frontier_set) begin
              frontier_ok &= precedes(pcp_merge.frontier_r, e.single.stamp);
            end
            if (pcp_merge.cand_valid_r && (frontier_set || pcp_merge.cand_r != NONE)) begin
              cand_ok &= precedes(pcp_merge.cand_r, e.single.stamp);
            end
            if (all_stale) begin
              stale_ok &= at_or_before(e.single.stamp, pcp_merge.lead_r);
            end
            if (int'(e.sector) < N_SECTORS) begin
              taken_ok &= taken_valid_r[e.sector] &&
                  at_or_before(e.single.stamp, taken_r[e.sector]);
            end

            // a node entry before everything below it and every later single
            if (n < LEAF_BASE) begin
              for (int d = 1; d < TREE_SLOTS; d++) begin
                if (present(d) && below(n, d)) begin
                  for (int j = 0; j < int'(count[d]); j++) begin
                    heap_ok &= key_le(e.single.stamp, e.sector, entry[d][j].single.stamp,
                                      entry[d][j].sector);
                  end
                end
              end
              for (int s = 0; s < N_SECTORS; s++) begin
                if (below(n, LEAF_BASE + s)) begin
                  ahead_ok &= ahead_of(e.single.stamp, e.sector, s);
                end
              end
            end

            // every bound above a held single lets only it and later ones pass
            for (int c = 1; c < LEAF_BASE; c++) begin
              if (present(c) && below(c, n) && age_r > 3'(height(c))) begin
                held_bound_ok &= bound[c].valid && respects(e.single.stamp, e.sector, bound[c]);
              end
            end

            // the output stage before every held single
            for (int l = 0; l < 2; l++) begin
              if (pcp_merge.valid_r[l] && pcp_merge.items_r[l].kind == ITEM_SINGLE) begin
                out_ok &= key_le(pcp_merge.items_r[l].stamp, pcp_merge.items_r[l].sector,
                                 e.single.stamp, e.sector);
              end
            end
          end

          // bound shape, and each bound against the later singles below it
          if (bound[n].valid) begin
            held_bound_ok &= bound[n].incl ? int'(bound[n].sector) < N_SECTORS :
                int'(bound[n].sector) == MAX_SECTORS - 1;
          end
          if (age_r > 3'(height(n))) begin
            for (int s = 0; s < N_SECTORS; s++) begin
              if (n == LEAF_BASE + s || below(n, LEAF_BASE + s)) begin
                future_bound_ok &= (bound[n].valid && future_respects(s, bound[n])) ||
                    (bound[n].stale && stale_pass(s, height(n)));
              end
            end
          end
        end
      end

      for (int s = 0; s < N_SECTORS; s++) begin
        // what the sector has shown
        if (pending[s]) begin
          pending_ok &= (!promise_valid_r[s] || precedes(promise_r[s], single_prev_r[s].stamp)) &&
              (!taken_valid_r[s] || at_or_before(taken_r[s], single_prev_r[s].stamp));
        end
        if (started_r && promise_valid_r[s]) begin
          pending_ok &= at_or_before(promise_r[s], horizon_prev_r[s]);
        end
        if (started_r && !stale_prev_r[s] && taken_valid_r[s]) begin
          taken_ok &= at_or_before(taken_r[s], horizon_prev_r[s]);
        end
        if (stale_prev_r[s] && lead_set && frontier_prev_set) begin
          taken_ok &= (!promise_valid_r[s] || at_or_before(promise_r[s], rejoin_low)) &&
              (!taken_valid_r[s] || at_or_before(taken_r[s], rejoin_low));
        end

        // the frontier and its candidate before every later single
        if (frontier_set) begin
          cand_ok &= future_after(pcp_merge.frontier_r, 1'b1, s);
        end
        if (pcp_merge.cand_valid_r) begin
          cand_ok &= future_after(pcp_merge.cand_r, frontier_set || pcp_merge.cand_r != NONE, s) ||
              (pcp_merge.cand_stale_r && future_after(pcp_merge.floor_r, floor_set, s));
        end
        for (int l = 0; l < 2; l++) begin
          if (pcp_merge.valid_r[l] && pcp_merge.items_r[l].kind == ITEM_SINGLE) begin
            out_ok &= ahead_of(pcp_merge.items_r[l].stamp, pcp_merge.items_r[l].sector, s);
          end
        end

        // a horizon that held still climbs the latest-promise tree, a level a clock
        if (started_r) begin
          if (live_prev_r[s]) begin
            newest_ok &= pcp_merge.leaf_newest_valid[s] &&
                pcp_merge.leaf_newest[s] == horizon_prev_r[s];
          end
          for (int n = 1; n < LEAF_BASE; n++) begin
            if (below(n, LEAF_BASE + s) && still_r[s] >= height(n) + 1) begin
              newest_ok &= pcp_merge.newest_valid[n] &&
                  at_or_before(horizon_prev_r[s], pcp_merge.newest[n]);
            end
          end
          if (still_r[s] >= 6) begin
            newest_ok &= at_or_before(horizon_prev_r[s], pcp_merge.lead_r);
          end
        end
      end

      if (floor_set) begin
        floor_ok = lead_set && frontier_prev_set &&
            at_or_before(pcp_merge.floor_r, pcp_merge.lead_r) &&
            at_or_before(pcp_merge.floor_r, frontier_prev_r);
      end
    end
  end

  p_queue_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !kept_r) sorted_ok)
  else $error("pcp_merge: a queue of the tree is out of key order");

  p_heap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !kept_r) heap_ok)
  else $error("pcp_merge: a node holds a single after one below it");

  p_frontier_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !kept_r) frontier_ok)
  else $error("pcp_merge: frontier %0h at or after a held single", pcp_merge.frontier_r);

  p_stale_lead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !kept_r) stale_ok)
  else $error("pcp_merge: single held after the rejoin time %0h while every sector is stale",
              pcp_merge.lead_r);

  p_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !kept_r) pending_ok)
  else $error("pcp_merge: a held-over offer or promise out of line with its sector's past");

  p_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !kept_r) taken_ok)
  else $error("pcp_merge: a held single after its sector's last take, or a take out of line");

  p_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !kept_r) ahead_ok)
  else $error("pcp_merge: a node entry after a single its subtree may still take");

  p_held_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !kept_r) held_bound_ok)
  else $error("pcp_merge: a bound after a single held below it");

  p_future_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !kept_r) future_bound_ok)
  else $error("pcp_merge: a bound after a single its subtree may still take");

  p_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !kept_r) floor_ok)
  else $error("pcp_merge: floor %0h after the rejoin time", pcp_merge.floor_r);

  p_cand :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !kept_r) cand_ok)
  else $error("pcp_merge: frontier or candidate at or after a single held or to come");

  p_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !kept_r) out_ok)
  else $error("pcp_merge: output stage after a single held or to come");

  p_newest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !kept_r) newest_ok)
  else $error("pcp_merge: a still horizon missing from the latest-promise tree");

endmodule

bind pcp_merge pcp_merge_order_sva #(.N_SECTORS(N_SECTORS)) u_order (.*);
`endif
