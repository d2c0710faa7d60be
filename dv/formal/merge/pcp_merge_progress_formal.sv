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
  // and assume the invariants below at every clock. The invariant task proves
  // five of them by k-induction, and the order task proves all nine with the
  // order lemmas.
`ifdef START_FREE
  logic rst_n;
  assign rst_n = 1'b1;
`elsif ORDER_STEP
  // The order tasks start from any state, reset or not, so no register keeps
  // an initial value.
  logic rst_n;

  always_ff @(posedge i_clk) begin
    rst_n <= 1'b1;
  end
`else
  logic rst_n = 1'b0;

  always_ff @(posedge i_clk) begin
    rst_n <= 1'b1;
  end
`endif

`ifdef ORDER_STEP
  logic first_r;
  logic started_r;
`else
  logic first_r = 1'b1;
  logic started_r = 1'b0;
`endif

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
`ifdef ORDER_STEP
  logic [N_SECTORS-1:0][3:0] seen_r;
`else
  logic [N_SECTORS-1:0][3:0] seen_r = '0;
`endif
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

`ifdef ORDER_LEMMAS
  // Order lemmas, which the order task proves with the invariants. They read
  // the environment's records of each sector and are elaborated only for that
  // task.
  localparam int NODE_HEIGHT[PRESENT_NODES] = '{4, 3, 2, 1, 1};

  function automatic logic [10:0] bound_key(bound_t b);
    return {order_of(b.stamp), b.sector};
  endfunction

  function automatic logic respects(logic [10:0] key, bound_t b);
    return !b.valid || (b.incl ? key >= bound_key(b) : key > bound_key(b));
  endfunction

  function automatic logic below(int upper, int lower);
    for (int k = 1; k <= 4; k++) begin
      if ((lower >> k) == upper) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic order_t later(order_t a, order_t b);
    return (a > b) ? a : b;
  endfunction

  function automatic order_t earlier(order_t a, order_t b);
    return (a < b) ? a : b;
  endfunction

  // lowest order any single a sector has still to hand over
  order_t future[N_SECTORS];
  logic [N_SECTORS-1:0] pending;
  logic [N_SECTORS-1:0] drained;
  order_t lead_order;
  order_t floor_order;
  order_t rejoin_prev_order;

  assign lead_order = order_of(dut.lead_r);
  assign floor_order = order_of(dut.floor_r);
  assign rejoin_prev_order = order_of(u_env.frontier_prev_r);

  always_comb begin
    for (int s = 0; s < N_SECTORS; s++) begin
      pending[s] = u_env.valid_prev_r[s] && !u_env.ready_prev_r[s];
      drained[s] = u_env.stale_prev_r[s] && !u_env.valid_prev_r[s];
      if (pending[s]) begin
        future[s] = order_of(u_env.single_prev_r[s].stamp);
      end else if (drained[s]) begin
        future[s] = earlier(lead_order, rejoin_prev_order) + 1'b1;
      end else begin
        future[s] = later(u_env.promise_r[s] + 1'b1, u_env.taken_r[s]);
      end
    end
  end

  // clocks since reset, up to 7; a bound shows no promise until its subtree's
  // leaves have reached it
  logic [2:0] age_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      age_r <= '0;
    end else if (age_r != 3'd7) begin
      age_r <= age_r + 1'b1;
    end
  end

  function automatic logic fresh(bound_t b, int height);
    return !b.valid && !b.stale && 32'(age_r) <= height;
  endfunction

  // a stale sector may be passed up to the floor, for as long as its stale
  // bound can still sit at that height
  function automatic logic stale_pass(int s, int height);
    logic recent;
    recent = height > 0 && 32'(u_env.quiet_r[s]) >= 7 - height &&
        32'(dut.guard_r) >= 10 - height;
    return (drained[s] || recent) && future[s] > floor_order;
  endfunction

  logic pending_ok;
  logic taken_ok;
  logic deep_ok;
  logic ahead_ok;
  logic held_bound_ok;
  logic future_bound_ok;
  logic floor_ok;
  logic cand_ok;
  logic out_ok;
  logic newest_ok;
  logic stale_lead_ok;

  always_comb begin
    pending_ok = 1'b1;
    taken_ok = 1'b1;
    stale_lead_ok = 1'b1;
    for (int s = 0; s < N_SECTORS; s++) begin
      if (pending[s]) begin
        pending_ok &= order_of(u_env.single_prev_r[s].stamp) > u_env.promise_r[s] &&
            order_of(u_env.single_prev_r[s].stamp) >= u_env.taken_r[s];
      end
      pending_ok &= u_env.promise_r[s] <= u_env.horizon_prev_r[s];
      if (!u_env.stale_prev_r[s]) begin
        taken_ok &= u_env.taken_r[s] <= u_env.horizon_prev_r[s];
      end else begin
        stale_lead_ok &= u_env.promise_r[s] <= earlier(lead_order, rejoin_prev_order) &&
            u_env.taken_r[s] <= earlier(lead_order, rejoin_prev_order);
      end
      for (int i = 0; i < LEAF_DEPTH; i++) begin
        if (i < 32'(leaf_count[s])) begin
          taken_ok &= order_of(leaf_entry[s][i].single.stamp) <= u_env.taken_r[s];
        end
      end
    end
    for (int n = 0; n < PRESENT_NODES; n++) begin
      for (int i = 0; i < NODE_DEPTH; i++) begin
        if (i < 32'(node_count[n])) begin
          taken_ok &= order_of(node_entry[n][i].single.stamp) <=
              u_env.taken_r[node_entry[n][i].sector[1:0]];
          taken_ok &= below(NODE_ID[n], LEAF_BASE + 32'(node_entry[n][i].sector));
        end
      end
    end

    // the environment's settling counts against the clocks since reset and the guard
    if (age_r < 3'd6) begin
      taken_ok &= u_env.settle_r == 3'd6 - age_r;
    end else begin
      taken_ok &= u_env.settle_r == '0;
    end
    for (int s = 0; s < N_SECTORS; s++) begin
      taken_ok &= u_env.quiet_r[s] <= 3'd6;
      if (u_env.quiet_r[s] != '0) begin
        taken_ok &= 32'(dut.guard_r) >= 32'(u_env.quiet_r[s]) + 3 && !u_env.stale_prev_r[s] &&
            !u_env.valid_prev_r[s];
      end
    end

    // the harness's copies of the sector inputs agree with the environment's
    taken_ok &= stale_prev_r == u_env.stale_prev_r;
    if (started_r) begin
      for (int s = 0; s < N_SECTORS; s++) begin
        taken_ok &= u_env.horizon_prev_r[s] == order_of(horizon_prev_r[s]);
      end
    end

    for (int s = 0; s < N_SECTORS; s++) begin
      taken_ok &= 32'(still_r[s]) <= STALE_QUIET;
      if (age_r != 3'd7) begin
        taken_ok &= 32'(still_r[s]) <= 32'(age_r);
      end
    end

    // the first clock after reset
    if (!started_r) begin
      taken_ok &= age_r == '0 && dut.lead_r == '1 && dut.floor_r == '1 && dut.frontier_r == '1 &&
          !dut.cand_valid_r && dut.valid_r == '0 && dut.guard_r == '0 &&
          in_window(dut.local_time_r - DISORDER) && dut.leaf_newest_valid == '0;
      for (int n = 1; n < LEAF_BASE; n++) begin
        taken_ok &= !dut.newest_valid[n];
      end
    end

    // nothing has climbed above the clocks since reset
    for (int s = 0; s < N_SECTORS; s++) begin
      if (age_r == '0) begin
        taken_ok &= leaf_count[s] == '0 && dut.bound[LEAF_BASE+s] == '0;
      end
    end
    for (int n = 0; n < PRESENT_NODES; n++) begin
      if (32'(age_r) <= NODE_HEIGHT[n]) begin
        taken_ok &= node_count[n] == '0 && dut.bound[NODE_ID[n]] == '0;
      end
    end
    if (32'(age_r) <= 5) begin
      for (int l = 0; l < 2; l++) begin
        taken_ok &= !(dut.valid_r[l] && dut.items_r[l].kind == ITEM_SINGLE);
      end
    end

    // every node entry before everything below it and every later single
    deep_ok  = 1'b1;
    ahead_ok = 1'b1;
    for (int n = 0; n < PRESENT_NODES; n++) begin
      for (int i = 0; i < NODE_DEPTH; i++) begin
        if (i < 32'(node_count[n])) begin
          for (int d = 0; d < PRESENT_NODES; d++) begin
            if (below(NODE_ID[n], NODE_ID[d])) begin
              for (int j = 0; j < NODE_DEPTH; j++) begin
                if (j < 32'(node_count[d])) begin
                  deep_ok &= key_of(node_entry[n][i]) <= key_of(node_entry[d][j]);
                end
              end
            end
          end
          for (int s = 0; s < N_SECTORS; s++) begin
            if (below(NODE_ID[n], LEAF_BASE + s)) begin
              ahead_ok &= key_of(node_entry[n][i]) <= {future[s], 2'(s)};
              for (int j = 0; j < LEAF_DEPTH; j++) begin
                if (j < 32'(leaf_count[s])) begin
                  deep_ok &= key_of(node_entry[n][i]) <= key_of(leaf_entry[s][j]);
                end
              end
            end
          end
        end
      end
    end

    // each bound against what is held below it and what is still to come
    held_bound_ok   = 1'b1;
    future_bound_ok = 1'b1;
    for (int s = 0; s < N_SECTORS; s++) begin
      future_bound_ok &= (dut.bound[LEAF_BASE+s].valid &&
          respects({future[s], 4'(s)}, dut.bound[LEAF_BASE+s])) ||
          (dut.bound[LEAF_BASE+s].stale && stale_pass(s, 0)) || fresh(dut.bound[LEAF_BASE+s], 0);
    end
    for (int n = 0; n < PRESENT_NODES; n++) begin
      for (int s = 0; s < N_SECTORS; s++) begin
        if (below(NODE_ID[n], LEAF_BASE + s)) begin
          future_bound_ok &= (dut.bound[NODE_ID[n]].valid &&
              respects({future[s], 4'(s)}, dut.bound[NODE_ID[n]])) ||
              (dut.bound[NODE_ID[n]].stale && stale_pass(s, NODE_HEIGHT[n])) ||
              fresh(dut.bound[NODE_ID[n]], NODE_HEIGHT[n]);
          for (int j = 0; j < LEAF_DEPTH; j++) begin
            if (j < 32'(leaf_count[s])) begin
              held_bound_ok &= (dut.bound[NODE_ID[n]].valid && respects(
                  {order_of(leaf_entry[s][j].single.stamp), leaf_entry[s][j].sector},
                  dut.bound[NODE_ID[n]])) || fresh(dut.bound[NODE_ID[n]], NODE_HEIGHT[n]);
            end
          end
        end
      end
      for (int d = 0; d < PRESENT_NODES; d++) begin
        if (below(NODE_ID[n], NODE_ID[d])) begin
          for (int j = 0; j < NODE_DEPTH; j++) begin
            if (j < 32'(node_count[d])) begin
              held_bound_ok &= (dut.bound[NODE_ID[n]].valid && respects(
                  {order_of(node_entry[d][j].single.stamp), node_entry[d][j].sector},
                  dut.bound[NODE_ID[n]])) || fresh(dut.bound[NODE_ID[n]], NODE_HEIGHT[n]);
            end
          end
        end
      end
    end

    floor_ok = floor_order <= lead_order && floor_order <= rejoin_prev_order;

    // a horizon bound is after every sector at its time, a single's names its sector
    for (int n = 1; n < TREE_SLOTS; n++) begin
      if (present_slot(n) && dut.bound[n].valid) begin
        held_bound_ok &= dut.bound[n].incl ? dut.bound[n].sector < sector_t'(N_SECTORS) :
            dut.bound[n].sector == sector_t'(MAX_SECTORS - 1);
      end
    end

    // the registered frontier candidate
    cand_ok = 1'b1;
    if (dut.cand_valid_r) begin
      for (int s = 0; s < N_SECTORS; s++) begin
        cand_ok &= future[s] > order_of(dut.cand_r) ||
            (dut.cand_stale_r && future[s] > floor_order);
        for (int j = 0; j < LEAF_DEPTH; j++) begin
          if (j < 32'(leaf_count[s])) begin
            cand_ok &= order_of(leaf_entry[s][j].single.stamp) > order_of(dut.cand_r);
          end
        end
      end
      for (int n = 0; n < PRESENT_NODES; n++) begin
        for (int j = 0; j < NODE_DEPTH; j++) begin
          if (j < 32'(node_count[n])) begin
            cand_ok &= order_of(node_entry[n][j].single.stamp) > order_of(dut.cand_r);
          end
        end
      end
    end
    for (int s = 0; s < N_SECTORS; s++) begin
      cand_ok &= future[s] > order_of(dut.frontier_r);
    end

    // singles in the output stage before everything held and to come
    out_ok = 1'b1;
    for (int l = 0; l < 2; l++) begin
      if (dut.valid_r[l] && dut.items_r[l].kind == ITEM_SINGLE) begin
        for (int s = 0; s < N_SECTORS; s++) begin
          out_ok &= {order_of(dut.items_r[l].stamp), dut.items_r[l].sector[1:0]} <=
              {future[s], 2'(s)};
          for (int j = 0; j < LEAF_DEPTH; j++) begin
            if (j < 32'(leaf_count[s])) begin
              out_ok &= {order_of(dut.items_r[l].stamp), dut.items_r[l].sector[1:0]} <=
                  key_of(leaf_entry[s][j]);
            end
          end
        end
        for (int n = 0; n < PRESENT_NODES; n++) begin
          for (int j = 0; j < NODE_DEPTH; j++) begin
            if (j < 32'(node_count[n])) begin
              out_ok &= {order_of(dut.items_r[l].stamp), dut.items_r[l].sector[1:0]} <=
                  key_of(node_entry[n][j]);
            end
          end
        end
      end
    end

    // a horizon that held still climbs the latest-promise tree, a level a clock
    newest_ok = 1'b1;
    if (started_r) begin
      for (int s = 0; s < N_SECTORS; s++) begin
        if (!stale_prev_r[s]) begin
          newest_ok &= dut.leaf_newest_valid[s] && dut.leaf_newest[s] == horizon_prev_r[s];
        end
        for (int n = 0; n < PRESENT_NODES; n++) begin
          if (below(NODE_ID[n], LEAF_BASE + s) && 32'(still_r[s]) >= NODE_HEIGHT[n] + 1) begin
            newest_ok &= dut.newest_valid[NODE_ID[n]] &&
                order_of(dut.newest[NODE_ID[n]]) >= order_of(horizon_prev_r[s]);
          end
        end
        if (32'(still_r[s]) >= 6) begin
          newest_ok &= lead_order >= order_of(horizon_prev_r[s]);
        end
      end
    end
  end

`endif

