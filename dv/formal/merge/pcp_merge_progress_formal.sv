module pcp_merge_progress_formal
  import pcp_pkg::*;
  import pcp_merge_pkg::*;
#(
    parameter int N_SECTORS = 4
) (
    input logic                                                               i_clk,
    input single_t [N_SECTORS-1:0]                                            i_single,
    input logic    [N_SECTORS-1:0]                                            i_single_valid,
    input time_t   [N_SECTORS-1:0]                                            i_horizon,
    input logic    [N_SECTORS-1:0]                                            i_stale,
    input logic    [N_SECTORS-1:0]                                            i_rejoin,
    input time_t                                                              i_local_time,
    input logic                                                               i_tm_pending,
    input time_t                                                              i_tm_commit_time,
    input logic    [N_SECTORS-1:0][INGRESS_LOSS_CAUSES-1:0][LOSS_COUNT_W-1:0] i_loss_report,
    input logic                                                               i_ready
);

  localparam int SEQ_W = 5;
  localparam time_t BASE = TIME_MARK_PERIOD - time_t'(17);
  localparam time_t SPAN = time_t'(33);
  localparam int PRESENT_NODES = 5;
  localparam int STALE_QUIET = 8;
  localparam time_t DISORDER = time_t'(DISORDER_BOUND);
  localparam int NODE_ID[PRESENT_NODES] = '{1, 2, 4, 8, 9};

  typedef logic [6:0] order_t;

  // 0 for all ones, else the offset in the window plus one
  function automatic order_t order_of(time_t t);
    time_t offset;
    offset = t - BASE;
    return (t == '1) ? '0 : order_t'(offset) + order_t'(1);
  endfunction

  function automatic logic in_window(time_t t);
    return (t - BASE) < SPAN;
  endfunction

  // offset in the window, then the sector
  function automatic logic [8:0] key_of(entry_t e);
    return {order_of(e.single.stamp), e.sector[1:0]};
  endfunction

  // The progress and stale tasks start from any state instead of from reset
  // and assume the invariants below at every clock. From reset, the invariant
  // task proves five of them and the reach task checks the rest to its depth
  // only.
`ifdef START_FREE
  logic rst_n;
  assign rst_n = 1'b1;
`else
  logic rst_n = 1'b0;

  always_ff @(posedge i_clk) begin
    rst_n <= 1'b1;
  end
`endif

  logic first_r = 1'b1;
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= rst_n;
  end

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  single_t [N_SECTORS-1:0] single;
  logic [N_SECTORS-1:0] single_ready;
  time_t frontier;
  logic report;
  item_t [1:0] items;
  logic [1:0] valid;
  time_t horizon_out;
  logic [N_SECTORS-1:0][SEQ_W-1:0] accepted;

  // energy and tag play no part in the order
  always_comb begin
    single = i_single;
    for (int s = 0; s < N_SECTORS; s++) begin
      single[s].energy = '0;
      single[s].tag    = 1'b0;
    end
  end

  pcp_merge #(
      .N_SECTORS(N_SECTORS)
  ) dut (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_single        (single),
      .i_single_valid  (i_single_valid),
      .o_single_ready  (single_ready),
      .i_horizon       (i_horizon),
      .i_stale         (i_stale),
      .i_rejoin        (i_rejoin),
      .o_frontier      (frontier),
      .i_local_time    (i_local_time),
      .i_tm_pending    (i_tm_pending),
      .i_tm_commit_time(i_tm_commit_time),
      .o_report        (report),
      .i_loss_report   (i_loss_report),
      .o_items         (items),
      .o_valid         (valid),
      .i_ready         (i_ready),
      .o_horizon       (horizon_out)
  );

  pcp_merge_env #(
      .N_SECTORS(N_SECTORS),
      .SEQ_W    (SEQ_W)
  ) u_env (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_single      (single),
      .i_single_valid(i_single_valid),
      .i_single_ready(single_ready),
      .i_horizon     (i_horizon),
      .i_stale       (i_stale),
      .i_rejoin      (i_rejoin),
      .i_frontier    (frontier),
      .i_local_time  (i_local_time),
      .o_accepted    (accepted)
  );

  // queue contents
  logic [COUNT_W-1:0] leaf_count[N_SECTORS];
  entry_t [LEAF_DEPTH-1:0] leaf_entry[N_SECTORS];
  logic [COUNT_W-1:0] node_count[PRESENT_NODES];
  entry_t [NODE_DEPTH-1:0] node_entry[PRESENT_NODES];
  logic [MAX_SECTORS-1:N_SECTORS] absent_leaf_empty;
  logic [LEAF_BASE-1:1] node_empty;

  for (genvar k = 0; k < N_SECTORS; k++) begin : g_leaf_state
    assign leaf_count[k] = dut.g_leaf[k].u_leaf.u_queue.count_r;
    assign leaf_entry[k] = dut.g_leaf[k].u_leaf.u_queue.entry_r;
  end

  for (genvar k = N_SECTORS; k < MAX_SECTORS; k++) begin : g_absent_state
    assign absent_leaf_empty[k] = dut.g_leaf[k].u_leaf.u_queue.count_r == '0;
  end

  for (genvar i = 0; i < PRESENT_NODES; i++) begin : g_node_state
    assign node_count[i] = dut.g_node[NODE_ID[i]].u_node.u_queue.count_r;
    assign node_entry[i] = dut.g_node[NODE_ID[i]].u_node.u_queue.entry_r;
  end

  for (genvar n = 1; n < LEAF_BASE; n++) begin : g_node_empty
    assign node_empty[n] = dut.g_node[n].u_node.u_queue.count_r == '0;
  end

  // earliest single held in the tree
  logic held_found;
  logic [8:0] held_first;

  always_comb begin
    held_found = 1'b0;
    held_first = '1;
    for (int s = 0; s < N_SECTORS; s++) begin
      for (int i = 0; i < LEAF_DEPTH; i++) begin
        if (i < 32'(leaf_count[s]) && key_of(leaf_entry[s][i]) < held_first) begin
          held_first = key_of(leaf_entry[s][i]);
          held_found = 1'b1;
        end
      end
    end
    for (int n = 0; n < PRESENT_NODES; n++) begin
      for (int i = 0; i < NODE_DEPTH; i++) begin
        if (i < 32'(node_count[n]) && key_of(node_entry[n][i]) < held_first) begin
          held_first = key_of(node_entry[n][i]);
          held_found = 1'b1;
        end
      end
    end
  end

  // the earliest held single is releasable when no live sector can still
  // send one before it
  logic releasable;

  always_comb begin
    releasable = held_found;
    for (int s = 0; s < N_SECTORS; s++) begin
      if (i_single_valid[s]) begin
        if (held_first > {order_of(single[s].stamp), 2'(s)}) begin
          releasable = 1'b0;
        end
      end else if (!i_stale[s] || i_rejoin[s]) begin
        if (held_first[8:2] > order_of(i_horizon[s])) begin
          releasable = 1'b0;
        end
      end
    end
  end

  // stale declarations
  logic [N_SECTORS-1:0] stale_prev_r;
  logic [N_SECTORS-1:0] stale_rise;
  time_t [N_SECTORS-1:0] horizon_prev_r;
  logic [N_SECTORS-1:0][3:0] still_r;
  logic [N_SECTORS-1:0] horizon_reached;

  assign stale_rise = i_stale & ~stale_prev_r & ~i_rejoin;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      stale_prev_r <= '0;
    end else begin
      stale_prev_r <= i_stale & ~i_rejoin;
    end
  end

  // clocks in a row that a live sector kept its horizon, up to STALE_QUIET
  always_ff @(posedge i_clk) begin
    horizon_prev_r <= i_horizon;
    for (int s = 0; s < N_SECTORS; s++) begin
      if (!rst_n || i_stale[s] || i_rejoin[s] || i_horizon[s] != horizon_prev_r[s]) begin
        still_r[s] <= '0;
      end else if (32'(still_r[s]) < STALE_QUIET) begin
        still_r[s] <= still_r[s] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < N_SECTORS; s++) begin
      horizon_reached[s] = order_of(i_horizon[s]) <= order_of(frontier);
    end
  end

  // A sector goes stale only after its horizon held still for STALE_QUIET
  // clocks, and a_stale_horizon shows that the rejoin time has reached that
  // horizon by then. The progress task assumes the latter instead.
`ifdef START_FREE
`ifdef PART_STALE
  localparam logic QUIET_RULE = 1'b1;
`else
  localparam logic QUIET_RULE = 1'b0;
`endif
`else
  localparam logic QUIET_RULE = 1'b1;
`endif

  always_comb begin
    for (int s = 0; s < N_SECTORS; s++) begin
      if (rst_n && stale_rise[s]) begin
        if (QUIET_RULE) begin
          assume (32'(still_r[s]) == STALE_QUIET && i_horizon[s] == horizon_prev_r[s]);
        end else begin
          assume (horizon_reached[s]);
        end
      end
    end
  end

  // still clocks seen since the first clock, for a free start
  logic [N_SECTORS-1:0][3:0] seen_r = '0;
  logic [N_SECTORS-1:0] seen_full;

  always_comb begin
    for (int s = 0; s < N_SECTORS; s++) begin
      seen_full[s] = 32'(seen_r[s]) == STALE_QUIET;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < N_SECTORS; s++) begin
      if (i_stale[s] || i_rejoin[s] || i_horizon[s] != horizon_prev_r[s]) begin
        seen_r[s] <= '0;
      end else if (32'(seen_r[s]) < STALE_QUIET) begin
        seen_r[s] <= seen_r[s] + 1'b1;
      end
    end
  end

  // clocks since a rejoin, as the merge counts them
  logic [GUARD_W-1:0] guard_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      guard_r <= '0;
    end else if (i_rejoin != '0) begin
      guard_r <= GUARD_W'(REJOIN_GUARD);
    end else if (guard_r != '0) begin
      guard_r <= guard_r - 1'b1;
    end
  end

  // Backpressure is left free and not counted, because it cannot hold an
  // empty output stage.
  logic stalled;
  logic [4:0] stall_r;

  assign stalled = releasable && !valid[0] && guard_r == '0;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      stall_r <= '0;
    end else if (stalled) begin
      stall_r <= stall_r + 1'b1;
    end else begin
      stall_r <= '0;
    end
  end

  // invariants
  logic counts_ok;
  logic sorted_ok;
  logic heap_ok;
  logic window_ok;
  logic frontier_ok;
  logic guard_ok;
  logic mark_ok;
  logic stale_ok;

  function automatic logic entry_in_window(entry_t e);
    return in_window(e.single.stamp) && e.single.stamp != BASE && e.sector < sector_t'(N_SECTORS);
  endfunction

  always_comb begin
    counts_ok = (absent_leaf_empty == '1) && node_empty[3] && node_empty[5] && node_empty[6] &&
        node_empty[7];
    for (int n = 10; n < LEAF_BASE; n++) begin
      counts_ok &= node_empty[n];
    end
    for (int s = 0; s < N_SECTORS; s++) begin
      counts_ok &= 32'(leaf_count[s]) <= LEAF_DEPTH;
    end
    for (int n = 0; n < PRESENT_NODES; n++) begin
      counts_ok &= 32'(node_count[n]) <= NODE_DEPTH;
    end

    // each queue in key order, its own sector only at a leaf
    sorted_ok = 1'b1;
    window_ok = 1'b1;
    for (int s = 0; s < N_SECTORS; s++) begin
      for (int i = 0; i < LEAF_DEPTH; i++) begin
        if (i < 32'(leaf_count[s])) begin
          window_ok &= entry_in_window(leaf_entry[s][i]);
          sorted_ok &= leaf_entry[s][i].sector == sector_t'(s);
          if (i > 0) begin
            sorted_ok &= key_of(leaf_entry[s][i-1]) <= key_of(leaf_entry[s][i]);
          end
        end
      end
    end
    for (int n = 0; n < PRESENT_NODES; n++) begin
      for (int i = 0; i < NODE_DEPTH; i++) begin
        if (i < 32'(node_count[n])) begin
          window_ok &= entry_in_window(node_entry[n][i]);
          if (i > 0) begin
            sorted_ok &= key_of(node_entry[n][i-1]) <= key_of(node_entry[n][i]);
          end
        end
      end
    end

    // a node holds nothing after the heads of its children
    heap_ok = 1'b1;
    for (int n = 0; n < PRESENT_NODES; n++) begin
      for (int i = 0; i < NODE_DEPTH; i++) begin
        if (i < 32'(node_count[n])) begin
          for (int c = 0; c < PRESENT_NODES; c++) begin
            if (NODE_ID[c] / 2 == NODE_ID[n] && node_count[c] != '0) begin
              heap_ok &= key_of(node_entry[n][i]) <= key_of(node_entry[c][0]);
            end
          end
          for (int s = 0; s < N_SECTORS; s++) begin
            if ((LEAF_BASE + s) / 2 == NODE_ID[n] && leaf_count[s] != '0) begin
              heap_ok &= key_of(node_entry[n][i]) <= key_of(leaf_entry[s][0]);
            end
          end
        end
      end
    end

    window_ok &= dut.frontier_r == '1 || in_window(dut.frontier_r);
    window_ok &= dut.lead_r == '1 || in_window(dut.lead_r);
    window_ok &= dut.floor_r == '1 || in_window(dut.floor_r);
    for (int l = 0; l < 2; l++) begin
      if (dut.valid_r[l] && dut.items_r[l].kind == ITEM_SINGLE) begin
        window_ok &= in_window(dut.items_r[l].stamp) && dut.items_r[l].stamp != BASE;
      end
    end
    if (started_r) begin
      window_ok &= in_window(dut.local_time_r - DISORDER) && in_window(dut.stale_start);
    end
    frontier_ok = !held_found || order_of(dut.frontier_r) < held_first[8:2];
    guard_ok = guard_r == dut.guard_r && 32'(guard_r) <= REJOIN_GUARD &&
        stale_prev_r == dut.u_markers.stale_prev_r[N_SECTORS-1:0];

    // while every sector is stale, nothing held is after the rejoin time
    stale_ok = 1'b1;
    if (stale_prev_r == '1) begin
      for (int s = 0; s < N_SECTORS; s++) begin
        for (int i = 0; i < LEAF_DEPTH; i++) begin
          if (i < 32'(leaf_count[s])) begin
            stale_ok &= order_of(leaf_entry[s][i].single.stamp) <= order_of(dut.lead_r);
          end
        end
      end
      for (int n = 0; n < PRESENT_NODES; n++) begin
        for (int i = 0; i < NODE_DEPTH; i++) begin
          if (i < 32'(node_count[n])) begin
            stale_ok &= order_of(node_entry[n][i].single.stamp) <= order_of(dut.lead_r);
          end
        end
      end
    end
    mark_ok = (dut.mark_r == TIME_MARK_PERIOD || dut.mark_r == TIME_MARK_PERIOD * 2) &&
        dut.mark_last_r == dut.mark_r - 1'b1 && dut.mark_next_r == dut.mark_r + TIME_MARK_PERIOD;
  end

  // promises on their way up the tree, none from an absent leaf
  logic promise_ok;

  function automatic logic present_slot(int n);
    return n == 1 || n == 2 || n == 4 || n == 8 || n == 9 ||
        (n >= LEAF_BASE && n < LEAF_BASE + N_SECTORS);
  endfunction

  function automatic logic stamp_ok(time_t t);
    return t == '1 || in_window(t);
  endfunction

  always_comb begin
    promise_ok = !dut.cand_valid_r || stamp_ok(dut.cand_r);
    for (int n = 1; n < TREE_SLOTS; n++) begin
      if (present_slot(n)) begin
        promise_ok &= !dut.bound[n].valid || stamp_ok(dut.bound[n].stamp);
        promise_ok &= !dut.bound[n].valid || !dut.bound[n].incl ||
            (in_window(dut.bound[n].stamp) && dut.bound[n].stamp != BASE);
        promise_ok &= !dut.newest_valid[n] || stamp_ok(dut.newest[n]);
      end else begin
        promise_ok &= dut.bound[n] == '0 && !dut.newest_valid[n];
      end
    end
  end

  logic state_ok;

  assign state_ok = counts_ok && sorted_ok && heap_ok && window_ok && frontier_ok && guard_ok &&
      mark_ok && promise_ok && stale_ok;

`ifdef START_FREE
  always_comb begin
    assume (state_ok);
    if (first_r) begin
      assume (stall_r == '0);
    end
  end

  always_comb begin
`ifdef PART_STALE
    a_stale_horizon : assert ((stale_rise & seen_full & ~horizon_reached) == '0);
`else
    a_progress : assert (stall_r < 5'(PROGRESS_BOUND));
`endif
  end
`else
  always_comb begin
    if (rst_n) begin
      a_counts : assert (counts_ok);
      a_sorted : assert (sorted_ok);
      a_heap : assert (heap_ok);
      a_window : assert (window_ok);
      a_frontier : assert (frontier_ok);
      a_guard : assert (guard_ok);
      a_mark : assert (mark_ok);
      a_promise : assert (promise_ok);
      a_stale : assert (stale_ok);
    end
  end
`endif

endmodule
