module pcp_ingress
  import pcp_pkg::*;
  import pcp_ingress_pkg::*;
#(
    parameter int unsigned SECTOR = 0,
    parameter int unsigned N_CRYSTALS = 2048,
    parameter int unsigned SORTER_DEPTH = 32
) (
    input  logic                                                            i_clk,
    input  logic                                                            i_rst_n,
    input  logic                                                            i_tvalid,
    output logic                                                            o_tready,
    input  beat_t                                                           i_tdata,
    input  time_t                                                           i_local_time,
    input  tm_settings_t                                                    i_tm_settings   [2],
    input  logic                                                            i_tm_cur_tag,
    input  logic                                                            i_tm_pending,
    input  time_t                                                           i_tm_commit_time,
    output logic                                                            o_late_commit,
    output logic                                                            o_table_read,
    output logic         [                LOCAL_ID_W-1:0]                   o_table_addr,
    input  cal_t                                                            i_table_data    [2],
    input  logic                                                            i_table_hold,
    output single_t                                                         o_single,
    output logic                                                            o_single_valid,
    input  logic                                                            i_single_ready,
    output time_t                                                           o_horizon,
    output logic                                                            o_stale,
    output logic                                                            o_rejoin,
    input  time_t                                                           i_frontier,
    input  logic                                                            i_report,
    output logic         [       INGRESS_LOSS_CAUSES-1:0][LOSS_COUNT_W-1:0] o_loss_report,
    output logic         [pcp_reg_pkg::SECTOR_COUNTS-1:0][            31:0] o_counts
);

  localparam int unsigned CRYSTAL_BEAT_W = $bits(i_tdata.crystal);
  localparam logic [CRYSTAL_BEAT_W-1:0] CRYSTAL_LIMIT = CRYSTAL_BEAT_W'(N_CRYSTALS);
  localparam sector_t SECTOR_ID = sector_t'(SECTOR);
  localparam int unsigned COUNTS = pcp_reg_pkg::SECTOR_COUNTS;

  // run state
  logic run_r;
  logic accept;

  // stage valids and moves
  logic s1_valid_r, s2_valid_r, s3_valid_r, s4_valid_r, s5_valid_r;
  logic s1_move, s2_move, s3_move, s4_move;
  logic    s5_free;

  // stage registers
  // reserved beat fields are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  beat_t   s1_beat_r;
  /* verilator lint_on UNUSEDSIGNAL */
  time_t   s1_local_r;
  logic    s1_fresh_r;
  cal_t    cal_hold_r [2];
  stage2_t s2_r;
  stage3_t s3_r;
  stage4_t s4_r;
  single_t s5_r;

  // horizon state
  time_t horizon_r, horizon_nxt;
  logic                                            rejoined_r;
  time_t                                           rejoin_time_r;
  logic                                            rejoin_pulse_r;

  // stale detection
  logic            [                   31:0]       silence_r;
  logic                                            stale_r;
  logic                                            stale_timeout_reached;
  logic                                            pipe_empty;
  logic                                            go_stale;
  logic                                            rejoin;

  // latest accepted raw time, for late commits
  logic                                            seen_valid_r;
  time_t                                           seen_r;
  logic                                            pending_r;
  logic                                            late_commit_r;

  // sorter
  single_t                                         sorter_head;
  logic                                            sorter_head_valid;
  logic                                            sorter_full;
  logic                                            head_releasable;
  logic                                            force_release;
  logic                                            pop;
  logic                                            s5_insert;
  logic                                            s5_drop;

  // counters
  ingress_events_t                                 events;
  logic            [             COUNTS-1:0][31:0] counts_r;
  logic            [INGRESS_LOSS_CAUSES-1:0][31:0] loss_delta_r;
  logic            [INGRESS_LOSS_CAUSES-1:0][31:0] loss_report_r;

  // link acceptance
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  assign o_tready = run_r && i_rst_n && !i_table_hold && (!s1_valid_r || s1_move);
  assign accept = i_tvalid && o_tready;

  assign o_table_read = accept && (i_tdata.kind == BEAT_SINGLE);
  assign o_table_addr = i_tdata.crystal[LOCAL_ID_W-1:0];

  // stage 1: kind, crystal and tag
  logic         s1_idle;
  logic         s1_single_ok;
  logic         s1_invalid;
  logic         s1_tag;
  // the coincidence settings of the bank are not used here
  /* verilator lint_off UNUSEDSIGNAL */
  tm_settings_t s1_settings;
  /* verilator lint_on UNUSEDSIGNAL */
  cal_t         s1_cal       [2];
  time_t        s1_ahead;
  time_t        s1_behind;
  stage2_t      s2_nxt;

  always_comb begin
    s1_idle      = (s1_beat_r.kind == BEAT_IDLE);
    s1_single_ok = (s1_beat_r.kind == BEAT_SINGLE) && (s1_beat_r.crystal < CRYSTAL_LIMIT);
    s1_invalid   = !s1_idle && !s1_single_ok;

    // the raw time decides the tag
    s1_tag       = i_tm_cur_tag;
    if (i_tm_pending && time_at_or_before(i_tm_commit_time, s1_beat_r.stamp)) begin
      s1_tag = !i_tm_cur_tag;
    end
    s1_settings        = i_tm_settings[s1_tag];

    // the ram output holds only until the next read, so a waiting beat keeps its own copy
    s1_cal[0]          = s1_fresh_r ? i_table_data[0] : cal_hold_r[0];
    s1_cal[1]          = s1_fresh_r ? i_table_data[1] : cal_hold_r[1];

    s1_ahead           = s1_beat_r.stamp - s1_local_r;
    s1_behind          = s1_local_r - s1_beat_r.stamp;

    s2_nxt.idle        = s1_idle;
    s2_nxt.crystal     = s1_beat_r.crystal[LOCAL_ID_W-1:0];
    s2_nxt.energy      = s1_beat_r.energy;
    s2_nxt.stamp       = s1_beat_r.stamp;
    s2_nxt.tag         = s1_tag;
    s2_nxt.distance    = s1_ahead[TIME_W-1] ? s1_behind : s1_ahead;
    s2_nxt.cal         = s1_cal[s1_settings.bank_select];
    s2_nxt.cal_enable  = s1_settings.cal_enable;
    s2_nxt.ts_range    = s1_settings.ts_range;
    s2_nxt.energy_low  = s1_settings.energy_low;
    s2_nxt.energy_high = s1_settings.energy_high;
  end

  // stage 2: range check, gain multiply, time offset
  time_t   s2_range_limit;
  logic    s2_range_fail;
  logic    s2_accepted;
  stage3_t s3_nxt;

  always_comb begin
    s2_range_limit    = time_t'({s2_r.ts_range, RANGE_SHIFT'(0)});
    s2_range_fail     = !s2_r.idle && (s2_r.distance > s2_range_limit);
    s2_accepted       = !s2_r.idle && !s2_range_fail;

    s3_nxt.idle       = s2_r.idle;
    s3_nxt.crystal    = s2_r.crystal;
    s3_nxt.energy     = s2_r.energy;
    s3_nxt.scaled     = s2_r.energy * s2_r.cal.gain;
    s3_nxt.cal_enable = s2_r.cal_enable;
    s3_nxt.stamp      = s2_r.stamp;
    s3_nxt.corrected  = s2_r.stamp;
    if (s2_r.cal_enable) begin
      s3_nxt.corrected = s2_r.stamp + time_t'(s2_r.cal.offset);
    end
    s3_nxt.tag         = s2_r.tag;
    s3_nxt.energy_low  = s2_r.energy_low;
    s3_nxt.energy_high = s2_r.energy_high;
  end

  // stage 3: energy clamp and window, horizon term
  energy_t s3_energy;
  stage4_t s4_nxt;

  always_comb begin
    s3_energy = s3_r.energy;
    if (s3_r.cal_enable && s3_r.scaled[PRODUCT_W-1]) begin
      s3_energy = ENERGY_MAX;
    end else if (s3_r.cal_enable) begin
      s3_energy = s3_r.scaled[GAIN_FRAC_W+:ENERGY_W];
    end

    s4_nxt.idle = s3_r.idle;
    s4_nxt.filtered = !s3_r.idle &&
        ((s3_energy < s3_r.energy_low) || (s3_energy > s3_r.energy_high));
    s4_nxt.crystal = s3_r.crystal;
    s4_nxt.energy = s3_energy;
    s4_nxt.corrected = s3_r.corrected;
    s4_nxt.tag = s3_r.tag;
    s4_nxt.term = s3_r.idle ? s3_r.stamp - WATERMARK_MARGIN : s3_r.stamp - DISORDER_MARGIN;
  end

  // stage 4: late check against the horizon, including a release forced this clock
  logic    s4_late;
  logic    s4_stale_late;
  logic    s4_keep;
  logic    term_after_horizon;
  logic    term_after_head;
  logic    apply_term;
  single_t s5_nxt;

  always_comb begin
    s4_late = time_at_or_before(s4_r.corrected, horizon_r) ||
        (force_release && time_at_or_before(s4_r.corrected, sorter_head.stamp));
    s4_stale_late = rejoined_r && time_at_or_before(s4_r.corrected, rejoin_time_r);
    s4_keep = !s4_r.idle && !s4_r.filtered && !s4_late;

    s5_nxt.stamp = s4_r.corrected;
    s5_nxt.energy = s4_r.energy;
    s5_nxt.crystal = {SECTOR_ID, s4_r.crystal};
    s5_nxt.tag = s4_r.tag;

    term_after_horizon = time_before(horizon_r, s4_r.term);
    term_after_head = time_before(sorter_head.stamp, s4_r.term);
    apply_term = s4_move && (force_release ? term_after_head : term_after_horizon);
  end

  // stage 5: sorter insert, or a drop when a forced release passes the waiting single
  assign head_releasable = sorter_head_valid && (stale_r || time_at_or_before(
      sorter_head.stamp, horizon_r
  ));
  assign force_release = s5_valid_r && sorter_full && !head_releasable;

  assign o_single = sorter_head;
  assign o_single_valid = head_releasable || force_release;
  assign pop = o_single_valid && i_single_ready;

  assign s5_drop = force_release && time_at_or_before(s5_r.stamp, sorter_head.stamp);
  assign s5_insert = s5_valid_r && !s5_drop && (!sorter_full || pop);
  assign s5_free = !s5_valid_r || s5_insert || s5_drop;

  pcp_ingress_sorter #(
      .DEPTH(SORTER_DEPTH)
  ) u_sorter (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_insert    (s5_insert),
      .i_entry     (s5_r),
      .i_pop       (pop),
      .o_head      (sorter_head),
      .o_head_valid(sorter_head_valid),
      .o_full      (sorter_full)
  );

  // pipeline moves
  assign s4_move = s4_valid_r && s5_free;
  assign s3_move = s3_valid_r && (!s4_valid_r || s4_move);
  assign s2_move = s2_valid_r && (!s3_valid_r || s3_move);
  assign s1_move = s1_valid_r && (!s2_valid_r || s2_move);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s4_valid_r <= 1'b0;
      s5_valid_r <= 1'b0;
      s1_fresh_r <= 1'b0;
    end else begin
      s1_fresh_r <= accept;
      if (accept) begin
        s1_valid_r <= 1'b1;
      end else if (s1_move) begin
        s1_valid_r <= 1'b0;
      end
      if (s1_move) begin
        s2_valid_r <= !s1_invalid;
      end else if (s2_move) begin
        s2_valid_r <= 1'b0;
      end
      if (s2_move) begin
        s3_valid_r <= !s2_range_fail;
      end else if (s3_move) begin
        s3_valid_r <= 1'b0;
      end
      if (s3_move) begin
        s4_valid_r <= 1'b1;
      end else if (s4_move) begin
        s4_valid_r <= 1'b0;
      end
      if (s4_move) begin
        s5_valid_r <= s4_keep;
      end else if (s5_free) begin
        s5_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      s1_beat_r  <= i_tdata;
      s1_local_r <= i_local_time;
    end
    if (s1_fresh_r) begin
      cal_hold_r <= i_table_data;
    end
    if (s1_move) begin
      s2_r <= s2_nxt;
    end
    if (s2_move) begin
      s3_r <= s3_nxt;
    end
    if (s3_move) begin
      s4_r <= s4_nxt;
    end
    if (s4_move) begin
      s5_r <= s5_nxt;
    end
  end

  // stale and rejoin
  assign pipe_empty = !s1_valid_r && !s2_valid_r && !s3_valid_r && !s4_valid_r && !s5_valid_r;
  assign stale_timeout_reached = (silence_r >= (i_tm_settings[i_tm_cur_tag].stale_timeout - 32'd1));

  // stale waits for an empty pipeline, so no beat is in flight at a rejoin
  assign go_stale = !stale_r && !i_tvalid && stale_timeout_reached && pipe_empty;
  assign rejoin = stale_r && i_tvalid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      silence_r <= '0;
      stale_r <= 1'b0;
      rejoin_pulse_r <= 1'b0;
    end else begin
      if (i_tvalid) begin
        silence_r <= '0;
      end else if (silence_r != '1) begin
        silence_r <= silence_r + 32'd1;
      end
      if (go_stale) begin
        stale_r <= 1'b1;
      end else if (rejoin) begin
        stale_r <= 1'b0;
      end
      rejoin_pulse_r <= rejoin;
    end
  end

  // horizon
  always_comb begin
    horizon_nxt = horizon_r;
    if (force_release) begin
      horizon_nxt = sorter_head.stamp;
    end
    if (apply_term) begin
      horizon_nxt = s4_r.term;
    end
    if (rejoin) begin
      horizon_nxt = i_frontier;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      horizon_r  <= '1;
      rejoined_r <= 1'b0;
    end else begin
      horizon_r <= horizon_nxt;
      if (rejoin) begin
        rejoined_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rejoin) begin
      rejoin_time_r <= i_frontier;
    end
  end

  assign o_horizon = force_release ? sorter_head.stamp : horizon_r;
  assign o_stale   = stale_r;
  assign o_rejoin  = rejoin_pulse_r;

  // late commit: singles past stage 1 before the request took the old tag
  logic late_commit;

  assign late_commit = i_tm_pending && !pending_r && ((seen_valid_r && time_at_or_before(
      i_tm_commit_time, seen_r
  )) || (s2_valid_r && s2_accepted && time_at_or_before(
      i_tm_commit_time, s2_r.stamp
  )));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_valid_r <= 1'b0;
      pending_r <= 1'b0;
      late_commit_r <= 1'b0;
    end else begin
      pending_r <= i_tm_pending;
      late_commit_r <= late_commit;
      if (go_stale) begin
        seen_valid_r <= 1'b0;
      end else if (s2_move && s2_accepted) begin
        seen_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_move && s2_accepted && (!seen_valid_r || time_before(seen_r, s2_r.stamp))) begin
      seen_r <= s2_r.stamp;
    end
  end

  assign o_late_commit = late_commit_r;

  // counters
  always_comb begin
    events = '0;
    events.invalid = s1_move && s1_invalid;
    events.range = s2_move && s2_range_fail;
    events.filtered = s4_move && !s4_r.idle && s4_r.filtered;
    events.stale_late = s4_move && !s4_r.idle && !s4_r.filtered && s4_late && s4_stale_late;
    events.late = {1'b0, s4_move && !s4_r.idle && !s4_r.filtered && s4_late && !s4_stale_late} +
        {1'b0, s5_drop};
    events.singles = s5_insert;
    events.forced = force_release;
  end

  logic [COUNTS-1:0][31:0] increments;
  logic [INGRESS_LOSS_CAUSES-1:0][31:0] loss_increments;

  always_comb begin
    increments = '0;
    increments[pcp_reg_pkg::SECTOR_COUNT_INVALID] = 32'(events.invalid);
    increments[pcp_reg_pkg::SECTOR_COUNT_RANGE] = 32'(events.range);
    increments[pcp_reg_pkg::SECTOR_COUNT_LATE] = 32'(events.late);
    increments[pcp_reg_pkg::SECTOR_COUNT_STALE_LATE] = 32'(events.stale_late);
    increments[pcp_reg_pkg::SECTOR_COUNT_FILTERED] = 32'(events.filtered);
    increments[pcp_reg_pkg::SECTOR_COUNT_SINGLES] = 32'(events.singles);
    increments[pcp_reg_pkg::SECTOR_COUNT_FORCED] = 32'(events.forced);
    loss_increments = '0;
    loss_increments[LOSS_INVALID_ID] = 32'(events.invalid);
    loss_increments[LOSS_RANGE] = 32'(events.range);
    loss_increments[LOSS_LATE] = 32'(events.late);
    loss_increments[LOSS_STALE_LATE] = 32'(events.stale_late);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      counts_r <= '0;
      loss_delta_r <= '0;
      loss_report_r <= '0;
    end else begin
      for (int c = 0; c < COUNTS; c++) begin
        counts_r[c] <= counts_r[c] + increments[c];
      end
      for (int c = 0; c < INGRESS_LOSS_CAUSES; c++) begin
        if (i_report) begin
          loss_report_r[c] <= loss_delta_r[c];
          loss_delta_r[c]  <= loss_increments[c];
        end else begin
          loss_delta_r[c] <= loss_delta_r[c] + loss_increments[c];
        end
      end
    end
  end

  assign o_counts = counts_r;
  assign o_loss_report = loss_report_r;

`ifndef SYNTHESIS
  a_tready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_tready)
  else $error("pcp_ingress: TREADY high in reset");

  a_no_read_on_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_table_hold |-> !o_table_read)
  else $error("pcp_ingress: table read in a held clock");

  a_offer_at_horizon :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_single_valid |-> o_stale || time_at_or_before(
      o_single.stamp, o_horizon
  ))
  else $error("pcp_ingress: single offered after the horizon");

  a_horizon_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !rejoin |=> time_at_or_before(
      $past(horizon_r), horizon_r
  ))
  else $error("pcp_ingress: horizon moved backward");

  a_empty_at_rejoin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rejoin |-> pipe_empty)
  else $error("pcp_ingress: rejoin with beats in flight");

  // a rejoin may take back a single offered only because the sector was stale
  a_offer_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_single_valid && !i_single_ready && !rejoin
                   |=> o_single_valid && $stable(
      o_single
  ))
  else $error("pcp_ingress: offered single withdrawn");
`endif

endmodule
