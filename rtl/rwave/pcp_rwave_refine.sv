module pcp_rwave_refine
  import pcp_pkg::*;
  import pcp_rwave_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_restart,
    input  logic                     i_record,
    input  logic                     i_band,
    input  full_t                    i_full,
    input  logic                     i_start,
    input  logic                     i_negate,
    input  time_t                    i_stamp,
    input  logic  [ECG_PERIOD_W-1:0] i_period,
    output logic                     o_done,
    output time_t                    o_time,
    output logic                     o_busy
);

  localparam int ADDR_W = $clog2(HISTORY_DEPTH);
  localparam int INDEX_W = $clog2(WINDOW_LEN);
  // a window entry times 2 SLOPE_SPAN plus up to WINDOW_LEN - 1 baseline rises, of which
  // the low LEVEL_SHIFT bits are dropped to keep the divider short
  localparam int RISE_W = HUM_PAIR_W + 1;
  localparam int LEVEL_W = HUM_PAIR_W + $clog2(2 * SLOPE_SPAN) + $clog2(WINDOW_LEN) + 1;
  localparam int POINT_W = LEVEL_W - LEVEL_SHIFT;
  localparam int LEVEL_LOW_W = LEVEL_W / 2;
  // The vertex offset diff / (2 curve) in units of 2^-DELTA_FRAC is divided as
  // (diff << (DELTA_FRAC - 1)) / curve, the same quotient on a narrower divider.
  localparam int NUM_W = POINT_W + DELTA_FRAC;
  localparam int DEN_W = POINT_W + 1;
  localparam int QUOTIENT_W = DELTA_FRAC - 1;
  localparam int POINT_LOW_W = POINT_W / 2;
  localparam int CHUNK_W = 8;
  localparam int CHUNKS = ECG_PERIOD_W / CHUNK_W;
  localparam int CHUNK_COUNT_W = $clog2(CHUNKS + 1);
  localparam int CHUNK_PROD_W = LAG_W + CHUNK_W;
  localparam int UPPER_W = CHUNK_PROD_W + 1 - CHUNK_W;
  localparam int SPAN_SHIFT = DELTA_FRAC + ECG_PERIOD_FRAC_W;
  localparam int TIME_HALF_W = TIME_W / 2;
  localparam int ROUNDED_W = UPPER_W + ECG_PERIOD_W - SPAN_SHIFT;
  localparam logic [NUM_W-1:0] DELTA_LIMIT = NUM_W'(1) << (DELTA_FRAC - 1);
  localparam logic [ADDR_W-1:0] READ_BACK = ADDR_W'(WINDOW_READ_LAG);
  // the far reads follow the write address's step
  localparam logic [ADDR_W-1:0] NEW_BACK = ADDR_W'(SLOPE_NEW_LAG + 1);
  localparam logic [ADDR_W-1:0] OLD_BACK = ADDR_W'(SLOPE_OLD_LAG + 1);
  localparam int FILL_W = $clog2(SLOPE_OLD_LAG + 2);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_SEARCH,
    ST_POINTS,
    ST_SIDES,
    ST_SIDES_HIGH,
    ST_CURVE,
    ST_CURVE_HIGH,
    ST_DIVIDE,
    ST_START,
    ST_WAIT,
    ST_LAG,
    ST_SPAN,
    ST_TIME_LOW,
    ST_TIME_HIGH
  } state_t;

  // history ring and window
  logic [ADDR_W-1:0] write_addr_r;
  logic write_r, read_r, read_data_r;
  full_t full_r;
  logic [HISTORY_W-1:0] ram_rdata;
  logic ram_en, ram_we;
  logic [ADDR_W-1:0] ram_addr;
  logic [FILL_W-1:0] fill_r;
  full_t window_r[WINDOW_LEN];
  full_t held_r[WINDOW_LEN];
  logic band_write_r, band_read_r, band_data_r;
  full_t read_value;
  logic new_data_r, old_data_r;
  full_t far_new_r, far_old_r;
  logic rise_valid_r;
  logic signed [RISE_W-1:0] rise_r;
  logic signed [LEVEL_W-1:0] trend_r[WINDOW_LEN];
  logic [LEVEL_LOW_W+INDEX_W-1:0] trend_low_r[WINDOW_LEN];
  logic signed [LEVEL_W-LEVEL_LOW_W-1:0] trend_high_r[WINDOW_LEN];
  logic trend_step_r, trend_join_r, sum_low_r, sum_high_r;
  logic [WINDOW_LEN-1:0] carry_r;
  logic [LEVEL_LOW_W:0] low_sum[WINDOW_LEN];

  // refinement
  state_t state_r;
  logic signed [LEVEL_W-1:0] point_r[WINDOW_LEN];
  logic [INDEX_W-1:0] index_r, best_r;
  logic signed [POINT_W-1:0] best_value_r;
  logic signed [POINT_W-1:0] point_at, point_newer, point_older;
  logic signed [POINT_W-1:0] newer_r, older_r;
  logic signed [POINT_W:0] sides_r;
  logic signed [POINT_W+1:0] diff_r;
  logic signed [POINT_W+2:0] curve_r;
  logic negative_r;
  logic [POINT_W+1:0] magnitude_r;
  logic diff_carry_r, sides_carry_r, curve_carry_r, magnitude_carry_r;
  logic high_above_r, high_equal_r, low_at_least_r;
  logic saturated;
  logic saturated_r;
  time_t stamp_r;
  logic [ECG_PERIOD_W-1:0] period_r;
  logic [LAG_W-1:0] lag_r;
  logic done_r;
  time_t time_r;

  // lag times period, one 8-bit chunk of the period per clock
  logic [CHUNK_COUNT_W-1:0] chunk_r;
  logic chunk_valid_r;
  logic [CHUNK_PROD_W-1:0] chunk_prod_r;
  logic [UPPER_W-1:0] upper_r;
  logic [ECG_PERIOD_W-1:0] span_low_r;
  logic [UPPER_W+CHUNK_W-1:0] chunk_sum;
  logic [ROUNDED_W-1:0] rounded;
  logic round_up;
  logic [TIME_HALF_W:0] time_low;
  logic time_borrow_r;
  logic div_start;
  logic div_busy, div_done, div_zero;
  logic [NUM_W-1:0] div_quotient;
  logic [DEN_W-1:0] div_remainder;
  logic [DELTA_FRAC:0] delta;
  logic unused_bits;

  assign ram_en = i_rst_n && (write_r || read_r || band_data_r || new_data_r);
  assign ram_we = write_r;
  always_comb begin
    if (write_r) ram_addr = write_addr_r;
    else if (band_data_r) ram_addr = write_addr_r - NEW_BACK;
    else if (new_data_r) ram_addr = write_addr_r - OLD_BACK;
    else ram_addr = write_addr_r - READ_BACK;
  end

  pcp_ram_1p #(
      .DEPTH(HISTORY_DEPTH),
      .WIDTH(HISTORY_W)
  ) u_history (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(HISTORY_W'(unsigned'(full_r))),
      .i_wmask({HISTORY_W{1'b1}}),
      .o_rdata(ram_rdata)
  );

  // written record, then the one WINDOW_READ_LAG older
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      write_addr_r <= '0;
      write_r      <= 1'b0;
      read_r       <= 1'b0;
      read_data_r  <= 1'b0;
      full_r       <= '0;
      fill_r       <= '0;
      band_write_r <= 1'b0;
      band_read_r  <= 1'b0;
      band_data_r  <= 1'b0;
      new_data_r   <= 1'b0;
      old_data_r   <= 1'b0;
      far_new_r    <= '0;
      far_old_r    <= '0;
      rise_valid_r <= 1'b0;
      trend_step_r <= 1'b0;
      trend_join_r <= 1'b0;
      sum_low_r    <= 1'b0;
      sum_high_r   <= 1'b0;
      rise_r       <= '0;
      for (int i = 0; i < WINDOW_LEN; i++) trend_r[i] <= '0;
      for (int i = 0; i < WINDOW_LEN; i++) trend_low_r[i] <= '0;
      for (int i = 0; i < WINDOW_LEN; i++) trend_high_r[i] <= '0;
      for (int i = 0; i < WINDOW_LEN; i++) window_r[i] <= '0;
      for (int i = 0; i < WINDOW_LEN; i++) held_r[i] <= '0;
    end else begin
      write_r      <= i_record;
      read_r       <= write_r;
      read_data_r  <= read_r;
      band_write_r <= i_record && i_band;
      band_read_r  <= band_write_r;
      band_data_r  <= band_read_r;
      new_data_r   <= band_data_r;
      old_data_r   <= new_data_r;
      rise_valid_r <= old_data_r;
      trend_step_r <= rise_valid_r;
      trend_join_r <= trend_step_r;
      sum_low_r    <= trend_join_r;
      sum_high_r   <= sum_low_r;
      if (i_record) full_r <= i_full;
      if (read_r) write_addr_r <= write_addr_r + 1'b1;
      if (read_data_r) begin
        window_r[0] <= read_value;
        for (int i = 1; i < WINDOW_LEN; i++) window_r[i] <= window_r[i-1];
        if (fill_r != '1) fill_r <= fill_r + 1'b1;
      end

      // the window as it stood at the last band record, which a declaration refers
      // to; later records may shift the window before the declaration comes
      if (band_data_r) begin
        held_r[0] <= read_value;
        for (int i = 1; i < WINDOW_LEN; i++) held_r[i] <= window_r[i-1];
      end

      // baseline points of the same band record, and their rise
      if (new_data_r) begin
        far_new_r <= (fill_r > FILL_W'(SLOPE_NEW_LAG)) ? full_t'(ram_rdata[HUM_PAIR_W-1:0]) : '0;
      end
      if (old_data_r) begin
        far_old_r <= (fill_r > FILL_W'(SLOPE_OLD_LAG)) ? full_t'(ram_rdata[HUM_PAIR_W-1:0]) : '0;
      end
      if (rise_valid_r) rise_r <= RISE_W'(far_new_r) - RISE_W'(far_old_r);

      // Entry i lies i samples before entry 0, so it takes i times the rise. The
      // product is formed on the two halves of the rise and joined a clock later,
      // because the whole 49-bit product missed the clock inside pcp_top.
      for (int i = 0; i < WINDOW_LEN; i++) begin
        trend_low_r[i] <= (LEVEL_LOW_W + INDEX_W)'(i) *
            (LEVEL_LOW_W + INDEX_W)'(rise_r[LEVEL_LOW_W-1:0]);
        trend_high_r[i] <= (LEVEL_W - LEVEL_LOW_W)'(i) *
            (LEVEL_W - LEVEL_LOW_W)'(rise_r >>> LEVEL_LOW_W);
        trend_r[i] <= {
          trend_high_r[i] + (LEVEL_W - LEVEL_LOW_W)'(trend_low_r[i][LEVEL_LOW_W+:INDEX_W]),
          trend_low_r[i][LEVEL_LOW_W-1:0]
        };
      end
    end
  end

  // entries older than the restart read as zero
  assign read_value = (fill_r >= FILL_W'(WINDOW_READ_LAG)) ? full_t'(ram_rdata[HUM_PAIR_W-1:0]) :
      '0;

  always_comb begin
    for (int i = 0; i < WINDOW_LEN; i++) begin
      low_sum[i] = {1'b0, point_r[i][LEVEL_LOW_W-1:0]} + {1'b0, trend_r[i][LEVEL_LOW_W-1:0]};
    end
  end

  // searched entry and the neighbours of the largest, without the low LEVEL_SHIFT bits;
  // the loop keeps every read inside the window
  always_comb begin
    point_at    = '0;
    point_newer = '0;
    point_older = '0;
    for (int i = 0; i < WINDOW_LEN; i++) begin
      if (index_r == INDEX_W'(i)) point_at = POINT_W'(point_r[i] >>> LEVEL_SHIFT);
      if (best_r == INDEX_W'(i + 1)) point_newer = POINT_W'(point_r[i] >>> LEVEL_SHIFT);
      if (best_r == INDEX_W'(i - 1)) point_older = POINT_W'(point_r[i] >>> LEVEL_SHIFT);
    end
  end

  // The offset reaches half a sample exactly when |diff| >= curve, and is then
  // limited to it without a divide. Below that the quotient has 9 bits, so the
  // divider starts with |diff| as its partial remainder and takes 9 steps of
  // two clocks each.
  assign saturated = high_above_r || (high_equal_r && low_at_least_r);
  assign div_start = (state_r == ST_START) && (curve_r > 0) && !saturated;

  pcp_divider #(
      .NUM_W     (NUM_W),
      .DEN_W     (DEN_W),
      .QUOTIENT_W(QUOTIENT_W),
      .SPLIT_STEP(1'b1)
  ) u_divider (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (div_start),
      .i_num      (NUM_W'(magnitude_r) << QUOTIENT_W),
      .i_den      (DEN_W'(curve_r)),
      .o_busy     (div_busy),
      .o_done     (div_done),
      .o_quotient (div_quotient),
      .o_remainder(div_remainder),
      .o_div_zero (div_zero)
  );

  assign delta = saturated_r ? (DELTA_FRAC + 1)'(DELTA_LIMIT) : (DELTA_FRAC + 1)'(div_quotient);
  assign unused_bits = ^{ram_rdata[HISTORY_W-1:HUM_PAIR_W], div_busy, div_zero, div_remainder,
                        div_quotient[NUM_W-1:DELTA_FRAC+1], span_low_r[SPAN_SHIFT-2:0]};

  // each chunk product adds to the upper bits, and the lowest 8 shift out
  assign chunk_sum = (UPPER_W + CHUNK_W)'(upper_r) + (UPPER_W + CHUNK_W)'(chunk_prod_r);

  // t = stamp - round(span / 2^SPAN_SHIFT), the subtraction in halves
  assign rounded = {upper_r, span_low_r[ECG_PERIOD_W-1:SPAN_SHIFT]};
  assign round_up = span_low_r[SPAN_SHIFT-1];
  assign time_low = {1'b0, stamp_r[TIME_HALF_W-1:0]} - {1'b0, rounded[TIME_HALF_W-1:0]} -
      (TIME_HALF_W + 1)'(round_up);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      state_r           <= ST_IDLE;
      index_r           <= '0;
      best_r            <= '0;
      best_value_r      <= '0;
      diff_r            <= '0;
      curve_r           <= '0;
      negative_r        <= 1'b0;
      magnitude_r       <= '0;
      diff_carry_r      <= 1'b0;
      sides_carry_r     <= 1'b0;
      curve_carry_r     <= 1'b0;
      magnitude_carry_r <= 1'b0;
      high_above_r      <= 1'b0;
      high_equal_r      <= 1'b0;
      low_at_least_r    <= 1'b0;
      saturated_r       <= 1'b0;
      stamp_r           <= '0;
      period_r          <= '0;
      lag_r             <= '0;
      newer_r           <= '0;
      older_r           <= '0;
      sides_r           <= '0;
      chunk_r           <= '0;
      upper_r           <= '0;
      span_low_r        <= '0;
      time_borrow_r     <= 1'b0;
      done_r            <= 1'b0;
      time_r            <= '0;
      carry_r           <= '0;
      for (int i = 0; i < WINDOW_LEN; i++) point_r[i] <= '0;
    end else begin
      done_r <= 1'b0;

      // levels of the held window, formed while the unit is idle after each band record:
      // the entries scaled, then the rise added in halves
      for (int i = 0; i < WINDOW_LEN; i++) begin
        if (new_data_r) point_r[i] <= LEVEL_W'(held_r[i]) * LEVEL_W'(2 * SLOPE_SPAN);
        if (sum_low_r) begin
          point_r[i][LEVEL_LOW_W-1:0] <= low_sum[i][LEVEL_LOW_W-1:0];
          carry_r[i] <= low_sum[i][LEVEL_LOW_W];
        end
        if (sum_high_r) begin
          point_r[i][LEVEL_W-1:LEVEL_LOW_W] <= point_r[i][LEVEL_W-1:LEVEL_LOW_W] +
              trend_r[i][LEVEL_W-1:LEVEL_LOW_W] + (LEVEL_W - LEVEL_LOW_W)'(carry_r[i]);
        end
      end

      case (state_r)
        ST_IDLE: begin
          if (i_start) begin
            for (int i = 0; i < WINDOW_LEN; i++) if (i_negate) point_r[i] <= -point_r[i];
            stamp_r  <= i_stamp;
            period_r <= i_period;
            index_r  <= INDEX_W'(1);
            best_r   <= INDEX_W'(1);
            state_r  <= ST_SEARCH;
          end
        end
        ST_SEARCH: begin
          // first largest of entries 1 to WINDOW_LEN-2, so both neighbours exist
          if (index_r == INDEX_W'(1) || point_at > best_value_r) begin
            best_r       <= index_r;
            best_value_r <= point_at;
          end
          index_r <= index_r + 1'b1;
          if (index_r == INDEX_W'(WINDOW_LEN - 2)) state_r <= ST_POINTS;
        end
        ST_POINTS: begin
          newer_r <= point_newer;
          older_r <= point_older;
          state_r <= ST_SIDES;
        end
        // newer - older and newer + older, then 2 peak - sides and |newer - older|,
        // each in halves with the high half a clock after the low one
        ST_SIDES: begin
          {diff_carry_r, diff_r[POINT_LOW_W-1:0]} <= {1'b0, newer_r[POINT_LOW_W-1:0]} +
              {1'b0, ~older_r[POINT_LOW_W-1:0]} + (POINT_LOW_W + 1)'(1);
          {sides_carry_r, sides_r[POINT_LOW_W-1:0]} <= {1'b0, newer_r[POINT_LOW_W-1:0]} +
              {1'b0, older_r[POINT_LOW_W-1:0]};
          state_r <= ST_SIDES_HIGH;
        end
        ST_SIDES_HIGH: begin
          diff_r[POINT_W+1:POINT_LOW_W] <= (POINT_W + 2 - POINT_LOW_W)'(newer_r >>> POINT_LOW_W) +
              ~(POINT_W + 2 - POINT_LOW_W)'(older_r >>> POINT_LOW_W) +
              (POINT_W + 2 - POINT_LOW_W)'(diff_carry_r);
          sides_r[POINT_W:POINT_LOW_W] <= (POINT_W + 1 - POINT_LOW_W)'(newer_r >>> POINT_LOW_W) +
              (POINT_W + 1 - POINT_LOW_W)'(older_r >>> POINT_LOW_W) +
              (POINT_W + 1 - POINT_LOW_W)'(sides_carry_r);
          state_r <= ST_CURVE;
        end
        ST_CURVE: begin
          {curve_carry_r, curve_r[POINT_LOW_W-1:0]} <=
              {1'b0, best_value_r[POINT_LOW_W-2:0], 1'b0} + {1'b0, ~sides_r[POINT_LOW_W-1:0]} +
              (POINT_LOW_W + 1)'(1);
          {magnitude_carry_r, magnitude_r[POINT_LOW_W-1:0]} <= diff_r[POINT_W+1] ?
              {1'b0, ~diff_r[POINT_LOW_W-1:0]} + (POINT_LOW_W + 1)'(1) :
              {1'b0, diff_r[POINT_LOW_W-1:0]};
          state_r <= ST_CURVE_HIGH;
        end
        ST_CURVE_HIGH: begin
          curve_r[POINT_W+2:POINT_LOW_W] <=
              (POINT_W + 3 - POINT_LOW_W)'(best_value_r >>> (POINT_LOW_W - 1)) +
              ~(POINT_W + 3 - POINT_LOW_W)'(sides_r >>> POINT_LOW_W) +
              (POINT_W + 3 - POINT_LOW_W)'(curve_carry_r);
          magnitude_r[POINT_W+1:POINT_LOW_W] <= diff_r[POINT_W+1] ?
              ~diff_r[POINT_W+1:POINT_LOW_W] + (POINT_W + 2 - POINT_LOW_W)'(magnitude_carry_r) :
              diff_r[POINT_W+1:POINT_LOW_W];
          state_r <= ST_DIVIDE;
        end
        ST_DIVIDE: begin
          negative_r <= diff_r[POINT_W+1];
          high_above_r   <= (POINT_W + 3 - POINT_LOW_W)'(magnitude_r >> POINT_LOW_W) >
              unsigned'(curve_r[POINT_W+2:POINT_LOW_W]);
          high_equal_r   <= (POINT_W + 3 - POINT_LOW_W)'(magnitude_r >> POINT_LOW_W) ==
              unsigned'(curve_r[POINT_W+2:POINT_LOW_W]);
          low_at_least_r <= magnitude_r[POINT_LOW_W-1:0] >= unsigned'(curve_r[POINT_LOW_W-1:0]);
          state_r <= ST_START;
        end
        ST_START: begin
          saturated_r <= saturated;
          state_r     <= (curve_r > 0 && !saturated) ? ST_WAIT : ST_LAG;
        end
        ST_WAIT: begin
          if (div_done) state_r <= ST_LAG;
        end
        ST_LAG: begin
          // a flat top gives no offset
          if (curve_r > 0) begin
            lag_r <= negative_r ?
                LAG_W'(LAG_BASE) + (LAG_W'(best_r) << DELTA_FRAC) + LAG_W'(delta) :
                LAG_W'(LAG_BASE) + (LAG_W'(best_r) << DELTA_FRAC) - LAG_W'(delta);
          end else begin
            lag_r <= LAG_W'(LAG_BASE) + (LAG_W'(best_r) << DELTA_FRAC);
          end
          chunk_r <= '0;
          upper_r <= '0;
          state_r <= ST_SPAN;
        end
        ST_SPAN: begin
          if (chunk_valid_r) begin
            upper_r    <= chunk_sum[UPPER_W+CHUNK_W-1:CHUNK_W];
            span_low_r <= {chunk_sum[CHUNK_W-1:0], span_low_r[ECG_PERIOD_W-1:CHUNK_W]};
          end
          if (chunk_r == CHUNK_COUNT_W'(CHUNKS)) begin
            state_r <= ST_TIME_LOW;
          end else begin
            chunk_r  <= chunk_r + 1'b1;
            period_r <= period_r >> CHUNK_W;
          end
        end
        ST_TIME_LOW: begin
          time_r[TIME_HALF_W-1:0] <= time_low[TIME_HALF_W-1:0];
          time_borrow_r <= time_low[TIME_HALF_W];
          state_r <= ST_TIME_HIGH;
        end
        default: begin
          time_r[TIME_W-1:TIME_HALF_W] <= stamp_r[TIME_W-1:TIME_HALF_W] -
              TIME_HALF_W'(rounded[ROUNDED_W-1:TIME_HALF_W]) - TIME_HALF_W'(time_borrow_r);
          done_r <= 1'b1;
          state_r <= ST_IDLE;
        end
      endcase
    end
  end

  // chunk products, the period shifted down a chunk a clock
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      chunk_valid_r <= 1'b0;
      chunk_prod_r  <= '0;
    end else begin
      chunk_valid_r <= (state_r == ST_SPAN) && (chunk_r != CHUNK_COUNT_W'(CHUNKS));
      chunk_prod_r  <= CHUNK_PROD_W'(lag_r) * CHUNK_PROD_W'(period_r[CHUNK_W-1:0]);
    end
  end

  assign o_done = done_r;
  assign o_time = time_r;
  assign o_busy = (state_r != ST_IDLE);

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_restart)
      (new_data_r || old_data_r || rise_valid_r || trend_step_r || trend_join_r || sum_low_r ||
       sum_high_r) |->
      state_r == ST_IDLE && !i_start)
  else $error("pcp_rwave_refine: window levels formed while a refinement runs");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_restart)
      i_start |-> state_r == ST_IDLE)
  else $error("pcp_rwave_refine: start while busy");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_restart)
      i_record |-> !write_r && !read_r && !band_data_r && !new_data_r)
  else $error("pcp_rwave_refine: records too close");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_restart)
      div_start |-> (curve_r >>> DEN_W) == '0)
  else $error("pcp_rwave_refine: curvature wider than the divider");

endmodule
