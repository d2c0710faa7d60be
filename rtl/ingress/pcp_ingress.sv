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
    input  logic                                                            i_marker_busy,
    input  time_t                                                           i_frontier,
    input  logic                                                            i_report,
    output logic         [       INGRESS_LOSS_CAUSES-1:0][LOSS_COUNT_W-1:0] o_loss_report,
    output logic         [pcp_reg_pkg::SECTOR_COUNTS-1:0][            31:0] o_counts
);

  localparam int unsigned CRYSTAL_BEAT_W = $bits(i_tdata.crystal);
  localparam logic [CRYSTAL_BEAT_W-1:0] CRYSTAL_LIMIT = CRYSTAL_BEAT_W'(N_CRYSTALS);
  localparam sector_t SECTOR_ID = sector_t'(SECTOR);
  localparam int unsigned COUNTS = pcp_reg_pkg::SECTOR_COUNTS;
  localparam int unsigned LIMIT_SPLIT = (TIME_W + $clog2(OFFSET_SPAN)) / 2;
  localparam int unsigned STALE_QUIET = 8;

  // run state
  logic run_r;
  logic accept;

  // stage valids and moves
  logic s1_valid_r, s2_valid_r, s3_valid_r, s4_valid_r, s5_valid_r;
  logic s1_move, s2_move, s3_move, s4_move;
  logic    s5_free;
  logic    s5_free_early;

  // stage registers
  // reserved beat fields are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  beat_t   s1_beat_r;
  /* verilator lint_on UNUSEDSIGNAL */
  time_t   s1_local_r;
  stage2_t s2_r;
  stage3_t s3_r;
  stage4_t s4_r;
  single_t s5_r;

  // calibration words on their way to stage 2
  cal_t    table_r       [2];
  cal_t    s1_cal_r      [2];
  cal_t    s2_cal_r;
  logic    read_r;
  logic    s1_table_r;
  logic    s2_table_r;

  // horizon state
  time_t horizon_r, horizon_nxt;
  logic           rejoined_r;
  time_t          rejoin_time_r;
  logic           rejoin_pulse_r;

  // stale detection
  logic    [32:0] elapsed_r;
  logic    [31:0] stale_timeout;
  logic           stale_r;
  logic           stale_timeout_reached;
  logic           pipe_empty;
  logic           go_stale;
  time_t          horizon_out_r;
  logic     [3:0] still_r;
  logic           horizon_still;
  logic           rejoin;

  // latest accepted raw time, for late commits
  logic           seen_valid_r;
  time_t          seen_r;
  logic           pending_r;
  time_t          commit_limit;
  logic           commit_passed_r;
  logic           late_commit_r;

  // stage 2 values of the first clock in stage 1, and the horizon terms of the
  // tag rule, counted at a fixed clock after acceptance
  logic           s1_first_r;
  stage2_t        s2_first_r;
  logic           tag_s2_valid_r;
  logic           tag_s3_valid_r;
  half_t          tag_stamp_high_r;
  half_t          tag_term_low_r;
  logic           tag_term_borrow_r;
  logic           tag_s4_valid_r;
  time_t          tag_term_r;
  time_t          tag_horizon_r;

  // sorter
  single_t        sorter_head;
  logic           sorter_head_valid;
  logic           sorter_full;
  logic           head_releasable;
  logic           force_release;
  logic           pop;
  logic           s5_insert;
  logic           s5_drop;

  // counters
  ingress_events_t events, events_r;
  logic [             COUNTS-1:0][31:0] counts_r;
  logic [INGRESS_LOSS_CAUSES-1:0][31:0] loss_delta_r;
  logic [INGRESS_LOSS_CAUSES-1:0][31:0] loss_report_r;

  // link acceptance
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  // a stale sector takes no beat while its last marker is still in the merge,
  // because the beat would rejoin it
  assign o_tready = run_r && i_rst_n && !i_table_hold && (!s1_valid_r || s1_move) &&
      !(stale_r && i_marker_busy);
  assign accept = i_tvalid && o_tready;

  assign o_table_read = accept && (i_tdata.kind == BEAT_SINGLE);
  assign o_table_addr = i_tdata.crystal[LOCAL_ID_W-1:0];

  // calibration words
  // The macro output feeds table_r alone, because its read takes most of the
  // clock. A word is in table_r for one clock only, two edges after its read,
  // so it is kept for the beat in stage 1 or 2 that owns it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r     <= 1'b0;
      s1_table_r <= 1'b0;
      s2_table_r <= 1'b0;
    end else begin
      read_r     <= o_table_read;
      s1_table_r <= read_r && !s1_move;
      s2_table_r <= read_r && s1_move;
    end
  end

  always_ff @(posedge i_clk) begin
    table_r <= i_table_data;
  end

  // stage 1: kind, crystal, tag and the low halves of the range check
  logic         s1_idle;
  logic         s1_single_ok;
  logic         s1_invalid;
  logic         s1_tag;
  // the coincidence settings of the bank are not used here
  /* verilator lint_off UNUSEDSIGNAL */
  tm_settings_t s1_settings;
  /* verilator lint_on UNUSEDSIGNAL */
  range_limit_t limits       [2];
  cal_t         s1_cal       [2];
  stage2_t      s2_nxt;

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      limits[bank].high = half_t'(i_tm_settings[bank].ts_range[31:HALF_W-RANGE_SHIFT]);
      limits[bank].high_next = limits[bank].high + half_t'(1);
      limits[bank].low = {i_tm_settings[bank].ts_range[HALF_W-RANGE_SHIFT-1:0], RANGE_SHIFT'(0)};
    end
  end

  always_comb begin
    s1_idle      = (s1_beat_r.kind == BEAT_IDLE);
    s1_single_ok = (s1_beat_r.kind == BEAT_SINGLE) && (s1_beat_r.crystal < CRYSTAL_LIMIT);
    s1_invalid   = !s1_idle && !s1_single_ok;

    // the raw time decides the tag until the horizon has passed the commit
    s1_tag       = i_tm_cur_tag;
    if (i_tm_pending && (commit_passed_r || earlier_or_equal(
            i_tm_commit_time, s1_beat_r.stamp
        ))) begin
      s1_tag = !i_tm_cur_tag;
    end
    s1_settings = i_tm_settings[s1_tag];

    s2_nxt.idle = s1_idle;
    s2_nxt.crystal = s1_beat_r.crystal[LOCAL_ID_W-1:0];
    s2_nxt.energy = s1_beat_r.energy;
    s2_nxt.stamp = s1_beat_r.stamp;
    s2_nxt.tag = s1_tag;
    {s2_nxt.ahead.borrow, s2_nxt.ahead.low} = {1'b0, s1_beat_r.stamp[HALF_W-1:0]} -
        {1'b0, s1_local_r[HALF_W-1:0]};
    s2_nxt.ahead.high = s1_beat_r.stamp[TIME_W-1:HALF_W] - s1_local_r[TIME_W-1:HALF_W];
    {s2_nxt.behind.borrow, s2_nxt.behind.low} = {1'b0, s1_local_r[HALF_W-1:0]} -
        {1'b0, s1_beat_r.stamp[HALF_W-1:0]};
    s2_nxt.behind.high = s1_local_r[TIME_W-1:HALF_W] - s1_beat_r.stamp[TIME_W-1:HALF_W];
    s2_nxt.limit = limits[s1_tag];
    s2_nxt.cal_enable = s1_settings.cal_enable;
    s2_nxt.bank_select = s1_settings.bank_select;
    s2_nxt.energy_low = s1_settings.energy_low;
    s2_nxt.energy_high = s1_settings.energy_high;

    for (int bank = 0; bank < 2; bank++) begin
      s1_cal[bank] = s1_table_r ? table_r[bank] : s1_cal_r[bank];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_first_r <= 1'b0;
    end else begin
      s1_first_r <= accept;
    end
  end

  // The tag and its settings are taken in the first clock in stage 1 and kept
  // while the stage waits, so that a stall cannot change them.
  always_ff @(posedge i_clk) begin
    if (s1_first_r) begin
      s2_first_r <= s2_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_table_r) begin
      s1_cal_r <= table_r;
    end
    if (s1_move) begin
      s2_cal_r <= s1_first_r ? s1_cal[s1_settings.bank_select] : s1_cal[s2_first_r.bank_select];
    end else if (s2_table_r) begin
      s2_cal_r <= table_r[s2_r.bank_select];
    end
  end

  // stage 2: range check, gain multiply, low halves of the offset and term
  cal_t                           s2_cal;
  logic                           s2_range_fail;
  logic                           s2_accepted;
  logic signed [    OFFSET_W-1:0] s2_offset;
  half_t                          s2_offset_wide;
  half_t                          s2_margin;
  logic [ENERGY_W+GAIN_SPLIT-1:0] s2_scaled_low;
  stage3_t                        s3_nxt;

  always_comb begin
    s2_cal = s2_table_r ? table_r[s2_r.bank_select] : s2_cal_r;
    s2_range_fail = !s2_r.idle && above_limit(s2_r.ahead, s2_r.limit) &&
        above_limit(s2_r.behind, s2_r.limit);
    s2_accepted = !s2_r.idle && !s2_range_fail;

    s2_offset = s2_r.cal_enable ? s2_cal.offset : '0;
    s2_offset_wide = half_t'(s2_offset);
    s2_margin = s2_r.idle ? WATERMARK_MARGIN[HALF_W-1:0] : DISORDER_MARGIN[HALF_W-1:0];
    s2_scaled_low = s2_r.energy * s2_cal.gain[GAIN_SPLIT-1:0];

    s3_nxt.idle = s2_r.idle;
    s3_nxt.crystal = s2_r.crystal;
    s3_nxt.energy = s2_r.energy;
    s3_nxt.scaled_high = s2_r.energy * s2_cal.gain[GAIN_W-1:GAIN_SPLIT];
    s3_nxt.scaled_low = PARTIAL_LOW_W'(s2_scaled_low >> GAIN_SPLIT);
    s3_nxt.cal_enable = s2_r.cal_enable;
    s3_nxt.stamp_high = s2_r.stamp[TIME_W-1:HALF_W];
    {s3_nxt.corrected_carry, s3_nxt.corrected_low} = {1'b0, s2_r.stamp[HALF_W-1:0]} +
        {1'b0, s2_offset_wide};
    s3_nxt.offset_negative = s2_offset[OFFSET_W-1];
    {s3_nxt.term_borrow, s3_nxt.term_low} = {1'b0, s2_r.stamp[HALF_W-1:0]} - {1'b0, s2_margin};
    s3_nxt.tag = s2_r.tag;
    s3_nxt.energy_low = s2_r.energy_low;
    s3_nxt.energy_high = s2_r.energy_high;
  end

  // stage 3: energy clamp and window, high halves of the corrected time and term
  logic [PARTIAL_W-1:0] s3_scaled;
  energy_t              s3_energy;
  half_t                s3_corrected_high;
  half_t                s3_term_high;
  stage4_t              s4_nxt;

  // product bits from GAIN_SPLIT up
  always_comb begin
    s3_scaled = s3_r.scaled_high + PARTIAL_W'(s3_r.scaled_low);
    s3_energy = s3_r.energy;
    if (s3_r.cal_enable && s3_scaled[PRODUCT_W-1-GAIN_SPLIT]) begin
      s3_energy = ENERGY_MAX;
    end else if (s3_r.cal_enable) begin
      s3_energy = s3_scaled[GAIN_FRAC_W-GAIN_SPLIT+:ENERGY_W];
    end

    // the offset is sign-extended into the high half
    s3_corrected_high = s3_r.stamp_high + {HALF_W{s3_r.offset_negative}} +
        half_t'(s3_r.corrected_carry);
    s3_term_high = s3_r.stamp_high - half_t'(s3_r.term_borrow);

    s4_nxt.idle = s3_r.idle;
    s4_nxt.filtered = !s3_r.idle &&
        ((s3_energy < s3_r.energy_low) || (s3_energy > s3_r.energy_high));
    s4_nxt.crystal = s3_r.crystal;
    s4_nxt.energy = s3_energy;
    s4_nxt.corrected = {s3_corrected_high, s3_r.corrected_low};
    s4_nxt.tag = s3_r.tag;
    s4_nxt.term = {s3_term_high, s3_r.term_low};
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
    s4_late = earlier_or_equal(s4_r.corrected, horizon_r) ||
        (force_release && earlier_or_equal(s4_r.corrected, sorter_head.stamp));
    s4_stale_late = rejoined_r && earlier_or_equal(s4_r.corrected, rejoin_time_r);
    s4_keep = !s4_r.idle && !s4_r.filtered && !s4_late;

    s5_nxt.stamp = s4_r.corrected;
    s5_nxt.energy = s4_r.energy;
    s5_nxt.crystal = {SECTOR_ID, s4_r.crystal};
    s5_nxt.tag = s4_r.tag;

    term_after_horizon = earlier(horizon_r, s4_r.term);
    term_after_head = earlier(sorter_head.stamp, s4_r.term);
    apply_term = s4_move && (force_release ? term_after_head : term_after_horizon);
  end

  // stage 5: sorter insert, or a drop when a forced release passes the waiting single
  assign head_releasable = sorter_head_valid && (stale_r || earlier_or_equal(
      sorter_head.stamp, horizon_r
  ));
  assign force_release = s5_valid_r && sorter_full && !head_releasable;

  assign o_single = sorter_head;
  assign o_single_valid = head_releasable || force_release;
  assign pop = o_single_valid && i_single_ready;

  assign s5_drop = force_release && earlier_or_equal(s5_r.stamp, sorter_head.stamp);
  assign s5_insert = s5_valid_r && !s5_drop && (!sorter_full || pop);
  assign s5_free = !s5_valid_r || s5_insert || s5_drop;

  // A full sorter offers its head whenever stage 5 holds a single, so the
  // merge's ready alone frees the stage. The moves behind it, TREADY and the
  // table read use this and leave out the time compares of a drop, which
  // then frees stage 5 a clock later.
  assign s5_free_early = !s5_valid_r || !sorter_full || i_single_ready;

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
  assign s4_move = s4_valid_r && s5_free_early;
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
    end else begin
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
    if (s1_move) begin
      s2_r <= s1_first_r ? s2_nxt : s2_first_r;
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
  // elapsed_r is the count of silent clocks plus one, saturating at 2^32, and a
  // timeout of zero waits for saturation
  assign pipe_empty = !s1_valid_r && !s2_valid_r && !s3_valid_r && !s4_valid_r && !s5_valid_r;
  assign stale_timeout = i_tm_settings[i_tm_cur_tag].stale_timeout;
  assign stale_timeout_reached = elapsed_r >= {(stale_timeout == '0), stale_timeout};

  // stale waits for an empty pipeline, so no beat is in flight at a rejoin,
  // and for a horizon held for STALE_QUIET clocks, so that it has reached the
  // merge's rejoin bound before the merge stops waiting on the sector
  assign horizon_still = 32'(still_r) == STALE_QUIET && o_horizon == horizon_out_r;
  assign go_stale = !stale_r && !i_tvalid && stale_timeout_reached && pipe_empty && horizon_still &&
      !i_marker_busy;

  always_ff @(posedge i_clk) begin
    horizon_out_r <= o_horizon;
    if (!i_rst_n || o_horizon != horizon_out_r) begin
      still_r <= '0;
    end else if (32'(still_r) < STALE_QUIET) begin
      still_r <= still_r + 4'd1;
    end
  end
  assign rejoin = stale_r && i_tvalid && !i_marker_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      elapsed_r <= 33'd1;
      stale_r <= 1'b0;
      rejoin_pulse_r <= 1'b0;
    end else begin
      if (i_tvalid) begin
        elapsed_r <= 33'd1;
      end else if (!elapsed_r[32]) begin
        elapsed_r <= elapsed_r + 33'd1;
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

  // horizon of the tag rule
  // The watermark and disorder terms are formed again beside the pipeline and
  // reach the tag of a beat accepted five clocks later, whether or not the
  // pipeline stalls. Forced releases are left out because their clock depends
  // on the merge.
  logic  tag_range_fail;
  half_t tag_margin;
  half_t tag_term_low;
  logic  tag_term_borrow;
  time_t tag_term;

  always_comb begin
    tag_range_fail = !s2_first_r.idle && above_limit(s2_first_r.ahead, s2_first_r.limit) &&
        above_limit(s2_first_r.behind, s2_first_r.limit);
    tag_margin = s2_first_r.idle ? WATERMARK_MARGIN[HALF_W-1:0] : DISORDER_MARGIN[HALF_W-1:0];
    {tag_term_borrow, tag_term_low} = {1'b0, s2_first_r.stamp[HALF_W-1:0]} - {1'b0, tag_margin};
    tag_term = {tag_stamp_high_r - half_t'(tag_term_borrow_r), tag_term_low_r};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_s2_valid_r <= 1'b0;
      tag_s3_valid_r <= 1'b0;
      tag_s4_valid_r <= 1'b0;
    end else begin
      tag_s2_valid_r <= s1_valid_r && s1_first_r && !s1_invalid;
      tag_s3_valid_r <= tag_s2_valid_r && !tag_range_fail;
      tag_s4_valid_r <= tag_s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    tag_stamp_high_r  <= s2_first_r.stamp[TIME_W-1:HALF_W];
    tag_term_low_r    <= tag_term_low;
    tag_term_borrow_r <= tag_term_borrow;
    tag_term_r        <= tag_term;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_horizon_r <= '1;
    end else if (rejoin) begin
      tag_horizon_r <= i_frontier;
    end else if (tag_s4_valid_r && earlier(tag_horizon_r, tag_term_r)) begin
      tag_horizon_r <= tag_term_r;
    end
  end

  // The commit limit T + OFFSET_SPAN is registered as two halves, the upper one
  // both as is and plus one, and the low carry picks one where it is read. The
  // whole 48-bit sum from the commit time port missed the clock alone.
  logic [LIMIT_SPLIT-1:0] commit_low_r;
  logic commit_carry_r;
  logic [TIME_W-LIMIT_SPLIT-1:0] commit_high_r;
  logic [TIME_W-LIMIT_SPLIT-1:0] commit_high_up_r;

  assign commit_limit = {commit_carry_r ? commit_high_up_r : commit_high_r, commit_low_r};

  // late commit: singles past stage 1 before the request took the old tag
  logic late_commit;

  assign late_commit = i_tm_pending && !pending_r && ((seen_valid_r && earlier_or_equal(
      i_tm_commit_time, seen_r
  )) || (s2_valid_r && s2_accepted && earlier_or_equal(
      i_tm_commit_time, s2_r.stamp
  )));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_valid_r <= 1'b0;
      pending_r <= 1'b0;
      late_commit_r <= 1'b0;
      commit_low_r <= '0;
      commit_carry_r <= 1'b0;
      commit_high_r <= '0;
      commit_high_up_r <= '0;
      commit_passed_r <= 1'b0;
    end else begin
      pending_r <= i_tm_pending;
      {commit_carry_r, commit_low_r} <= (LIMIT_SPLIT + 1)'(i_tm_commit_time[LIMIT_SPLIT-1:0]) +
          (LIMIT_SPLIT + 1)'(OFFSET_SPAN);
      commit_high_r <= i_tm_commit_time[TIME_W-1:LIMIT_SPLIT];
      commit_high_up_r <= i_tm_commit_time[TIME_W-1:LIMIT_SPLIT] + 1'b1;

      // no old-tag single can enter the sorter once the horizon is past T + 2048
      // A rejoin counts at once, for the beat that rejoins.
      if (!i_tm_pending || !pending_r) begin
        commit_passed_r <= 1'b0;
      end else if (rejoin ? earlier(
              commit_limit, i_frontier
          ) : earlier(
              commit_limit, tag_horizon_r
          )) begin
        commit_passed_r <= 1'b1;
      end
      late_commit_r <= late_commit;
      if (go_stale) begin
        seen_valid_r <= 1'b0;
      end else if (s2_move && s2_accepted) begin
        seen_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_move && s2_accepted && (!seen_valid_r || earlier(seen_r, s2_r.stamp))) begin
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

  // the events are registered before they are counted, so every counter and
  // loss delta takes an increment one clock after its event
  logic [COUNTS-1:0][31:0] increments;
  logic [INGRESS_LOSS_CAUSES-1:0][31:0] loss_increments;

  always_comb begin
    increments = '0;
    increments[pcp_reg_pkg::SECTOR_COUNT_INVALID] = 32'(events_r.invalid);
    increments[pcp_reg_pkg::SECTOR_COUNT_RANGE] = 32'(events_r.range);
    increments[pcp_reg_pkg::SECTOR_COUNT_LATE] = 32'(events_r.late);
    increments[pcp_reg_pkg::SECTOR_COUNT_STALE_LATE] = 32'(events_r.stale_late);
    increments[pcp_reg_pkg::SECTOR_COUNT_FILTERED] = 32'(events_r.filtered);
    increments[pcp_reg_pkg::SECTOR_COUNT_SINGLES] = 32'(events_r.singles);
    increments[pcp_reg_pkg::SECTOR_COUNT_FORCED] = 32'(events_r.forced);
    loss_increments = '0;
    loss_increments[LOSS_INVALID_ID] = 32'(events_r.invalid);
    loss_increments[LOSS_RANGE] = 32'(events_r.range);
    loss_increments[LOSS_LATE] = 32'(events_r.late);
    loss_increments[LOSS_STALE_LATE] = 32'(events_r.stale_late);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      events_r <= '0;
      counts_r <= '0;
      loss_delta_r <= '0;
      loss_report_r <= '0;
    end else begin
      events_r <= events;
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && !rejoin |=> time_at_or_before(
      $past(horizon_r), horizon_r
  ))
  else $error("pcp_ingress: horizon moved backward");

  a_tag_horizon_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && !rejoin |=> time_at_or_before(
      $past(tag_horizon_r), tag_horizon_r
  ))
  else $error("pcp_ingress: tag horizon moved backward");

  // clocks since reset, so that the horizon is never compared across a reset
  logic [3:0] run_clocks_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_clocks_r <= '0;
    end else if (32'(run_clocks_r) < STALE_QUIET) begin
      run_clocks_r <= run_clocks_r + 4'd1;
    end
  end

  a_stale_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   go_stale && 32'(run_clocks_r) == STALE_QUIET |-> o_horizon == $past(
      o_horizon, STALE_QUIET
  ))
  else $error("pcp_ingress: stale declared while the horizon moves");

  a_empty_at_rejoin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rejoin |-> pipe_empty)
  else $error("pcp_ingress: rejoin with beats in flight");

  // a rejoin may take back a single offered only because the sector was stale
  a_offer_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n && o_single_valid && !i_single_ready && !rejoin
                   |=> o_single_valid && $stable(
      o_single
  ))
  else $error("pcp_ingress: offered single withdrawn");

  time_t commit_expected_r;
  logic  commit_expected_valid_r;

  always_ff @(posedge i_clk) begin
    commit_expected_r       <= i_tm_commit_time + time_t'(OFFSET_SPAN);
    commit_expected_valid_r <= i_rst_n;
  end

  a_commit_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   commit_expected_valid_r |-> commit_limit == commit_expected_r)
  else $error("pcp_ingress: commit limit differs from the commit time plus OFFSET_SPAN");

  logic [PRODUCT_W-1:0] product_expected_r;
  logic                 product_expected_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      product_expected_valid_r <= 1'b0;
    end else if (s2_move) begin
      product_expected_r       <= s2_r.energy * s2_cal.gain;
      product_expected_valid_r <= 1'b1;
    end
  end

  // idle beats read no calibration word, so their product is unknown
  a_partial_products :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   product_expected_valid_r && !s3_r.idle && s3_r.cal_enable |->
                   s3_scaled == PARTIAL_W'(product_expected_r >> GAIN_SPLIT))
  else $error("pcp_ingress: partial products differ from the gain product");
`endif

endmodule
