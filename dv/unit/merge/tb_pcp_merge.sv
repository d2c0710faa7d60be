// tb_pcp_merge: sector drivers that behave like ingress outputs against a
// reference of the merge rules. +test=NAME selects the scenario, -G N_SECTORS
// the build.
module tb_pcp_merge #(
    parameter int N_SECTORS = 16
);
  import pcp_pkg::*;
  import pcp_tb_pkg::*;

  localparam int LAST_SECTOR = MAX_SECTORS - 1;
  localparam int SORTER_DEPTH = 32;
  localparam time_t DISORDER = time_t'(DISORDER_BOUND);
  localparam int PROGRESS_BOUND = 16;

  // scenario knobs
  string test_name;
  int unsigned run_cycles;
  int unsigned single_percent;
  int unsigned horizon_percent;
  longint unsigned horizon_step;
  longint unsigned grid;
  longint unsigned spread;
  int unsigned ready_percent;
  int unsigned stale_per_mille;
  int unsigned rejoin_per_mille;
  int unsigned loss_percent;
  longint unsigned time_step;
  time_t time_origin;
  int unsigned reset_at;
  int unsigned commit_every;
  bit all_stale_phase;
  bit jump_phase;
  bit travel_first;
  int unsigned travel_clocks;
  bit rate_mode;
  bit race_mode;
  int unsigned min_singles;
  bit flap_mode;
  int unsigned stale_timeout;
  int unsigned reset_length;
  bit order_mode;
  int unsigned order_episodes;

  logic clk;
  logic rst_base_n;
  logic rst_tb_n;
  logic rst_n;

  pcp_tb_clk #(
      .MAX_CYCLES(5_000_000)
  ) u_clk (
      .o_clk  (clk),
      .o_rst_n(rst_base_n)
  );

  assign rst_n = rst_base_n && rst_tb_n;

  single_t [N_SECTORS-1:0] single;
  logic [N_SECTORS-1:0] single_valid;
  logic [N_SECTORS-1:0] single_ready;
  time_t [N_SECTORS-1:0] horizon;
  logic [N_SECTORS-1:0] stale;
  logic [N_SECTORS-1:0] rejoin;
  logic [N_SECTORS-1:0] marker_busy;
  time_t frontier;
  time_t local_time;
  logic tm_pending;
  time_t tm_commit_time;
  logic report;
  logic [N_SECTORS-1:0][INGRESS_LOSS_CAUSES-1:0][LOSS_COUNT_W-1:0] loss_report;
  item_t [1:0] items;
  logic [1:0] valid;
  logic ready;
  time_t out_horizon;

  pcp_merge #(
      .N_SECTORS(N_SECTORS)
  ) dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_single        (single),
      .i_single_valid  (single_valid),
      .o_single_ready  (single_ready),
      .i_horizon       (horizon),
      .i_stale         (stale),
      .i_rejoin        (rejoin),
      .o_marker_busy   (marker_busy),
      .o_frontier      (frontier),
      .i_local_time    (local_time),
      .i_tm_pending    (tm_pending),
      .i_tm_commit_time(tm_commit_time),
      .o_report        (report),
      .i_loss_report   (loss_report),
      .o_items         (items),
      .o_valid         (valid),
      .i_ready         (ready),
      .o_horizon       (out_horizon)
  );

  // key order of the specification
  function automatic bit key_before(time_t at, int as, time_t bt, int bs);
    if (at == bt) return as < bs;
    return time_before(at, bt);
  endfunction

  // sector models
  single_t sorter[N_SECTORS][$];
  single_t expect_out[N_SECTORS][$];
  time_t hz[N_SECTORS];
  bit is_stale[N_SECTORS];
  bit stale_prev[N_SECTORS];
  bit rejoin_now[N_SECTORS];
  int unsigned crystal_seq[N_SECTORS];
  logic [LOSS_COUNT_W-1:0] loss_delta[N_SECTORS][INGRESS_LOSS_CAUSES];

  // token expectations
  typedef struct {
    item_kind_e kind;
    time_t stamp;
  } marker_t;
  marker_t expect_marker[N_SECTORS][$];
  typedef struct {
    int sector;
    int cause;
    logic [31:0] value;
  } loss_t;
  loss_t expect_loss[$][$];
  int unsigned reports_seen;

  // markers of every sector in the order the merge saw them placed, ties in
  // sector order, and the clock at which the items now on the output were loaded
  typedef struct {
    item_kind_e kind;
    int sector;
    longint unsigned placed;
  } placement_t;
  placement_t marker_order[$];
  longint unsigned load_cycle;
  longint unsigned n_overlap;

  // stream state
  time_t next_mark;
  bit mark_seen;
  time_t last_mark;
  bit last_valid;
  time_t last_stamp;
  int last_sector;
  time_t horizon_seen;
  bit horizon_seen_valid;
  int loss_mark;
  int loss_pos;
  time_t commit_time;
  bit commit_live;
  time_t local_hist[8];

  // results
  longint unsigned cycle;
  longint unsigned n_in;
  longint unsigned n_out;
  longint unsigned n_marks;
  longint unsigned n_flags;
  longint unsigned n_loss;
  longint unsigned n_markers;
  longint unsigned n_ties;
  longint unsigned n_stale_events;
  longint unsigned n_rejoins;
  longint unsigned n_resets;
  longint unsigned n_wraps;
  longint unsigned stall;
  longint unsigned max_stall;
  longint unsigned rejoin_quiet;
  longint unsigned rate_window_out;
  longint unsigned rate_window_clocks;
  bit generating;
  bit draining;

  // sectors that flap at the fastest rate that STALE_TIMEOUT allows, and long sink stalls
  int unsigned quiet[N_SECTORS];
  int unsigned active_left[N_SECTORS];
  int unsigned stale_left[N_SECTORS];
  int unsigned stall_left;
  int unsigned open_left;
  int unsigned sink_hold;
  int unsigned stales_in_stall[N_SECTORS];
  int unsigned most_in_stall;
  longint unsigned stall_stretches;
  longint unsigned stalled_clocks;

  // the sectors hold a stale declaration or a rejoin while their marker is busy, as the
  // ingress does; off where a test drives events past that rule
  bit obey_busy;
  longint unsigned n_held_stale;
  longint unsigned n_held_rejoin;
  longint unsigned held_clocks[N_SECTORS];
  longint unsigned longest_hold;

  function automatic bit held(int k);
    return obey_busy && marker_busy[k];
  endfunction

  function automatic time_t rand_time(longint unsigned span);
    return time_t'({$urandom, $urandom}) % time_t'(span);
  endfunction

  function automatic void reset_models();
    for (int k = 0; k < N_SECTORS; k++) begin
      sorter[k].delete();
      expect_out[k].delete();
      expect_marker[k].delete();
      hz[k] = '1;
      is_stale[k] = 1'b0;
      stale_prev[k] = 1'b0;
      rejoin_now[k] = 1'b0;
      for (int c = 0; c < INGRESS_LOSS_CAUSES; c++) loss_delta[k][c] = '0;
    end
    expect_loss.delete();
    reports_seen = 0;
    marker_order.delete();
    load_cycle = 0;
    next_mark = TIME_MARK_PERIOD;
    mark_seen = 1'b0;
    last_valid = 1'b0;
    horizon_seen_valid = 1'b0;
    loss_mark = -1;
    loss_pos = 0;
    commit_live = 1'b0;
    stall = 0;
    rejoin_quiet = 0;
  endfunction

  // sorted insert, equal times keep arrival order
  function automatic void sorter_insert(int k, single_t s);
    int pos;
    pos = sorter[k].size();
    for (int i = 0; i < sorter[k].size(); i++) begin
      if (time_before(s.stamp, sorter[k][i].stamp)) begin
        pos = i;
        break;
      end
    end
    sorter[k].insert(pos, s);
  endfunction

  function automatic void new_single(int k, time_t after);
    single_t s;
    time_t   base;
    base = after + 1;
    if (grid > 1) base = time_t'(((base + time_t'(grid) - 1) / time_t'(grid)) * time_t'(grid));
    s.stamp = base + time_t'(grid) * (rand_time(spread / grid + 1));
    s.energy = energy_t'($urandom);
    s.crystal = crystal_t'({sector_t'(k), LOCAL_ID_W'(crystal_seq[k])});
    s.tag = 1'($urandom);
    crystal_seq[k]++;
    sorter_insert(k, s);
  endfunction

  function automatic bit offered(int k);
    if (sorter[k].size() == 0) return 1'b0;
    return is_stale[k] || time_at_or_before(sorter[k][0].stamp, hz[k]);
  endfunction

  // earliest accepted single still owed, against every sector's promise
  function automatic bit releasable();
    bit found;
    time_t et;
    int es;
    found = 1'b0;
    et = '0;
    es = 0;
    for (int k = 0; k < N_SECTORS; k++) begin
      if (expect_out[k].size() != 0) begin
        if (!found || key_before(expect_out[k][0].stamp, k, et, es)) begin
          et = expect_out[k][0].stamp;
          es = k;
        end
        found = 1'b1;
      end
    end
    if (!found) return 1'b0;
    for (int k = 0; k < N_SECTORS; k++) begin
      if (single_valid[k]) begin
        if (key_before(single[k].stamp, k, et, es)) return 1'b0;
      end else if (!stale[k]) begin
        if (key_before(horizon[k], LAST_SECTOR, et, es)) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // output checks
  task automatic take_single(item_t it);
    int k;
    single_t want;
    k = int'(it.sector);
    check(k < N_SECTORS && expect_out[k].size() != 0, $sformatf(
          "single from sector %0d that was never sent (t=%0h)", k, it.stamp));
    if (k >= N_SECTORS || expect_out[k].size() == 0) return;
    want = expect_out[k].pop_front();
    check(
        it.stamp == want.stamp && it.energy == want.energy && it.tag == want.tag &&
              it.crystal_a == want.crystal,
        $sformatf(
        "sector %0d single got t=%0h e=%0h c=%0h want t=%0h e=%0h c=%0h",
        k,
        it.stamp,
        it.energy,
        it.crystal_a,
        want.stamp,
        want.energy,
        want.crystal
        ));
    check(
        it.crystal_b == '0 && it.tof == '0 && it.gate == '0 && it.beat == '0 && !it.flag &&
              it.code == '0 && it.value == '0,
        "single with stray fields");
    if (last_valid) begin
      check(!key_before(it.stamp, k, last_stamp, last_sector), $sformatf(
            "order: t=%0h s=%0d after t=%0h s=%0d", it.stamp, k, last_stamp, last_sector));
      if (it.stamp == last_stamp && k != last_sector) n_ties++;
      if (it.stamp < last_stamp) n_wraps++;
    end
    last_valid  = 1'b1;
    last_stamp  = it.stamp;
    last_sector = k;
    check(time_before(out_horizon, it.stamp), $sformatf(
          "single t=%0h not after o_horizon %0h", it.stamp, out_horizon));
    if (mark_seen) begin
      check(time_at_or_before(last_mark, it.stamp), $sformatf(
            "single t=%0h before the mark %0h ahead of it", it.stamp, last_mark));
    end
    check(time_before(it.stamp, next_mark), $sformatf(
          "single t=%0h passed mark %0h", it.stamp, next_mark));
    if (marker_order.size() != 0) begin
      check(marker_order[0].placed >= load_cycle, $sformatf(
            "single t=%0h s=%0d loaded at clock %0d passed the marker of sector %0d from clock %0d",
            it.stamp,
            k,
            load_cycle,
            marker_order[0].sector,
            marker_order[0].placed
            ));
    end
    n_out++;
    if (rate_mode && cycle >= 400 && cycle < 2400) rate_window_out++;
  endtask

  task automatic close_loss_walk();
    if (loss_mark >= 0 && loss_mark < expect_loss.size()) begin
      check(
          loss_pos == expect_loss[loss_mark].size(), $sformatf(
          "mark %0d: %0d loss tokens, want %0d", loss_mark, loss_pos, expect_loss[loss_mark].size()
          ));
    end
  endtask

  task automatic take_item(item_t it);
    case (it.kind)
      ITEM_SINGLE: take_single(it);
      ITEM_TIME_MARK: begin
        check(it.stamp == next_mark, $sformatf("mark %0h, want %0h", it.stamp, next_mark));
        check(it.flag == (commit_live && commit_time == it.stamp), $sformatf(
              "mark %0h commit flag %0b", it.stamp, it.flag));
        if (it.flag) begin
          n_flags++;
          commit_live = 1'b0;
        end
        close_loss_walk();
        loss_mark++;
        loss_pos  = 0;
        mark_seen = 1'b1;
        last_mark = it.stamp;
        next_mark = next_mark + TIME_MARK_PERIOD;
        n_marks++;
      end
      ITEM_LOSS: begin
        check(
            loss_mark >= 0 && loss_mark < expect_loss.size() &&
                  loss_pos < expect_loss[loss_mark].size(),
            "unexpected loss token");
        if (loss_mark >= 0 && loss_mark < expect_loss.size() &&
            loss_pos < expect_loss[loss_mark].size()) begin
          check(
              int'(it.sector) == expect_loss[loss_mark][loss_pos].sector &&
                    int'(it.code) == expect_loss[loss_mark][loss_pos].cause &&
                    it.value == expect_loss[loss_mark][loss_pos].value &&
                    it.stamp == last_mark,
              $sformatf(
              "loss token s=%0d c=%0d v=%0d t=%0h want s=%0d c=%0d v=%0d t=%0h",
              it.sector,
              it.code,
              it.value,
              it.stamp,
              expect_loss[loss_mark][loss_pos].sector,
              expect_loss[loss_mark][loss_pos].cause,
              expect_loss[loss_mark][loss_pos].value,
              last_mark
              ));
          loss_pos++;
        end
        n_loss++;
      end
      ITEM_STALE, ITEM_RECOVER: begin
        int k;
        k = int'(it.sector);
        check(marker_order.size() != 0, "marker with none placed");
        if (marker_order.size() != 0) begin
          check(marker_order[0].kind == it.kind && marker_order[0].sector == k, $sformatf(
                "marker kind %0d sector %0d, want kind %0d sector %0d placed at clock %0d",
                it.kind,
                k,
                marker_order[0].kind,
                marker_order[0].sector,
                marker_order[0].placed
                ));
          void'(marker_order.pop_front());
        end
        check(k < N_SECTORS && expect_marker[k].size() != 0, $sformatf(
              "unexpected marker kind %0d sector %0d", it.kind, k));
        if (k < N_SECTORS && expect_marker[k].size() != 0) begin
          marker_t m;
          m = expect_marker[k].pop_front();
          check(m.kind == it.kind && m.stamp == it.stamp, $sformatf(
                "marker sector %0d kind %0d t=%0h, want kind %0d t=%0h",
                k,
                it.kind,
                it.stamp,
                m.kind,
                m.stamp
                ));
        end
        n_markers++;
      end
      default: check(1'b0, $sformatf("item kind %0d from the merge", it.kind));
    endcase
  endtask

  // stimulus and checks, once per clock
  int unsigned reset_clocks = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_clocks++;
      if (reset_clocks > 1) check(valid == 2'b00, "output valid during reset");
    end else begin
      reset_clocks = 0;
      cycle++;

      // what the DUT took in the clock that ends here
      for (int k = 0; k < N_SECTORS; k++) begin
        if (single_valid[k] && single_ready[k]) begin
          check(sorter[k].size() != 0 && single[k] == sorter[k][0], "taken single not offered");
          expect_out[k].push_back(sorter[k].pop_front());
          n_in++;
        end
      end

      // output stream
      check(!(valid[1] && !valid[0]), "lane 1 without lane 0");
      if (valid[0] && ready) begin
        take_item(items[0]);
        if (valid[1]) take_item(items[1]);
      end
      if (!valid[0] || ready) load_cycle = cycle;

      // frontier: forward only, rejoin time never behind it
      if (horizon_seen_valid && out_horizon != horizon_seen) begin
        check(time_before(horizon_seen, out_horizon), $sformatf(
              "o_horizon moved back %0h -> %0h", horizon_seen, out_horizon));
      end
      horizon_seen = out_horizon;
      horizon_seen_valid = 1'b1;
      check(time_at_or_before(out_horizon, frontier), "o_frontier behind o_horizon");

      // progress
      if (releasable() && !valid[0] && rejoin_quiet == 0) begin
        stall++;
        if (stall > max_stall) max_stall = stall;
        check(stall < PROGRESS_BOUND, $sformatf(
              "no output %0d clocks with a releasable single", stall));
      end else begin
        stall = 0;
      end
      if (rejoin_quiet != 0) rejoin_quiet--;

      // loss snapshots move on a report
      if (report) begin
        loss_t list[$];
        list.delete();
        for (int k = 0; k < N_SECTORS; k++) begin
          for (int c = 0; c < INGRESS_LOSS_CAUSES; c++) begin
            loss_report[k][c] <= loss_delta[k][c];
            if (loss_delta[k][c] != 0) list.push_back('{k, c, loss_delta[k][c]});
            loss_delta[k][c] = '0;
          end
        end
        expect_loss.push_back(list);
        reports_seen++;
      end
      if (loss_percent != 0 && $urandom_range(99) < loss_percent) begin
        int k, c;
        k = $urandom_range(N_SECTORS - 1);
        c = $urandom_range(INGRESS_LOSS_CAUSES - 1);
        loss_delta[k][c] += 32'($urandom_range(5, 1));
      end

      // commit requests on a later mark
      if (commit_every != 0 && !commit_live && cycle % commit_every == 0) begin
        commit_time = next_mark + TIME_MARK_PERIOD * time_t'($urandom_range(3, 1));
        commit_live = 1'b1;
      end

      // first clock of a stale sector: marker with the frontier of that clock
      for (int k = 0; k < N_SECTORS; k++) begin
        if (stale[k] && !stale_prev[k]) begin
          expect_marker[k].push_back('{ITEM_STALE, out_horizon});
        end
        if ((stale[k] && !stale_prev[k]) || rejoin[k]) begin
          if (marker_order.size() != 0) n_overlap++;
          marker_order.push_back('{rejoin[k] ? ITEM_RECOVER : ITEM_STALE, k, cycle});
        end
        stale_prev[k] = stale[k];
      end

      // sector drivers
      for (int k = 0; k < N_SECTORS; k++) begin
        if (flap_mode && generating) begin
          flap_sector(k);
        end else if (!is_stale[k]) begin
          if (generating && sorter[k].size() < SORTER_DEPTH && $urandom_range(
                  99
              ) < single_percent) begin
            new_single(k, hz[k]);
          end
          if ((generating || draining) && !rejoin_now[k] && $urandom_range(
                  99
              ) < horizon_percent) begin
            hz[k] = hz[k] + time_t'($urandom_range(32'(horizon_step), 1));
          end
          if (generating && stale_per_mille != 0 && $urandom_range(
                  999
              ) < stale_per_mille && !held(
                  k
              )) begin
            is_stale[k] = 1'b1;
            n_stale_events++;
          end
        end else if ((sorter[k].size() == 0 || $urandom_range(
                1
            )) && (generating || draining) && $urandom_range(
                999
            ) < rejoin_per_mille && !held(
                k
            )) begin
          // rejoin: the frontier in this clock becomes the horizon
          is_stale[k] = 1'b0;
          rejoin_now[k] = 1'b1;
          hz[k] = frontier;
          expect_marker[k].push_back('{ITEM_RECOVER, frontier});
          rejoin_quiet = 24;
          n_rejoins++;
        end
      end


      // drive the next clock
      for (int k = 0; k < N_SECTORS; k++) begin
        single_valid[k] <= offered(k);
        single[k] <= (sorter[k].size() != 0) ? sorter[k][0] : '0;
        horizon[k] <= hz[k];
        stale[k] <= is_stale[k];
        rejoin[k] <= rejoin_now[k];
        rejoin_now[k] = 1'b0;
      end
      if (flap_mode && generating) ready <= flap_ready();
      else if (sink_hold != 0) begin
        ready <= 1'b0;
        sink_hold--;
      end else ready <= rate_mode || ($urandom_range(99) < ready_percent);
      tm_pending <= commit_live;
      tm_commit_time <= commit_live ? commit_time :
          next_mark + TIME_MARK_PERIOD * time_t'($urandom_range(
          1
      ));
      for (int i = 7; i > 0; i--) local_hist[i] = local_hist[i-1];
      local_hist[0] = local_time;
      local_time <= local_time + time_t'(time_step);
      if (rate_mode && cycle >= 400 && cycle < 2400) rate_window_clocks++;
    end
  end

  // A flapping sector is live for a random number of active clocks, often none, then silent
  // for exactly the stale timeout, then stale for one to three clocks. A rejoin counts as
  // activity, so no two stale declarations of a sector are closer than the timeout allows.
  function automatic void flap_sector(int k);
    if (is_stale[k]) begin
      if (stale_left[k] > 0) stale_left[k]--;
      if (stale_left[k] == 0 && held(k)) begin
        n_held_rejoin++;
        note_hold(k);
      end else if (stale_left[k] == 0 && (sorter[k].size() == 0 || $urandom_range(1))) begin
        held_clocks[k] = 0;
        is_stale[k] = 1'b0;
        rejoin_now[k] = 1'b1;
        hz[k] = frontier;
        expect_marker[k].push_back('{ITEM_RECOVER, frontier});
        rejoin_quiet = 24;
        n_rejoins++;
        quiet[k] = 0;
        active_left[k] = ($urandom_range(99) < 60) ? 0 : $urandom_range(120, 1);
      end
    end else if (active_left[k] > 0) begin
      active_left[k]--;
      if (sorter[k].size() < SORTER_DEPTH && $urandom_range(99) < single_percent)
        new_single(k, hz[k]);
      if (!rejoin_now[k] && $urandom_range(99) < horizon_percent)
        hz[k] = hz[k] + time_t'($urandom_range(32'(horizon_step), 1));
    end else begin
      quiet[k]++;
      if (quiet[k] >= stale_timeout && held(k)) begin
        n_held_stale++;
        note_hold(k);
      end else if (quiet[k] >= stale_timeout) begin
        held_clocks[k] = 0;
        is_stale[k] = 1'b1;
        stale_left[k] = ($urandom_range(99) < 70) ? 1 : $urandom_range(3, 2);
        n_stale_events++;
        if (stall_left != 0) begin
          stales_in_stall[k]++;
          if (stales_in_stall[k] > most_in_stall) most_in_stall = stales_in_stall[k];
        end
      end
    end
  endfunction

  function automatic void note_hold(int k);
    held_clocks[k]++;
    if (held_clocks[k] > longest_hold) longest_hold = held_clocks[k];
  endfunction

  // the sink stalls for 100 to 1,500 clocks at a time, then takes items for a while
  function automatic bit flap_ready();
    if (stall_left != 0) begin
      stall_left--;
      stalled_clocks++;
      if (stall_left == 0) open_left = $urandom_range(300, 20);
      return 1'b0;
    end
    if (open_left != 0) open_left--;
    if (open_left == 0) begin
      stall_left = $urandom_range(1500, 100);
      stall_stretches++;
      for (int k = 0; k < N_SECTORS; k++) stales_in_stall[k] = 0;
      return 1'b0;
    end
    return $urandom_range(99) < ready_percent;
  endfunction

  // scenario sequencing
  task automatic drive_idle();
    single_valid <= '0;
    single <= '0;
    horizon <= '1;
    stale <= '0;
    rejoin <= '0;
    ready <= 1'b0;
    tm_pending <= 1'b0;
    tm_commit_time <= '0;
    loss_report <= '0;
    local_time <= time_origin;
  endtask

  task automatic mid_reset();
    @(negedge clk);
    rst_tb_n = 1'b0;
    repeat (reset_length) @(posedge clk);
    @(negedge clk);
    for (int k = 0; k < N_SECTORS; k++) n_in -= expect_out[k].size();
    reset_models();
    drive_idle();
    n_resets++;
    rst_tb_n = 1'b1;
  endtask

  task automatic check_stale_frontier();
    time_t want_low;
    time_t want_high;
    want_low  = local_hist[5] - DISORDER;
    want_high = local_hist[0] - DISORDER;
    check(time_at_or_before(want_low, out_horizon) && time_at_or_before(out_horizon, want_high),
          $sformatf(
          "all stale: o_horizon %0h not near local time %0h less the bound",
          out_horizon,
          local_hist[0]
          ));
  endtask

  // every sector rejoins, one a clock, at the frontier of its clock
  task automatic rejoin_all();
    for (int k = 0; k < N_SECTORS; k++) begin
      @(negedge clk);
      is_stale[k] = 1'b0;
      rejoin_now[k] = 1'b1;
      hz[k] = frontier;
      expect_marker[k].push_back('{ITEM_RECOVER, frontier});
      rejoin_quiet = 24;
      n_rejoins++;
    end
    last_valid = 1'b0;
  endtask

  // one live sector releases a burst while its stale neighbour rejoins a few
  // clocks later just under it; every other sector stays stale
  task automatic rejoin_race();
    generating = 1'b0;
    @(negedge clk);
    for (int k = 2; k < N_SECTORS; k++) is_stale[k] = 1'b1;
    for (int episode = 0; episode < 160; episode++) begin
      single_t s;
      @(negedge clk);
      is_stale[0] = 1'b1;
      n_stale_events++;
      for (int i = 0; i < 4; i++) begin
        s.stamp = hz[1] + time_t'(1000 * (i + 1));
        s.energy = energy_t'(i);
        s.crystal = crystal_t'({sector_t'(1), LOCAL_ID_W'(crystal_seq[1]++)});
        s.tag = 1'b0;
        sorter_insert(1, s);
      end
      repeat (12) @(negedge clk);
      hz[1] = hz[1] + 10_000;
      repeat (episode % 10) @(negedge clk);
      is_stale[0] = 1'b0;
      rejoin_now[0] = 1'b1;
      hz[0] = frontier;
      expect_marker[0].push_back('{ITEM_RECOVER, frontier});
      rejoin_quiet = 24;
      n_rejoins++;
      @(negedge clk);
      s.stamp = hz[0] + 1;
      s.energy = '0;
      s.crystal = crystal_t'({sector_t'(0), LOCAL_ID_W'(crystal_seq[0]++)});
      s.tag = 1'b1;
      sorter_insert(0, s);
      hz[0] = hz[0] + 2;
      repeat (30) @(negedge clk);
      if (time_before(hz[0], hz[1])) hz[0] = hz[1];
    end
  endtask

  // a live sector goes stale once its busy marker has left
  task automatic declare_stale(int k);
    while (held(k)) @(negedge clk);
    is_stale[k] = 1'b1;
    n_stale_events++;
  endtask

  // a stale sector rejoins once it has drained and its busy marker has left
  task automatic rejoin_sector(int k);
    int waited;
    waited = 0;
    while ((sorter[k].size() != 0 || held(k)) && waited < 400) begin
      @(negedge clk);
      waited++;
    end
    while (held(k)) @(negedge clk);
    is_stale[k] = 1'b0;
    rejoin_now[k] = 1'b1;
    hz[k] = frontier;
    expect_marker[k].push_back('{ITEM_RECOVER, frontier});
    rejoin_quiet = 24;
    n_rejoins++;
  endtask

  // A high sector goes stale, then a lower one a few clocks later, while the
  // loss reports after a time mark are walked or while the sink stalls; both
  // rejoin later in either order.
  task automatic marker_order_run();
    for (int episode = 0; episode < order_episodes; episode++) begin
      int high;
      int low;
      high = $urandom_range(N_SECTORS - 1, 1);
      low  = $urandom_range(high - 1, 0);
      if (episode % 2 == 0) begin
        @(posedge clk iff report);
        repeat (2) @(posedge clk);
      end else begin
        sink_hold = $urandom_range(12, 6);
      end
      @(negedge clk);
      declare_stale(high);
      repeat ($urandom_range(3, 1)) @(negedge clk);
      declare_stale(low);
      repeat ($urandom_range(40, 20)) @(negedge clk);
      if ($urandom_range(1)) begin
        rejoin_sector(low);
        repeat ($urandom_range(2)) @(negedge clk);
        rejoin_sector(high);
      end else begin
        rejoin_sector(high);
        repeat ($urandom_range(2)) @(negedge clk);
        rejoin_sector(low);
      end
      repeat ($urandom_range(40, 20)) @(negedge clk);
    end
  endtask

  task automatic drain();
    int guard;
    generating = 1'b0;
    draining = 1'b1;
    guard = 0;
    while (guard < 20000) begin
      bit busy;
      @(posedge clk);
      busy = 1'b0;
      for (int k = 0; k < N_SECTORS; k++) begin
        if (sorter[k].size() != 0 || expect_out[k].size() != 0 || expect_marker[k].size() != 0)
          busy = 1'b1;
      end
      if (!busy) break;
      guard++;
    end
    check(guard < 20000, "drain did not finish");
    if (guard >= 20000) begin
      for (int k = 0; k < N_SECTORS; k++) begin
        if (sorter[k].size() != 0 || expect_out[k].size() != 0 || expect_marker[k].size() != 0)
          $display("sector %0d: %0d to send, %0d owed, %0d markers owed, stale %0b", k,
                   sorter[k].size(), expect_out[k].size(), expect_marker[k].size(), is_stale[k]);
      end
      $display("stale sectors %b, local time %0h, rejoin time %0h", stale, local_time, frontier);
    end
    draining = 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "merge_random";
    run_cycles = 6000;
    single_percent = 35;
    horizon_percent = 40;
    horizon_step = 4000;
    grid = 1;
    spread = 6000;
    ready_percent = 80;
    stale_per_mille = 0;
    rejoin_per_mille = 0;
    loss_percent = 0;
    time_step = 64'd3906;
    time_origin = '0;
    reset_at = 0;
    commit_every = 0;
    all_stale_phase = 1'b0;
    jump_phase = 1'b0;
    travel_first = 1'b0;
    travel_clocks = 400;
    rate_mode = 1'b0;
    race_mode = 1'b0;
    min_singles = 2000;
    flap_mode = 1'b0;
    stale_timeout = 64;
    obey_busy = 1'b1;
    reset_length = 3;
    order_mode = 1'b0;
    order_episodes = 0;
    n_held_stale = 0;
    n_held_rejoin = 0;
    longest_hold = 0;
    foreach (held_clocks[k]) held_clocks[k] = 0;

    case (test_name)
      "merge_random": begin
        horizon_step = 2_000_000;
        spread = 3_000_000;
        loss_percent = 5;
        commit_every = 1500;
      end
      "merge_unused_leaves", "merge_random_init": begin
        horizon_step = 2_000_000;
        spread = 3_000_000;
        stale_per_mille = 2;
        rejoin_per_mille = 20;
        loss_percent = 5;
        commit_every = 1000;
        run_cycles = 8000;
      end
      "merge_quick_rejoin": begin
        // stale sectors hold singles far past the others and come back at once
        horizon_step = 1_000_000;
        spread = 40_000_000;
        stale_per_mille = 2;
        rejoin_per_mille = 600;
        run_cycles = 12000;
      end
      "merge_rejoin_race": begin
        race_mode   = 1'b1;
        min_singles = 500;
      end
      "merge_marker_flood": begin
        // sectors flap between stale and live faster than markers can leave, and
        // ignore the busy marker
        obey_busy = 1'b0;
        horizon_step = 1_000_000;
        spread = 40_000_000;
        stale_per_mille = 15;
        rejoin_per_mille = 600;
        run_cycles = 12000;
      end
      "merge_marker_stall": begin
        // the sector times run far ahead of local time, so stale sectors rejoin
        // to drain
        flap_mode = 1'b1;
        stale_timeout = 64;
        rejoin_per_mille = 20;
        single_percent = 20;
        horizon_step = 1_000_000;
        spread = 3_000_000;
        run_cycles = 30000;
        min_singles = 500;
      end
      "merge_ties": begin
        grid = 1000;
        spread = 3000;
        horizon_step = 3000;
        single_percent = 50;
      end
      "merge_watermarks": begin
        single_percent = 0;
        horizon_step = 40_000_000;
        min_singles = 0;
      end
      "merge_wrap": begin
        // stale from reset while local time runs up to just short of the wrap
        travel_first = 1'b1;
        time_step = 64'd80_000_000;
        travel_clocks = 3_518_430;
        horizon_step = 2_000_000;
        spread = 3_000_000;
        min_singles = 1000;
      end
      "merge_marks": begin
        horizon_step = 20_000_000;
        spread = 30_000_000;
        commit_every = 300;
        ready_percent = 70;
      end
      "merge_loss": begin
        horizon_step = 20_000_000;
        spread = 30_000_000;
        loss_percent = 60;
      end
      "merge_backpressure": begin
        ready_percent = 25;
        horizon_step = 2_000_000;
        spread = 3_000_000;
      end
      "merge_stale_rejoin": begin
        horizon_step = 2_000_000;
        spread = 3_000_000;
        stale_per_mille = 3;
        rejoin_per_mille = 20;
        run_cycles = 10000;
      end
      "merge_all_stale": begin
        horizon_step = 2_000_000;
        spread = 3_000_000;
        time_step = 64'd20_000_000;
        all_stale_phase = 1'b1;
        commit_every = 700;
      end
      "merge_stale_jump": begin
        horizon_step = 2_000_000;
        spread = 3_000_000;
        time_step = 64'd80_000_000;
        jump_phase = 1'b1;
        travel_clocks = 1_800_000;
        run_cycles = 3000;
        min_singles = 1000;
      end
      "merge_reset": begin
        horizon_step = 2_000_000;
        spread = 3_000_000;
        reset_at = 2500;
        loss_percent = 5;
        commit_every = 900;
      end
      "merge_reset_short": begin
        // one clock of reset with markers and a loss walk under way
        horizon_step = 2_000_000;
        spread = 3_000_000;
        stale_per_mille = 3;
        rejoin_per_mille = 20;
        reset_at = 2500;
        reset_length = 1;
        loss_percent = 5;
        commit_every = 900;
      end
      "merge_marker_order": begin
        order_mode = 1'b1;
        order_episodes = 40;
        horizon_step = 20_000_000;
        spread = 30_000_000;
        loss_percent = 60;
        ready_percent = 90;
        min_singles = 1000;
      end
      "merge_rate_16": begin
        rate_mode = 1'b1;
        single_percent = 100;
        horizon_percent = 100;
        horizon_step = 2_000;
        spread = 100;
        run_cycles = 2600;
      end
      default: ;
    endcase

    n_in = 0;
    n_out = 0;
    n_marks = 0;
    n_flags = 0;
    n_loss = 0;
    n_markers = 0;
    n_ties = 0;
    n_stale_events = 0;
    n_rejoins = 0;
    n_resets = 0;
    n_wraps = 0;
    max_stall = 0;
    cycle = 0;
    rate_window_out = 0;
    rate_window_clocks = 0;
    for (int k = 0; k < N_SECTORS; k++) begin
      crystal_seq[k] = 0;
      quiet[k] = 0;
      active_left[k] = flap_mode ? $urandom_range(120) : 0;
      stale_left[k] = 0;
      stales_in_stall[k] = 0;
    end
    stall_left = 0;
    open_left = 0;
    sink_hold = 0;
    n_overlap = 0;
    most_in_stall = 0;
    stall_stretches = 0;
    stalled_clocks = 0;
    rst_tb_n = 1'b1;
    generating = 1'b0;
    draining = 1'b0;
    reset_models();
    drive_idle();
    for (int i = 0; i < 8; i++) local_hist[i] = time_origin;

    if (travel_first) begin
      for (int k = 0; k < N_SECTORS; k++) is_stale[k] = 1'b1;
      n_stale_events += N_SECTORS;
    end
    // the state the design starts from, before reset clears it
    #1
    $display(
        "start state: frontier %0h mark %0h lane valid %0b", dut.frontier_r, dut.mark_r, dut.valid_r
    );
    @(posedge rst_n);
    // sectors start just after local time, horizons there too
    for (int k = 0; k < N_SECTORS; k++) hz[k] = time_origin;
    if (travel_first) begin
      repeat (travel_clocks) @(posedge clk);
      check_stale_frontier();
      rejoin_all();
      time_step = 64'd3906;
    end
    generating = 1'b1;

    if (race_mode) begin
      rejoin_race();
    end else if (order_mode) begin
      marker_order_run();
    end else if (reset_at != 0) begin
      repeat (reset_at) @(posedge clk);
      mid_reset();
      for (int k = 0; k < N_SECTORS; k++) hz[k] = time_origin;
      repeat (run_cycles - reset_at) @(posedge clk);
    end else begin
      repeat (run_cycles) @(posedge clk);
    end

    if (all_stale_phase || jump_phase) begin
      time_t before_jump;
      // every sector stale: the frontier follows local time
      generating = 1'b0;
      drain();
      @(negedge clk);
      for (int k = 0; k < N_SECTORS; k++) is_stale[k] = 1'b1;
      n_stale_events += N_SECTORS;
      before_jump = out_horizon;
      repeat (travel_clocks) @(posedge clk);
      check_stale_frontier();
      if (jump_phase) begin
        check((out_horizon - before_jump) > TIME_HALF, $sformatf(
              "jump of only %0h", out_horizon - before_jump));
      end
      rejoin_all();
      time_step  = 64'd3906;
      generating = 1'b1;
      repeat (run_cycles) @(posedge clk);
    end

    drain();
    // quiet: every horizon has reached the frontier and the marks up to it
    begin
      int quiet;
      int waited;
      quiet  = 0;
      waited = 0;
      while (quiet < 40 && waited < 100000) begin
        @(posedge clk);
        quiet = valid[0] ? 0 : quiet + 1;
        waited++;
      end
      check(quiet >= 40, "output never went quiet");
    end
    begin
      bit any_stale;
      time_t min_h;
      any_stale = 1'b0;
      min_h = hz[0];
      for (int k = 0; k < N_SECTORS; k++) begin
        if (is_stale[k]) any_stale = 1'b1;
        else if (time_before(hz[k], min_h)) min_h = hz[k];
      end
      if (!any_stale) begin
        check(out_horizon == min_h, $sformatf(
              "quiet o_horizon %0h, want the lowest horizon %0h", out_horizon, min_h));
      end
      check(time_before(out_horizon, next_mark - 1), $sformatf(
            "mark %0h still owed with o_horizon %0h", next_mark, out_horizon));
      close_loss_walk();
    end
    for (int k = 0; k < N_SECTORS; k++) begin
      check(expect_out[k].size() == 0, $sformatf(
            "sector %0d: %0d singles never came out", k, expect_out[k].size()));
      check(expect_marker[k].size() == 0, $sformatf(
            "sector %0d: %0d markers never came out", k, expect_marker[k].size()));
    end
    check(n_in == n_out, $sformatf("conservation: %0d in, %0d out", n_in, n_out));
    check(n_out >= min_singles, $sformatf("only %0d singles", n_out));

    $display("singles in %0d out %0d, ties %0d, wraps %0d, marks %0d (flagged %0d), loss %0d",
             n_in, n_out, n_ties, n_wraps, n_marks, n_flags, n_loss);
    $display("stale %0d, rejoins %0d, markers %0d, resets %0d, longest releasable wait %0d",
             n_stale_events, n_rejoins, n_markers, n_resets, max_stall);
    if (commit_every != 0) check(n_flags != 0, "no flagged mark");
    if (flap_mode) begin
      $display(
          "sink stalled %0d times for %0d clocks in all, up to %0d stale declarations of one sector in one stall",
          stall_stretches, stalled_clocks, most_in_stall);
      $display("held for a busy marker: %0d stale clocks, %0d rejoin clocks, longest hold %0d",
               n_held_stale, n_held_rejoin, longest_hold);
      check(
          n_markers >= 1000 && n_held_stale >= 1000 && n_held_rejoin >= 1000 && longest_hold >= 100,
          $sformatf(
          "%0d markers, %0d and %0d clocks held, longest hold %0d",
          n_markers,
          n_held_stale,
          n_held_rejoin,
          longest_hold
          ));
    end
    if (order_mode) begin
      $display("markers placed while another was waiting: %0d", n_overlap);
      // the episodes with a stalled sink place their second marker behind the first
      check(n_overlap >= order_episodes / 2, $sformatf(
            "only %0d markers placed behind another", n_overlap));
    end
    if (test_name == "merge_wrap") check(n_wraps != 0, "time never wrapped");
    if (test_name == "merge_ties") check(n_ties > 100, "too few ties across sectors");
    if (loss_percent != 0) check(n_loss != 0, "no loss token");
    if (rate_mode) begin
      $display("rate: %0d singles in %0d clocks = %0.3f per clock", rate_window_out,
               rate_window_clocks, real'(rate_window_out) / real'(rate_window_clocks));
      check(rate_window_out == 2 * rate_window_clocks, "sustained rate is not two per clock");
    end
    finish(100);
  end

endmodule
