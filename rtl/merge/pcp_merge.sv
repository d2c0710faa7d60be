module pcp_merge
  import pcp_pkg::*;
  import pcp_merge_pkg::*;
#(
    parameter int N_SECTORS = 16
) (
    input  logic                                                               i_clk,
    input  logic                                                               i_rst_n,
    input  single_t [N_SECTORS-1:0]                                            i_single,
    input  logic    [N_SECTORS-1:0]                                            i_single_valid,
    output logic    [N_SECTORS-1:0]                                            o_single_ready,
    input  time_t   [N_SECTORS-1:0]                                            i_horizon,
    input  logic    [N_SECTORS-1:0]                                            i_stale,
    input  logic    [N_SECTORS-1:0]                                            i_rejoin,
    output logic    [N_SECTORS-1:0]                                            o_marker_busy,
    output time_t                                                              o_frontier,
    input  time_t                                                              i_local_time,
    input  logic                                                               i_tm_pending,
    input  time_t                                                              i_tm_commit_time,
    output logic                                                               o_report,
    input  logic    [N_SECTORS-1:0][INGRESS_LOSS_CAUSES-1:0][LOSS_COUNT_W-1:0] i_loss_report,
    output item_t   [          1:0]                                            o_items,
    output logic    [          1:0]                                            o_valid,
    input  logic                                                               i_ready,
    output time_t                                                              o_horizon
);

  localparam time_t DISORDER = time_t'(DISORDER_BOUND);
  localparam logic [MAX_SECTORS-1:0] PRESENT_MASK = MAX_SECTORS'((1 << N_SECTORS) - 1);

  // sector inputs padded to the full tree
  single_t [MAX_SECTORS-1:0] single_pad;
  logic [MAX_SECTORS-1:0] valid_pad;
  logic [MAX_SECTORS-1:0] ready_pad;
  time_t [MAX_SECTORS-1:0] horizon_pad;
  logic [MAX_SECTORS-1:0] stale_pad;
  logic [MAX_SECTORS-1:0] rejoin_pad;
  logic [MAX_SECTORS-1:0][INGRESS_LOSS_CAUSES-1:0][LOSS_COUNT_W-1:0] loss_pad;

  always_comb begin
    single_pad  = '0;
    valid_pad   = '0;
    horizon_pad = '0;
    stale_pad   = '0;
    rejoin_pad  = '0;
    loss_pad    = '0;
    for (int s = 0; s < N_SECTORS; s++) begin
      single_pad[s]  = i_single[s];
      valid_pad[s]   = i_single_valid[s];
      horizon_pad[s] = i_horizon[s];
      stale_pad[s]   = i_stale[s];
      rejoin_pad[s]  = i_rejoin[s];
      loss_pad[s]    = i_loss_report[s];
    end
  end

  assign o_single_ready = ready_pad[N_SECTORS-1:0];

  // tree slots, heap numbered
  entry_t [1:0] head[TREE_SLOTS];
  logic [COUNT_W-1:0] count[TREE_SLOTS];
  bound_t bound[TREE_SLOTS];
  logic [1:0] pop[TREE_SLOTS];
  logic [MAX_SECTORS-1:0] leaf_newest_valid;
  time_t [MAX_SECTORS-1:0] leaf_newest;
  time_t floor_r;
  time_t lead_r;

  assign head[0]  = '0;
  assign count[0] = '0;
  assign bound[0] = '0;

  for (genvar k = 0; k < MAX_SECTORS; k++) begin : g_leaf
    pcp_merge_leaf #(
        .SECTOR (k),
        .PRESENT(k < N_SECTORS)
    ) u_leaf (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_single      (single_pad[k]),
        .i_single_valid(valid_pad[k]),
        .o_single_ready(ready_pad[k]),
        .i_horizon     (horizon_pad[k]),
        .i_stale       (stale_pad[k]),
        .i_rejoin      (rejoin_pad[k]),
        .i_lead        (lead_r),
        .i_pop_count   (pop[LEAF_BASE+k]),
        .o_head        (head[LEAF_BASE+k]),
        .o_count       (count[LEAF_BASE+k]),
        .o_bound       (bound[LEAF_BASE+k]),
        .o_newest_valid(leaf_newest_valid[k]),
        .o_newest      (leaf_newest[k])
    );
  end

  for (genvar n = 1; n < LEAF_BASE; n++) begin : g_node
    pcp_merge_node u_node (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_floor    (floor_r),
        .i_a_head   (head[2*n]),
        .i_a_count  (count[2*n]),
        .i_a_bound  (bound[2*n]),
        .o_a_pop    (pop[2*n]),
        .i_b_head   (head[2*n+1]),
        .i_b_count  (count[2*n+1]),
        .i_b_bound  (bound[2*n+1]),
        .o_b_pop    (pop[2*n+1]),
        .i_pop_count(pop[n]),
        .o_head     (head[n]),
        .o_count    (count[n]),
        .o_bound    (bound[n])
    );
  end

  assign pop[0] = '0;

  // latest promise any leaf gave, one tree level per clock
  logic newest_valid[TREE_SLOTS];
  time_t newest[TREE_SLOTS];

  for (genvar k = 0; k < MAX_SECTORS; k++) begin : g_newest_leaf
    assign newest_valid[LEAF_BASE+k] = leaf_newest_valid[k];
    assign newest[LEAF_BASE+k] = leaf_newest[k];
  end

  for (genvar n = 1; n < LEAF_BASE; n++) begin : g_newest
    logic  a_later;
    logic  valid_r;
    time_t stamp_r;

    assign a_later = !newest_valid[2*n+1] || (newest_valid[2*n] && stamp_before(
        newest[2*n+1], newest[2*n]
    ));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r <= 1'b0;
      end else begin
        valid_r <= newest_valid[2*n] || newest_valid[2*n+1];
      end
    end

    always_ff @(posedge i_clk) begin
      stamp_r <= a_later ? newest[2*n] : newest[2*n+1];
    end

    assign newest_valid[n] = valid_r;
    assign newest[n] = stamp_r;
  end

  assign newest_valid[0] = 1'b0;
  assign newest[0] = '0;

  // output stage
  item_t [1:0] items_r;
  logic [1:0] valid_r;
  item_t [1:0] items_nxt;
  logic [1:0] valid_nxt;
  logic load;
  logic [1:0] root_pop;

  time_t frontier_r;
  time_t mark_r;
  time_t mark_last_r;
  time_t mark_next_r;
  logic mark_from_frontier;
  logic head0_after_mark;
  logic head0_before_mark;
  logic head1_before_mark;
  logic mark_due;
  logic mark_take;

  logic report_r;
  logic walk_load_r;
  logic [LOSS_SLOTS-1:0] walk_mask_r;
  logic [LOSS_SLOTS-1:0] walk_mask_nxt;
  time_t walk_stamp_r;
  logic walk_busy;
  logic [LOSS_SLOTS-1:0] loss_nonzero;
  logic loss_pick_valid;
  logic [LOSS_INDEX_W-1:0] loss_pick;
  logic [SECTOR_W-1:0] loss_sector;
  logic [1:0] loss_cause;

  logic marker_valid;
  item_t marker_token;
  item_t loss_token;
  logic loss_take;
  logic marker_take;

  assign load = !valid_r[0] || i_ready;

  // mark placement
  assign mark_from_frontier = stamp_at_or_before(mark_last_r, frontier_r);
  assign head0_after_mark = count[1] != '0 && stamp_at_or_before(mark_r, head[1][0].single.stamp);
  assign head0_before_mark = count[1] != '0 && stamp_before(head[1][0].single.stamp, mark_r);
  assign head1_before_mark = count[1] > COUNT_W'(1) && stamp_before(
      head[1][1].single.stamp, mark_r
  );
  assign walk_busy = report_r || walk_load_r || (walk_mask_r != '0);
  assign mark_due = (mark_from_frontier || head0_after_mark) && !walk_busy;

  // loss walk, sector then cause
  always_comb begin
    for (int s = 0; s < MAX_SECTORS; s++) begin
      for (int c = 0; c < INGRESS_LOSS_CAUSES; c++) begin
        loss_nonzero[s*INGRESS_LOSS_CAUSES+c] = loss_pad[s][c] != '0;
      end
    end
  end

  always_comb begin
    loss_pick_valid = 1'b0;
    loss_pick = '0;
    for (int i = LOSS_SLOTS - 1; i >= 0; i--) begin
      if (walk_mask_r[i]) begin
        loss_pick_valid = 1'b1;
        loss_pick = LOSS_INDEX_W'(i);
      end
    end
  end

  assign loss_sector = loss_pick[LOSS_INDEX_W-1:2];
  assign loss_cause  = loss_pick[1:0];

  // stale and recovery markers
  pcp_merge_markers #(
      .N_SECTORS(N_SECTORS)
  ) u_markers (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_stale   (i_stale),
      .i_rejoin  (i_rejoin),
      .i_horizon (i_horizon),
      .i_frontier(frontier_r),
      .o_busy    (o_marker_busy),
      .o_valid   (marker_valid),
      .o_token   (marker_token),
      .i_take    (marker_take)
  );

  assign loss_token = token_item(
      ITEM_LOSS, walk_stamp_r, loss_sector, {2'b00, loss_cause}, loss_pad[loss_sector][loss_cause],
      1'b0
  );

  // lane fill: a due mark alone, else the oldest marker, else singles before
  // the mark, with a loss report in the free lane. A pending marker holds back
  // every single, so that no single loaded after its placement goes ahead of it.
  always_comb begin
    items_nxt   = items_r;
    valid_nxt   = valid_r;
    root_pop    = 2'd0;
    mark_take   = 1'b0;
    marker_take = 1'b0;
    loss_take   = 1'b0;
    if (load) begin
      items_nxt = '0;
      valid_nxt = 2'b00;
      if (mark_due) begin
        mark_take = 1'b1;
        valid_nxt = 2'b01;
        items_nxt[0] = token_item(ITEM_TIME_MARK, mark_r, '0, 4'd0, '0,
                                  i_tm_pending && (i_tm_commit_time == mark_r));
      end else if (marker_valid) begin
        marker_take = 1'b1;
        valid_nxt = 2'b01;
        items_nxt[0] = marker_token;
        if (loss_pick_valid) begin
          loss_take = 1'b1;
          valid_nxt = 2'b11;
          items_nxt[1] = loss_token;
        end
      end else if (head0_before_mark) begin
        root_pop = 2'd1;
        valid_nxt = 2'b01;
        items_nxt[0] = single_item(head[1][0]);
        if (loss_pick_valid) begin
          loss_take = 1'b1;
          valid_nxt = 2'b11;
          items_nxt[1] = loss_token;
        end else if (head1_before_mark) begin
          root_pop = 2'd2;
          valid_nxt = 2'b11;
          items_nxt[1] = single_item(head[1][1]);
        end
      end else if (loss_pick_valid) begin
        loss_take = 1'b1;
        valid_nxt = 2'b01;
        items_nxt[0] = loss_token;
      end
    end
  end

  assign pop[1] = root_pop;

  always_comb begin
    walk_mask_nxt = walk_mask_r;
    if (walk_load_r) begin
      walk_mask_nxt = loss_nonzero;
    end else if (loss_take) begin
      walk_mask_nxt[loss_pick] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r     <= 2'b00;
      mark_r      <= TIME_MARK_PERIOD;
      mark_last_r <= TIME_MARK_PERIOD - 1'b1;
      mark_next_r <= TIME_MARK_PERIOD + TIME_MARK_PERIOD;
      report_r    <= 1'b0;
      walk_load_r <= 1'b0;
      walk_mask_r <= '0;
    end else begin
      valid_r     <= valid_nxt;
      report_r    <= mark_take;
      walk_load_r <= report_r;
      walk_mask_r <= walk_mask_nxt;
      // the next mark is ready a clock ahead, so a take only loads it
      if (mark_take) begin
        mark_r      <= mark_next_r;
        mark_last_r <= mark_last_r + TIME_MARK_PERIOD;
        mark_next_r <= mark_next_r + TIME_MARK_PERIOD;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    items_r <= items_nxt;
    if (mark_take) begin
      walk_stamp_r <= mark_r;
    end
  end

  // frontier: a bound on what is left, then a forward-only step
  time_t stale_start;
  logic  cand_valid;
  time_t cand_stamp;
  logic  cand_incl;
  logic  cand_stale;
  logic  cand_valid_r;
  logic  cand_stale_r;
  time_t cand_r;
  logic  all_stale;
  logic  cand_before_floor;
  logic  frontier_before_cand;
  logic  frontier_before_floor;

  assign all_stale = ((stale_pad & ~rejoin_pad) | ~PRESENT_MASK) == '1;

  always_comb begin
    cand_valid = 1'b1;
    cand_incl  = 1'b1;
    cand_stale = bound[1].stale;
    cand_stamp = stale_start;
    if (valid_r[0] && items_r[0].kind == ITEM_SINGLE) begin
      cand_stamp = items_r[0].stamp;
    end else if (valid_r[1] && items_r[1].kind == ITEM_SINGLE) begin
      cand_stamp = items_r[1].stamp;
    end else if (count[1] != '0) begin
      cand_stamp = head[1][0].single.stamp;
    end else if (bound[1].valid) begin
      cand_stamp = bound[1].stamp;
      cand_incl  = bound[1].incl;
    end else if (all_stale) begin
      cand_incl  = 1'b0;
      cand_stale = 1'b0;
    end else begin
      cand_valid = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= 1'b0;
      cand_stale_r <= 1'b0;
    end else begin
      cand_valid_r <= cand_valid;
      cand_stale_r <= cand_stale;
    end
  end

  always_ff @(posedge i_clk) begin
    cand_r <= cand_incl ? cand_stamp - 1'b1 : cand_stamp;
  end

  // a stale leaf counts as a promise at the rejoin floor
  assign cand_before_floor = stamp_before(cand_r, floor_r);
  assign frontier_before_cand = stamp_before(frontier_r, cand_r);
  assign frontier_before_floor = stamp_before(frontier_r, floor_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frontier_r <= '1;
    end else if (cand_valid_r) begin
      if (!cand_stale_r || cand_before_floor) begin
        if (frontier_before_cand) begin
          frontier_r <= cand_r;
        end
      end else if (frontier_before_floor) begin
        frontier_r <= floor_r;
      end
    end
  end

  // rejoin time: at or after every promise the tree has used. The floor that
  // the nodes test against trails it by a clock and holds while a rejoined
  // horizon climbs the tree, so nothing passes a stale leaf beyond the time
  // the rejoining sector was given.
  logic lead_source_valid;
  time_t lead_source;
  logic lead_behind_source;
  logic lead_behind_frontier;
  logic frontier_behind_source;
  logic [GUARD_W-1:0] guard_r;

  // while every sector is stale the frontier heads for local time less the
  // bound, so that is where a rejoin must start
  // local time is registered before the subtraction to keep the carry chain
  // off the input port
  time_t local_time_r;

  always_ff @(posedge i_clk) begin
    local_time_r <= i_local_time;
    stale_start  <= local_time_r - DISORDER;
  end

  assign lead_source_valid = all_stale || newest_valid[1];
  assign lead_source = all_stale ? stale_start : newest[1];
  assign lead_behind_source = lead_source_valid && stamp_before(lead_r, lead_source);
  assign lead_behind_frontier = stamp_before(lead_r, frontier_r);
  assign frontier_behind_source = lead_source_valid && stamp_before(frontier_r, lead_source);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lead_r <= '1;
    end else if (lead_behind_source && frontier_behind_source) begin
      lead_r <= lead_source;
    end else if (lead_behind_frontier) begin
      lead_r <= frontier_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      guard_r <= '0;
    end else if (|rejoin_pad) begin
      guard_r <= GUARD_W'(REJOIN_GUARD);
    end else if (guard_r != '0) begin
      guard_r <= guard_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      floor_r <= '1;
    end else if (!(|rejoin_pad) && guard_r == '0) begin
      floor_r <= lead_r;
    end
  end

  logic lead_behind_stale_start;
  logic frontier_behind_stale_start;

  assign lead_behind_stale_start = all_stale && stamp_before(lead_r, stale_start);
  assign frontier_behind_stale_start = all_stale && stamp_before(frontier_r, stale_start);

  always_comb begin
    if (lead_behind_stale_start && frontier_behind_stale_start) begin
      o_frontier = stale_start;
    end else if (lead_behind_frontier) begin
      o_frontier = frontier_r;
    end else begin
      o_frontier = lead_r;
    end
  end

  assign o_horizon = frontier_r;
  assign o_items   = items_r;
  assign o_valid   = valid_r;
  assign o_report  = report_r;

`ifndef SYNTHESIS
  longint unsigned singles_in;
  longint unsigned singles_out;
  longint unsigned occupancy;
  logic [1:0] out_single;
  logic [1:0] out_taken;
  logic last_valid;
  time_t last_stamp;
  sector_t last_sector;
  logic tree_idle;

  assign out_single[0] = valid_r[0] && items_r[0].kind == ITEM_SINGLE;
  assign out_single[1] = valid_r[1] && items_r[1].kind == ITEM_SINGLE;
  assign out_taken = {2{i_ready}} & out_single;

  always_comb begin
    occupancy = longint'(out_single[0]) + longint'(out_single[1]);
    for (int n = 1; n < TREE_SLOTS; n++) begin
      occupancy += longint'(count[n]);
    end
  end

  assign tree_idle = occupancy == 0 && !bound[1].valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      singles_in  <= 0;
      singles_out <= 0;
      last_valid  <= 1'b0;
    end else begin
      singles_in  <= singles_in + longint'($countones(valid_pad & ready_pad));
      singles_out <= singles_out + longint'($countones(out_taken));
      if (out_taken[1]) begin
        last_valid  <= 1'b1;
        last_stamp  <= items_r[1].stamp;
        last_sector <= items_r[1].sector;
      end else if (out_taken[0]) begin
        last_valid  <= 1'b1;
        last_stamp  <= items_r[0].stamp;
        last_sector <= items_r[0].sector;
      end else if (tree_idle) begin
        last_valid <= 1'b0;
      end
    end
  end

  // progress: the earliest single held, against every sector's promise
  logic releasable;
  int unsigned stall_clocks;

  always_comb begin
    logic   found;
    entry_t earliest;
    found = 1'b0;
    earliest = '0;
    releasable = 1'b0;
    for (int n = 1; n < TREE_SLOTS; n++) begin
      if (count[n] != '0) begin
        if (!found || key_before(
                head[n][0].single.stamp, head[n][0].sector, earliest.single.stamp, earliest.sector
            )) begin
          earliest = head[n][0];
        end
        found = 1'b1;
      end
    end
    if (found) begin
      releasable = 1'b1;
      for (int k = 0; k < N_SECTORS; k++) begin
        if (valid_pad[k]) begin
          if (!key_at_or_before(
                  earliest.single.stamp, earliest.sector, single_pad[k].stamp, sector_t'(k)
              )) begin
            releasable = 1'b0;
          end
        end else if (!stale_pad[k]) begin
          if (!key_at_or_before(
                  earliest.single.stamp, earliest.sector, horizon_pad[k], sector_t'(MAX_SECTORS - 1)
              )) begin
            releasable = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stall_clocks <= 0;
    end else if (!releasable || guard_r != '0 || valid_r[0]) begin
      stall_clocks <= 0;
    end else begin
      stall_clocks <= stall_clocks + 1;
    end
  end

  a_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stall_clocks < PROGRESS_BOUND)
  else $error("pcp_merge: no output for %0d clocks with a releasable single", stall_clocks);

  a_conservation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) singles_in == singles_out + occupancy)
  else $error("pcp_merge: singles in %0d, out %0d, held %0d", singles_in, singles_out, occupancy);

  a_lane_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[1] |-> valid_r[0])
  else $error("pcp_merge: lane 1 valid without lane 0");

  a_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && valid_r[0] && !i_ready |=> valid_r == $past(
      valid_r
  ) && items_r == $past(
      items_r
  ))
  else $error("pcp_merge: output changed under backpressure");

  a_pair_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_single == 2'b11 |-> key_at_or_before(
      items_r[0].stamp, items_r[0].sector, items_r[1].stamp, items_r[1].sector
  ))
  else $error("pcp_merge: lanes out of order");

  a_stream_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_taken[0] && last_valid |-> key_at_or_before(
      last_stamp, last_sector, items_r[0].stamp, items_r[0].sector
  ))
  else $error("pcp_merge: single out of order");

  a_after_frontier :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_taken[0] |-> time_before(
      frontier_r, items_r[0].stamp
  ))
  else $error("pcp_merge: single at or before the frontier");

  a_frontier_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && frontier_r != $past(
      frontier_r
  ) |-> time_before(
      $past(frontier_r), frontier_r
  ))
  else $error("pcp_merge: frontier moved backward");

  a_rejoin_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) time_at_or_before(
      frontier_r, o_frontier
  ))
  else $error("pcp_merge: rejoin time behind the frontier");

  a_mark_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mark_last_r == mark_r - 1'b1)
  else $error("pcp_merge: mark_last_r is not the stamp before the mark");
`endif

endmodule
