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
  localparam int POINT_W = HUM_PAIR_W + 1;
  localparam int NUM_W = POINT_W + 1 + DELTA_FRAC;
  localparam int DEN_W = POINT_W + 3;
  localparam int HALF_W = ECG_PERIOD_W / 2;
  localparam int SPAN_W = LAG_W + ECG_PERIOD_W;
  localparam int SPAN_SHIFT = DELTA_FRAC + ECG_PERIOD_FRAC_W;
  localparam logic [NUM_W-1:0] DELTA_LIMIT = NUM_W'(1) << (DELTA_FRAC - 1);
  localparam logic [ADDR_W-1:0] READ_BACK = ADDR_W'(WINDOW_READ_LAG);
  localparam int FILL_W = $clog2(WINDOW_READ_LAG + WINDOW_LEN + 1);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_SEARCH,
    ST_POINTS,
    ST_DIVIDE,
    ST_WAIT,
    ST_LAG,
    ST_SPAN_LOW,
    ST_SPAN_HIGH,
    ST_OFFSET,
    ST_TIME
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

  // refinement
  state_t state_r;
  logic signed [POINT_W-1:0] point_r[WINDOW_LEN];
  logic [INDEX_W-1:0] index_r, best_r;
  logic signed [POINT_W-1:0] best_value_r;
  logic signed [POINT_W-1:0] point_at, point_newer, point_older;
  logic signed [POINT_W+1:0] diff_r;
  logic signed [POINT_W+2:0] curve_r;
  logic negative_r;
  time_t stamp_r;
  logic [ECG_PERIOD_W-1:0] period_r;
  logic [LAG_W-1:0] lag_r;
  logic [SPAN_W-1:0] span_r;
  logic [2*HALF_W-1:0] half_product_r;
  logic done_r;
  time_t time_r;
  logic div_start;
  logic div_busy, div_done, div_zero;
  logic [NUM_W-1:0] div_quotient;
  logic [DEN_W-1:0] div_remainder;
  logic [DELTA_FRAC:0] delta;
  logic [POINT_W+1:0] diff_magnitude;
  logic unused_bits;
  logic [LAG_W-1:0] half_operand_a;
  logic [HALF_W-1:0] half_operand_b;

  assign ram_en   = i_rst_n && (write_r || read_r);
  assign ram_we   = write_r;
  assign ram_addr = write_r ? write_addr_r : write_addr_r - READ_BACK;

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
      for (int i = 0; i < WINDOW_LEN; i++) window_r[i] <= '0;
      for (int i = 0; i < WINDOW_LEN; i++) held_r[i] <= '0;
    end else begin
      write_r      <= i_record;
      read_r       <= write_r;
      read_data_r  <= read_r;
      band_write_r <= i_record && i_band;
      band_read_r  <= band_write_r;
      band_data_r  <= band_read_r;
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
    end
  end

  // entries older than the restart read as zero
  assign read_value = (fill_r >= FILL_W'(WINDOW_READ_LAG)) ? full_t'(ram_rdata[HUM_PAIR_W-1:0]) :
      '0;

  // searched entry and the neighbours of the largest; the loop keeps every read inside
  // the window
  always_comb begin
    point_at    = '0;
    point_newer = '0;
    point_older = '0;
    for (int i = 0; i < WINDOW_LEN; i++) begin
      if (index_r == INDEX_W'(i)) point_at = point_r[i];
      if (best_r == INDEX_W'(i + 1)) point_newer = point_r[i];
      if (best_r == INDEX_W'(i - 1)) point_older = point_r[i];
    end
  end

  // divider for the parabola vertex
  assign div_start = (state_r == ST_DIVIDE) && (curve_r > 0);

  pcp_divider #(
      .NUM_W(NUM_W),
      .DEN_W(DEN_W)
  ) u_divider (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (div_start),
      .i_num      (NUM_W'(diff_magnitude) << DELTA_FRAC),
      .i_den      (DEN_W'(curve_r) << 1),
      .o_busy     (div_busy),
      .o_done     (div_done),
      .o_quotient (div_quotient),
      .o_remainder(div_remainder),
      .o_div_zero (div_zero)
  );

  assign diff_magnitude = diff_r[POINT_W+1] ? unsigned'(-diff_r) : unsigned'(diff_r);
  assign delta = (div_quotient > DELTA_LIMIT) ? (DELTA_FRAC + 1)'(DELTA_LIMIT) :
      (DELTA_FRAC + 1)'(div_quotient);
  assign unused_bits = ^{ram_rdata[HISTORY_W-1:HUM_PAIR_W], div_busy, div_zero, div_remainder};
  assign half_operand_a = lag_r;
  assign half_operand_b = (state_r == ST_SPAN_LOW) ? period_r[HALF_W-1:0] :
      period_r[ECG_PERIOD_W-1:HALF_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      state_r        <= ST_IDLE;
      index_r        <= '0;
      best_r         <= '0;
      best_value_r   <= '0;
      diff_r         <= '0;
      curve_r        <= '0;
      negative_r     <= 1'b0;
      stamp_r        <= '0;
      period_r       <= '0;
      lag_r          <= '0;
      span_r         <= '0;
      half_product_r <= '0;
      done_r         <= 1'b0;
      time_r         <= '0;
      for (int i = 0; i < WINDOW_LEN; i++) point_r[i] <= '0;
    end else begin
      done_r <= 1'b0;
      case (state_r)
        ST_IDLE: begin
          if (i_start) begin
            for (int i = 0; i < WINDOW_LEN; i++) begin
              point_r[i] <= i_negate ? -POINT_W'(held_r[i]) : POINT_W'(held_r[i]);
            end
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
          diff_r <= (POINT_W + 2)'(point_newer) - (POINT_W + 2)'(point_older);
          curve_r <= ((POINT_W + 3)'(best_value_r) <<< 1) - (POINT_W + 3)'(point_newer) -
              (POINT_W + 3)'(point_older);
          state_r <= ST_DIVIDE;
        end
        ST_DIVIDE: begin
          negative_r <= diff_r[POINT_W+1];
          state_r <= (curve_r > 0) ? ST_WAIT : ST_LAG;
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
          state_r <= ST_SPAN_LOW;
        end
        ST_SPAN_LOW: begin
          half_product_r <= (2 * HALF_W)'(half_operand_a) * (2 * HALF_W)'(half_operand_b);
          state_r        <= ST_SPAN_HIGH;
        end
        ST_SPAN_HIGH: begin
          span_r         <= SPAN_W'(half_product_r);
          half_product_r <= (2 * HALF_W)'(half_operand_a) * (2 * HALF_W)'(half_operand_b);
          state_r        <= ST_TIME;
        end
        default: begin
          time_r  <= stamp_r - time_t'((span_r + (SPAN_W'(half_product_r) << HALF_W) +
              (SPAN_W'(1) << (SPAN_SHIFT - 1))) >> SPAN_SHIFT);
          done_r <= 1'b1;
          state_r <= ST_IDLE;
        end
      endcase
    end
  end

  assign o_done = done_r;
  assign o_time = time_r;
  assign o_busy = (state_r != ST_IDLE);

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_restart)
      i_start |-> state_r == ST_IDLE)
  else $error("pcp_rwave_refine: start while busy");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_restart)
      i_record |-> !write_r && !read_r)
  else $error("pcp_rwave_refine: records too close");

endmodule