`ifdef ORDER_STEP
  // The clock marked by hypothesis_r meets every invariant, every lemma and
  // the stale rule, and the next clock must meet each of them again. This
  // register alone keeps an initial value.
  logic hypothesis_r = 1'b1;

  always_ff @(posedge i_clk) begin
    hypothesis_r <= 1'b0;
  end

  always_comb begin
    if (hypothesis_r && rst_n) begin
      assume (counts_ok && sorted_ok && heap_ok && window_ok && frontier_ok && guard_ok &&
          mark_ok && promise_ok && stale_ok && pending_ok && taken_ok && stale_lead_ok &&
          deep_ok && ahead_ok && held_bound_ok && future_bound_ok && floor_ok && cand_ok &&
          out_ok && newest_ok && (stale_rise & ~horizon_reached) == '0);
    end
  end

  // the same lemmas cut per node, sector and lower queue
  logic [PRESENT_NODES-1:0] node_held;
  logic [PRESENT_NODES-1:0] node_heap;
  logic [PRESENT_NODES-1:0] node_future;
  logic [PRESENT_NODES-1:0] node_frontier;
  logic [PRESENT_NODES-1:0] node_stale;
  logic [PRESENT_NODES-1:0] node_cand;
  logic [PRESENT_NODES-1:0] node_out;
  logic [PRESENT_NODES-1:0] node_taken;
  logic [N_SECTORS-1:0] leaf_future;
  logic [N_SECTORS-1:0] leaf_frontier;
  logic [N_SECTORS-1:0] leaf_stale;
  logic [N_SECTORS-1:0] leaf_cand;
  logic [N_SECTORS-1:0] leaf_out;
  logic [N_SECTORS-1:0] later_cand;
  logic [N_SECTORS-1:0] later_frontier;
  logic [N_SECTORS-1:0] later_out;
  logic [PRESENT_NODES-1:0][PRESENT_NODES-1:0] deep_node;
  logic [PRESENT_NODES-1:0][N_SECTORS-1:0] deep_leaf;
  logic [PRESENT_NODES-1:0][N_SECTORS-1:0] ahead_sector;
  logic bound_shape;
  logic [9:0] taken_part;

  function automatic logic lane_single(int l);
    return dut.valid_r[l] && dut.items_r[l].kind == ITEM_SINGLE;
  endfunction

  function automatic logic [8:0] lane_key(int l);
    return {order_of(dut.items_r[l].stamp), dut.items_r[l].sector[1:0]};
  endfunction

  // held singles
  always_comb begin
    node_held = '1;
    node_heap = '1;
    node_frontier = '1;
    node_stale = '1;
    node_cand = '1;
    node_out = '1;
    node_taken = '1;
    leaf_frontier = '1;
    leaf_stale = '1;
    leaf_cand = '1;
    leaf_out = '1;
    deep_node = '1;
    deep_leaf = '1;
    ahead_sector = '1;
    taken_part[2:0] = '1;
    for (int n = 0; n < PRESENT_NODES; n++) begin
      for (int i = 0; i < NODE_DEPTH; i++) begin
        if (i < 32'(node_count[n])) begin
          node_frontier[n] &= order_of(dut.frontier_r) < order_of(node_entry[n][i].single.stamp);
          if (stale_prev_r == '1) begin
            node_stale[n] &= order_of(node_entry[n][i].single.stamp) <= lead_order;
          end
          if (dut.cand_valid_r) begin
            node_cand[n] &= order_of(node_entry[n][i].single.stamp) > order_of(dut.cand_r);
          end
          for (int l = 0; l < 2; l++) begin
            if (lane_single(l)) begin
              node_out[n] &= lane_key(l) <= key_of(node_entry[n][i]);
            end
          end
          node_taken[n] &= order_of(node_entry[n][i].single.stamp) <=
              u_env.taken_r[node_entry[n][i].sector[1:0]];
          taken_part[0] &= below(NODE_ID[n], LEAF_BASE + 32'(node_entry[n][i].sector));
          for (int d = 0; d < PRESENT_NODES; d++) begin
            if (below(NODE_ID[n], NODE_ID[d])) begin
              for (int j = 0; j < NODE_DEPTH; j++) begin
                if (j < 32'(node_count[d])) begin
                  deep_node[n][d] &= key_of(node_entry[n][i]) <= key_of(node_entry[d][j]);
                end
              end
            end
            if (NODE_ID[d] / 2 == NODE_ID[n] && node_count[d] != '0) begin
              node_heap[n] &= key_of(node_entry[n][i]) <= key_of(node_entry[d][0]);
            end
          end
          for (int s = 0; s < N_SECTORS; s++) begin
            if (below(NODE_ID[n], LEAF_BASE + s)) begin
              ahead_sector[n][s] &= key_of(node_entry[n][i]) <= {future[s], 2'(s)};
              for (int j = 0; j < LEAF_DEPTH; j++) begin
                if (j < 32'(leaf_count[s])) begin
                  deep_leaf[n][s] &= key_of(node_entry[n][i]) <= key_of(leaf_entry[s][j]);
                end
              end
            end
            if ((LEAF_BASE + s) / 2 == NODE_ID[n] && leaf_count[s] != '0) begin
              node_heap[n] &= key_of(node_entry[n][i]) <= key_of(leaf_entry[s][0]);
            end
          end
        end
      end
      for (int d = 0; d < PRESENT_NODES; d++) begin
        if (below(NODE_ID[n], NODE_ID[d])) begin
          for (int j = 0; j < NODE_DEPTH; j++) begin
            if (j < 32'(node_count[d])) begin
              node_held[n] &= (dut.bound[NODE_ID[n]].valid && respects(
                  {order_of(node_entry[d][j].single.stamp), node_entry[d][j].sector},
                  dut.bound[NODE_ID[n]])) || fresh(dut.bound[NODE_ID[n]], NODE_HEIGHT[n]);
            end
          end
        end
      end
    end
    for (int s = 0; s < N_SECTORS; s++) begin
      for (int j = 0; j < LEAF_DEPTH; j++) begin
        if (j < 32'(leaf_count[s])) begin
          leaf_frontier[s] &= order_of(dut.frontier_r) < order_of(leaf_entry[s][j].single.stamp);
          if (stale_prev_r == '1) begin
            leaf_stale[s] &= order_of(leaf_entry[s][j].single.stamp) <= lead_order;
          end
          if (dut.cand_valid_r) begin
            leaf_cand[s] &= order_of(leaf_entry[s][j].single.stamp) > order_of(dut.cand_r);
          end
          for (int l = 0; l < 2; l++) begin
            if (lane_single(l)) begin
              leaf_out[s] &= lane_key(l) <= key_of(leaf_entry[s][j]);
            end
          end
          taken_part[1] &= order_of(leaf_entry[s][j].single.stamp) <= u_env.taken_r[s];
          for (int n = 0; n < PRESENT_NODES; n++) begin
            if (below(NODE_ID[n], LEAF_BASE + s)) begin
              node_held[n] &= (dut.bound[NODE_ID[n]].valid && respects(
                  {order_of(leaf_entry[s][j].single.stamp), leaf_entry[s][j].sector},
                  dut.bound[NODE_ID[n]])) || fresh(dut.bound[NODE_ID[n]], NODE_HEIGHT[n]);
            end
          end
        end
      end
      if (!u_env.stale_prev_r[s]) begin
        taken_part[2] &= u_env.taken_r[s] <= u_env.horizon_prev_r[s];
      end
    end
  end

  // bounds, the frontier and the output stage against later singles
  always_comb begin
    node_future = '1;
    later_out = '1;
    bound_shape = 1'b1;
    for (int s = 0; s < N_SECTORS; s++) begin
      leaf_future[s] = (dut.bound[LEAF_BASE+s].valid &&
          respects({future[s], 4'(s)}, dut.bound[LEAF_BASE+s])) ||
          (dut.bound[LEAF_BASE+s].stale && stale_pass(s, 0)) || fresh(dut.bound[LEAF_BASE+s], 0);
      later_cand[s] = !dut.cand_valid_r || future[s] > order_of(dut.cand_r) ||
          (dut.cand_stale_r && future[s] > floor_order);
      later_frontier[s] = future[s] > order_of(dut.frontier_r);
      for (int l = 0; l < 2; l++) begin
        if (lane_single(l)) begin
          later_out[s] &= lane_key(l) <= {future[s], 2'(s)};
        end
      end
      for (int n = 0; n < PRESENT_NODES; n++) begin
        if (below(NODE_ID[n], LEAF_BASE + s)) begin
          node_future[n] &= (dut.bound[NODE_ID[n]].valid &&
              respects({future[s], 4'(s)}, dut.bound[NODE_ID[n]])) ||
              (dut.bound[NODE_ID[n]].stale && stale_pass(s, NODE_HEIGHT[n])) ||
              fresh(dut.bound[NODE_ID[n]], NODE_HEIGHT[n]);
        end
      end
    end
    for (int n = 1; n < TREE_SLOTS; n++) begin
      if (present_slot(n) && dut.bound[n].valid) begin
        bound_shape &= dut.bound[n].incl ? dut.bound[n].sector < sector_t'(N_SECTORS) :
            dut.bound[n].sector == sector_t'(MAX_SECTORS - 1);
      end
    end
  end

  // the environment's records and the state after reset
  always_comb begin
    taken_part[9:3] = '1;
    if (age_r < 3'd6) begin
      taken_part[3] = u_env.settle_r == 3'd6 - age_r;
    end else begin
      taken_part[3] = u_env.settle_r == '0;
    end
    for (int s = 0; s < N_SECTORS; s++) begin
      taken_part[4] &= u_env.quiet_r[s] <= 3'd6;
      if (u_env.quiet_r[s] != '0) begin
        taken_part[4] &= 32'(dut.guard_r) >= 32'(u_env.quiet_r[s]) + 3 &&
            !u_env.stale_prev_r[s] && !u_env.valid_prev_r[s];
      end
    end
    taken_part[5] = stale_prev_r == u_env.stale_prev_r;
    if (started_r) begin
      for (int s = 0; s < N_SECTORS; s++) begin
        taken_part[5] &= u_env.horizon_prev_r[s] == order_of(horizon_prev_r[s]);
      end
    end
    for (int s = 0; s < N_SECTORS; s++) begin
      taken_part[6] &= 32'(still_r[s]) <= STALE_QUIET;
      if (age_r != 3'd7) begin
        taken_part[6] &= 32'(still_r[s]) <= 32'(age_r);
      end
    end
    if (!started_r) begin
      taken_part[7] = age_r == '0 && dut.lead_r == '1 && dut.floor_r == '1 &&
          dut.frontier_r == '1 && !dut.cand_valid_r && dut.valid_r == '0 && dut.guard_r == '0 &&
          in_window(dut.local_time_r - DISORDER) && dut.leaf_newest_valid == '0;
      for (int n = 1; n < LEAF_BASE; n++) begin
        taken_part[7] &= !dut.newest_valid[n];
      end
    end
    for (int s = 0; s < N_SECTORS; s++) begin
      if (age_r == '0) begin
        taken_part[8] &= leaf_count[s] == '0 && dut.bound[LEAF_BASE+s] == '0;
      end
    end
    for (int n = 0; n < PRESENT_NODES; n++) begin
      if (32'(age_r) <= NODE_HEIGHT[n]) begin
        taken_part[8] &= node_count[n] == '0 && dut.bound[NODE_ID[n]] == '0;
      end
    end
    if (32'(age_r) <= 5) begin
      taken_part[9] = !lane_single(0) && !lane_single(1);
    end
  end

  for (genvar n = 0; n < PRESENT_NODES; n++) begin : g_node_part
    always_comb begin
      if (rst_n) begin
        a_held_bound : assert (node_held[n]);
        a_heap : assert (node_heap[n]);
        a_future_bound : assert (node_future[n]);
        a_frontier : assert (node_frontier[n]);
        a_stale : assert (node_stale[n]);
        a_cand : assert (node_cand[n]);
        a_out : assert (node_out[n]);
      end
    end
  end

  for (genvar s = 0; s < N_SECTORS; s++) begin : g_sector_part
    always_comb begin
      if (rst_n) begin
        a_future_bound : assert (leaf_future[s]);
        a_frontier : assert (leaf_frontier[s]);
        a_stale : assert (leaf_stale[s]);
        a_cand : assert (leaf_cand[s]);
        a_out : assert (leaf_out[s]);
        a_cand_later : assert (later_cand[s]);
        a_frontier_later : assert (later_frontier[s]);
        a_out_later : assert (later_out[s]);
      end
    end
  end

  for (genvar i = 0; i < 10; i++) begin : g_taken_part
    always_comb begin
      if (rst_n) begin
        a_taken : assert (taken_part[i]);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      a_bound_shape : assert (bound_shape);
    end
  end

  // a_deep, a_ahead and the node part of a_taken
  for (genvar n = 0; n < PRESENT_NODES; n++) begin : g_deep_part
    for (genvar d = 0; d < PRESENT_NODES; d++) begin : g_node
      if (below(NODE_ID[n], NODE_ID[d])) begin : g_below
        always_comb begin
          if (rst_n) begin
            a_deep : assert (deep_node[n][d]);
          end
        end
      end
    end
    for (genvar s = 0; s < N_SECTORS; s++) begin : g_sector
      always_comb begin
        if (rst_n) begin
          a_deep : assert (deep_leaf[n][s]);
          a_ahead : assert (ahead_sector[n][s]);
        end
      end
    end
    always_comb begin
      if (rst_n) begin
        a_taken : assert (node_taken[n]);
      end
    end
  end
`endif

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
`ifdef ORDER_LEMMAS
      a_pending : assert (pending_ok);
      a_taken : assert (taken_ok);
      a_stale_lead : assert (stale_lead_ok);
      a_deep : assert (deep_ok);
      a_ahead : assert (ahead_ok);
      a_held_bound : assert (held_bound_ok);
      a_future_bound : assert (future_bound_ok);
      a_floor : assert (floor_ok);
      a_cand : assert (cand_ok);
      a_out : assert (out_ok);
      a_newest : assert (newest_ok);
      a_stale_horizon : assert ((stale_rise & ~horizon_reached) == '0);
`endif
    end
  end
`endif

endmodule
