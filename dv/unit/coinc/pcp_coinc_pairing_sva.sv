module pcp_coinc_pairing_sva
  import pcp_pkg::*;
#(
    // ready clocks after the horizon has passed a key by SETTLE_SPAN before a
    // pair owed at that key counts as lost
    parameter int unsigned OVERDUE_CLOCKS = 4096
) (
    input logic                           i_clk,
    input logic                           i_rst_n,
    input item_t                          i_items      [LANES],
    input logic         [LANES-1:0]       i_valid,
    input logic                           o_ready,
    input time_t                          i_horizon,
    input tm_settings_t                   i_tm_settings[    2],
    input item_t                          o_items      [LANES],
    input logic         [LANES-1:0]       o_valid,
    input logic                           i_ready,
    input logic         [      4:0][31:0] o_counts
);

  // A pair is decided once the horizon passes its key plus the wider window, and
  // around a commit new-epoch pairs wait for the old delayed windows to close.
  localparam time_t SETTLE_SPAN = TIME_W'(DELAY_MAX + 2 * WINDOW_MAX);
  localparam time_t HISTORY_SPAN = TIME_W'(DELAY_MAX + WINDOW_MAX);

  typedef logic [95:0] pair_key_t;

  typedef struct packed {
    time_t    stamp;
    crystal_t crystal;
    sector_t  sector;
    logic     tag;
  } kept_t;

  typedef struct {
    pair_key_t key;
    time_t     stamp;
  } owed_t;

  kept_t                   history        [         $];
  int                      taken          [         $];
  int                      allowed        [pair_key_t];
  int                      owed_count     [pair_key_t];
  int                      left           [pair_key_t];
  owed_t                   owed           [         $];
  bit                      delayed_owed   [pair_key_t];

  // per-clock results, sampled by the properties below
  logic        [LANES-1:0] pair_left;
  logic        [LANES-1:0] pair_listed;
  logic        [LANES-1:0] pair_repeated;
  logic                    owed_overdue;
  int unsigned             overdue_clocks;
  longint                  pairs_out;

  function automatic bit passes(tm_settings_t settings, sector_t a, sector_t b);
    return (a < b) ? settings.fov_mask[a][b] : settings.fov_mask[b][a];
  endfunction

  function automatic pair_key_t key_of(bit delayed, kept_t opener, kept_t later, time_t start);
    item_t item;
    logic  opener_first;
    time_t tof;
    item = '0;
    item.kind = delayed ? ITEM_DELAYED : ITEM_PROMPT;
    item.tag = opener.tag;
    item.stamp = later.stamp;
    opener_first = opener.crystal <= later.crystal;
    item.crystal_a = opener_first ? opener.crystal : later.crystal;
    item.crystal_b = opener_first ? later.crystal : opener.crystal;
    tof = opener_first ? later.stamp - start : start - later.stamp;
    item.tof = tof[TOF_W-1:0];
    return key_of_item(item);
  endfunction

  function automatic pair_key_t key_of_item(item_t item);
    return {item.kind, item.tag, item.stamp, item.crystal_a, item.crystal_b, item.tof};
  endfunction

  function automatic bit is_pair(item_t item);
    return item.kind == ITEM_PROMPT || item.kind == ITEM_DELAYED;
  endfunction

  // candidate pairs of a single that enters
  function automatic void enter(item_t item);
    kept_t single;
    int    partners;
    single.stamp   = item.stamp;
    single.crystal = item.crystal_a;
    single.sector  = item.sector;
    single.tag     = item.tag;

    // prompt partners, full windows left out
    partners       = 0;
    foreach (history[i]) begin
      tm_settings_t settings;
      settings = i_tm_settings[history[i].tag];
      if (!time_before(
              single.stamp, history[i].stamp
          ) && single.stamp - history[i].stamp <= time_t'(settings.window) &&
          taken[i] < OPEN_MAX)
        partners++;
    end
    if (partners >= OPEN_MAX) return;

    foreach (history[i]) begin
      tm_settings_t settings;
      time_t        start;
      pair_key_t    key;
      bit           pass;
      settings = i_tm_settings[history[i].tag];
      pass = passes(settings, history[i].sector, single.sector);

      if (!time_before(
              single.stamp, history[i].stamp
          ) && single.stamp - history[i].stamp <= time_t'(settings.window) &&
          taken[i] < OPEN_MAX) begin
        taken[i]++;
        key = key_of(0, history[i], single, history[i].stamp);
        if (pass) allowed[key]++;
        if (pass && settings.policy == POLICY_ALL) begin
          owed_count[key]++;
          owed.push_back('{key, single.stamp});
        end
      end

      start = history[i].stamp + time_t'(settings.delay);
      if (!time_before(
              single.stamp, start
          ) && single.stamp - start <= time_t'(settings.window)) begin
        key = key_of(1, history[i], single, start);
        if (pass) allowed[key]++;
        if (pass && settings.policy == POLICY_ALL) begin
          owed_count[key]++;
          delayed_owed[key] = 1;
          owed.push_back('{key, single.stamp});
        end
      end
    end

    history.push_back(single);
    taken.push_back(0);
    while (history.size() > 0 && single.stamp - history[0].stamp > HISTORY_SPAN) begin
      void'(history.pop_front());
      void'(taken.pop_front());
    end
  endfunction

  // a pair owed at a key is settled when it has left as often as it is owed
  function automatic bit settled(pair_key_t key);
    return left.exists(key) && left[key] >= owed_count[key];
  endfunction

  // Delayed pairs are owed only while no window was closed as DELAY_FULL or
  // HOLD_CLOSED, because the windows that those rules leave out are not tracked here.
  function automatic bit excused(pair_key_t key);
    return delayed_owed.exists(key) && (o_counts[pcp_reg_pkg::COINC_COUNT_DELAY_FULL] != '0 ||
                                        o_counts[pcp_reg_pkg::COINC_COUNT_HOLD_CLOSED] != '0);
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      history.delete();
      taken.delete();
      allowed.delete();
      owed_count.delete();
      left.delete();
      owed.delete();
      delayed_owed.delete();
      pair_left      <= '0;
      pair_listed    <= '0;
      pair_repeated  <= '0;
      owed_overdue   <= 1'b0;
      overdue_clocks <= 0;
      pairs_out      <= 0;
    end else begin
      logic        [LANES-1:0] left_now;
      logic        [LANES-1:0] listed_now;
      logic        [LANES-1:0] repeated_now;
      int unsigned             clocks;

      // pairs out
      left_now     = '0;
      listed_now   = '0;
      repeated_now = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (o_valid[lane] && i_ready && is_pair(o_items[lane])) begin
          pair_key_t key;
          int        times;
          key = key_of_item(o_items[lane]);
          times = left.exists(key) ? left[key] + 1 : 1;
          left[key] = times;
          left_now[lane] = 1'b1;
          listed_now[lane] = allowed.exists(key);
          repeated_now[lane] = allowed.exists(key) && times > allowed[key];
        end
      end
      pairs_out     <= pairs_out + left_now[0] + left_now[1];
      pair_left     <= left_now;
      pair_listed   <= listed_now;
      pair_repeated <= repeated_now;

      // singles in
      for (int lane = 0; lane < LANES; lane++) begin
        if (i_valid[lane] && o_ready && i_items[lane].kind == ITEM_SINGLE) enter(i_items[lane]);
      end

      // the oldest owed pair that has not left
      while (owed.size() > 0 && (settled(
          owed[0].key
      ) || excused(
          owed[0].key
      )))
      void'(owed.pop_front());
      clocks = 0;
      if (owed.size() > 0 && time_before(owed[0].stamp + SETTLE_SPAN, i_horizon))
        clocks = overdue_clocks + (i_ready ? 1 : 0);
      // report a lost pair once, and leave it to the final count
      owed_overdue <= clocks > OVERDUE_CLOCKS;
      if (clocks > OVERDUE_CLOCKS) begin
        void'(owed.pop_front());
        clocks = 0;
      end
      overdue_clocks <= clocks;
    end
  end

  final begin
    int missing;
    int owed_total;
    int excused_total;
    missing = 0;
    owed_total = 0;
    excused_total = 0;
    foreach (owed_count[key]) begin
      owed_total += owed_count[key];
      if (excused(key)) excused_total += owed_count[key];
      else if (!settled(key)) missing++;
    end
    $display(
        "pairing: %0d pairs out since the last reset, %0d owed, %0d delayeds of them excused by DELAY_FULL or HOLD_CLOSED, %0d missing",
        pairs_out, owed_total, excused_total, missing);
    assert (missing == 0)
    else $error("pairing: %0d owed pairs never left the unit", missing);
  end

  generate
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      assert property (@(posedge i_clk) disable iff (!i_rst_n) pair_left[lane] |-> pair_listed[lane])
      else $error("pairing: lane %0d gave a pair of singles that are not partners", lane);
      assert property (@(posedge i_clk) disable iff (!i_rst_n) pair_left[lane] |-> !pair_repeated[lane])
      else $error("pairing: lane %0d gave a pair more often than its singles allow", lane);
    end
  endgenerate

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !owed_overdue)
  else
    $error(
        "pairing: an owed pair has not left %0d ready clocks after it was decidable", OVERDUE_CLOCKS
    );

endmodule

bind pcp_coinc pcp_coinc_pairing_sva u_pairing_sva (.*);
