module pcp_ecg_clockfit
  import pcp_pkg::*;
  import pcp_ecg_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_restart,

    input ecg_raw_t i_raw,
    input logic     i_raw_valid,

    output ecg_sample_t o_sample,
    output logic        o_sample_valid,

    // fit line for the missing-sample deadline
    output fit_line_t o_line,
    output logic      o_line_update,

    // latest sample for the registers
    output logic                     o_fit_valid,
    output logic  [ECG_PERIOD_W-1:0] o_fit_period,
    output time_t                    o_fit_time,
    output logic  [ ECG_INDEX_W-1:0] o_fit_index
);

  localparam int RAW_W = $bits(ecg_raw_t);
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int SPACING_W = $clog2(OUTPUT_SPACING);
  localparam logic [COUNT_W-1:0] WINDOW_FULL = COUNT_W'(FIT_WINDOW);
  localparam logic [DIST_W:0] SPAN_LIMIT = (DIST_W + 1)'(FIT_SPAN);
  localparam int CHUNKS = 4;
  localparam int CHUNK_INDEX_W = $clog2(CHUNKS);
  localparam logic [CHUNK_INDEX_W-1:0] LAST_CHUNK = CHUNK_INDEX_W'(CHUNKS - 1);
  localparam int SUM_CHUNK_W = SUM_W / CHUNKS;
  localparam int SUU_CHUNKS = 3;
  localparam int SUU_CHUNK_W = SUU_W / SUU_CHUNKS;
  localparam int TIME_CHUNK_W = TIME_W / CHUNKS;
  localparam int DXX_CHUNK_W = DXX_W / CHUNKS;
  localparam int FIX_CHUNK_W = FIX_W / CHUNKS;
  localparam int STAMP_CHUNK_W = TIME_W / CHUNKS;
  localparam int OFFSET_CHUNK_W = OFFSET_NUM_W / CHUNKS;
  localparam int SLOPE_CHUNK_W = 24;
  localparam int SLOPE_TOP_W = SLOPE_NUM_W - 3 * SLOPE_CHUNK_W;

  typedef enum logic [3:0] {
    U_IDLE,
    U_REBASE,
    U_CHECK,
    U_EXTEND,
    U_ADD,
    U_READ_OLD,
    U_OLD,
    U_OLD_EXTEND,
    U_SQUARE,
    U_CROSS,
    U_REMOVE,
    U_WRITE,
    U_READ_NEXT,
    U_NEXT,
    U_DONE
  } update_state_e;

  typedef enum logic [2:0] {
    M_IDLE,
    M_COUNT_SQUARES,
    M_SUM_SQUARE,
    M_COUNT_CROSS,
    M_SUM_CROSS,
    M_COUNT_NEWEST,
    M_DONE
  } moment_state_e;

  typedef enum logic [1:0] {
    TARGET_DXX,
    TARGET_DXY,
    TARGET_SV
  } add_target_e;

  typedef enum logic [2:0] {
    S_IDLE,
    S_NUMBER,
    S_START,
    S_DIVIDE,
    S_DONE
  } slope_state_e;

  typedef enum logic [3:0] {
    I_IDLE,
    I_MULTIPLY,
    I_SIGN,
    I_NUMBER,
    I_START,
    I_DIVIDE,
    I_LINE,
    I_STEP,
    I_FINISH,
    I_ROUND,
    I_EMIT
  } intercept_state_e;

  logic flush_n;

  // status outputs of the arithmetic units that the stage states make redundant
  /* verilator lint_off UNUSEDSIGNAL */
  logic [QUEUE_COUNT_W-1:0] queue_count;
  logic update_mul_busy;
  logic moment_mul_busy;
  logic slope_busy;
  logic offset_mul_busy;
  logic offset_busy;
  logic [OFFSET_DEN_W-1:0] offset_remainder;
  logic offset_zero;
  /* verilator lint_on UNUSEDSIGNAL */

  // input queue
  logic queue_full;
  logic queue_empty;
  logic queue_pop;
  logic [RAW_W-1:0] queue_data;
  ecg_raw_t queue_head;

  // window sums, origin at the index of the sample in the update stage
  update_state_e update_state_r;
  ecg_raw_t update_sample_r;
  logic [COUNT_W-1:0] count_r;
  logic signed [SU_W-1:0] sum_u_r;
  logic [SUU_W-1:0] sum_uu_r;
  logic [SUM_W-1:0] sum_uy_r;
  logic [SUM_W-1:0] sum_y_r;
  logic [SUM_W-1:0] newest_ext_r;
  time_t newest_arrival_r;
  logic [DIST_W:0] dist_r;
  logic [SLOT_W-1:0] write_slot_r;
  time_t delta_r;
  logic [SUM_W-1:0] extended_r;
  logic [SUU_W-1:0] square_r;
  logic removing_r;
  logic span_removal_r;
  logic [SLOT_W-1:0] oldest_slot_r;
  logic [SU_W-1:0] update_neg_u;
  logic [CHUNK_INDEX_W-1:0] update_chunk_r;
  logic update_first;
  logic update_last;
  logic [SUM_W-1:0] arrival_extended;
  logic [SUU_W-1:0] rebase_term_r;
  logic sum_uu_carry_r;
  logic sum_uy_carry_r;
  logic sum_y_carry_r;
  logic extended_carry_r;
  logic delta_carry_r;
  logic [SUM_W-1:0] extend_addend;

  // slot ram
  logic ram_en;
  logic ram_we;
  logic [SLOT_W-1:0] ram_addr;
  logic [SLOT_WIDTH-1:0] ram_wdata;
  logic [SLOT_WIDTH-1:0] ram_rdata;

  // update multiplier
  logic update_mul_start;
  logic [SUM_W-1:0] update_mul_a;
  logic update_mul_done;
  logic [SUM_W-1:0] update_mul_product;

  // update to moments
  logic moment_full_r;
  ecg_raw_t moment_sample_r;
  logic [COUNT_W-1:0] moment_count_r;
  logic [SU_W-1:0] moment_neg_u_r;
  logic [SUU_W-1:0] moment_sum_uu_r;
  logic [SUM_W-1:0] moment_sum_uy_r;
  logic [SUM_W-1:0] moment_sum_y_r;
  logic [SUM_W-1:0] moment_newest_r;
  logic [SU_W-1:0] moment_neg_u;

  // moments
  moment_state_e moment_state_r;
  logic [SUM_W-1:0] product_r;
  logic [DXX_W-1:0] dxx_r;
  logic [SUM_W-1:0] dxy_r;
  logic moment_add_r;
  logic [CHUNK_INDEX_W-1:0] moment_chunk_r;
  logic moment_first;
  logic moment_last;
  logic moment_carry_r;
  add_target_e add_target_r;
  logic [SUM_W-1:0] moment_term_r;
  logic moment_mul_start;
  logic [SUM_W-1:0] moment_mul_a;
  logic [MUL_B_W-1:0] moment_mul_b;
  logic [MUL_STEPS_W-1:0] moment_mul_steps;
  logic moment_mul_done;
  logic [SUM_W-1:0] moment_mul_product;

  // moments to slope
  logic slope_full_r;
  ecg_raw_t slope_sample_r;
  logic [COUNT_W-1:0] slope_count_r;
  logic [SU_W-1:0] slope_neg_u_r;
  logic [DXX_W-1:0] slope_dxx_r;
  logic [SUM_W-1:0] slope_dxy_r;
  logic [SUM_W-ECG_PERIOD_FRAC_W-1:0] slope_sv_r;

  // slope
  slope_state_e slope_state_r;
  logic [ECG_PERIOD_W-1:0] slope_period_r;
  logic [DXY_LIMIT_W-1:0] dxy_limited;
  logic slope_start;
  logic [SLOPE_NUM_W-1:0] slope_base;
  logic [SLOPE_NUM_W-1:0] slope_addend;
  logic [SLOPE_NUM_W-1:0] slope_num_r;
  logic [1:0] slope_chunk_r;
  logic slope_carry_r;
  logic [SLOPE_DEN_W-1:0] slope_den;
  logic slope_done;
  logic [ECG_PERIOD_W-1:0] slope_quotient;

  // slope to intercept
  logic offset_full_r;
  ecg_raw_t offset_sample_r;
  logic [COUNT_W-1:0] offset_count_r;
  logic [SU_W-1:0] offset_neg_u_r;
  logic [SUM_W-ECG_PERIOD_FRAC_W-1:0] offset_sv_r;
  logic [ECG_PERIOD_W-1:0] offset_period_r;

  // intercept and output
  intercept_state_e offset_state_r;
  logic [SUM_W-1:0] offset_r;
  logic offset_negative_r;
  logic [OFFSET_LIMIT_W-1:0] offset_magnitude_r;
  logic offset_low_bit_r;
  logic [COUNT_W-1:0] offset_addend_r;
  logic [OFFSET_NUM_W-1:0] offset_num_r;
  logic offset_adding_r;
  logic offset_adding;
  logic [CHUNK_INDEX_W-1:0] offset_chunk_r;
  logic offset_first;
  logic offset_last;
  logic offset_carry_r;
  logic [SUM_W-1:0] offset_base;
  logic [OFFSET_NUM_W-1:0] offset_num_base;
  logic [FIX_W-1:0] line_addend;
  logic [FIX_W-1:0] line_sum;
  logic line_new_r;
  logic offset_saturated;
  logic [FIX_W-1:0] arrival_fixed;
  time_t stamp_r;
  logic offset_mul_start;
  logic offset_mul_done;
  logic [SUM_W-1:0] offset_mul_product;
  logic offset_start;
  logic [OFFSET_DEN_W-1:0] offset_den;
  logic offset_done;
  // the intercept is kept modulo 2^64 like the times it is added to
  /* verilator lint_off UNUSEDSIGNAL */
  logic [OFFSET_NUM_W-1:0] offset_quotient;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FIX_W-1:0] relative_r;
  fit_line_t line_r;
  logic [FIX_W-1:0] line_step_r;
  logic line_update_r;
  logic [FIX_W-1:0] emit_fixed_r;
  logic [ECG_PERIOD_W-1:0] emit_period_r;
  logic emit_from_line_r;
  logic fit_valid_r;
  logic emit_now;
  logic [SPACING_W-1:0] spacing_r;
  ecg_sample_t sample_r;
  logic sample_valid_r;

  // one quarter of a wide add, a + b + carry
  function automatic logic [SUM_CHUNK_W:0] sum_chunk(logic [SUM_W-1:0] a, logic [SUM_W-1:0] b,
                                                     logic [CHUNK_INDEX_W-1:0] chunk, logic carry);
    return {1'b0, a[chunk*SUM_CHUNK_W+:SUM_CHUNK_W]} +
        {1'b0, b[chunk*SUM_CHUNK_W+:SUM_CHUNK_W]} + (SUM_CHUNK_W + 1)'(carry);
  endfunction

  function automatic logic [SUU_CHUNK_W:0] suu_chunk(logic [SUU_W-1:0] a, logic [SUU_W-1:0] b,
                                                     logic [CHUNK_INDEX_W-1:0] chunk, logic carry);
    return {1'b0, a[chunk*SUU_CHUNK_W+:SUU_CHUNK_W]} +
        {1'b0, b[chunk*SUU_CHUNK_W+:SUU_CHUNK_W]} + (SUU_CHUNK_W + 1)'(carry);
  endfunction

  function automatic logic [TIME_CHUNK_W:0] time_chunk(
      time_t a, time_t b, logic [CHUNK_INDEX_W-1:0] chunk, logic carry);
    return {1'b0, a[chunk*TIME_CHUNK_W+:TIME_CHUNK_W]} +
        {1'b0, b[chunk*TIME_CHUNK_W+:TIME_CHUNK_W]} + (TIME_CHUNK_W + 1)'(carry);
  endfunction

  function automatic logic [DXX_CHUNK_W:0] dxx_chunk(logic [DXX_W-1:0] a, logic [DXX_W-1:0] b,
                                                     logic [CHUNK_INDEX_W-1:0] chunk, logic carry);
    return {1'b0, a[chunk*DXX_CHUNK_W+:DXX_CHUNK_W]} +
        {1'b0, b[chunk*DXX_CHUNK_W+:DXX_CHUNK_W]} + (DXX_CHUNK_W + 1)'(carry);
  endfunction

  function automatic logic [FIX_CHUNK_W:0] fix_chunk(logic [FIX_W-1:0] a, logic [FIX_W-1:0] b,
                                                     logic [CHUNK_INDEX_W-1:0] chunk, logic carry);
    return {1'b0, a[chunk*FIX_CHUNK_W+:FIX_CHUNK_W]} +
        {1'b0, b[chunk*FIX_CHUNK_W+:FIX_CHUNK_W]} + (FIX_CHUNK_W + 1)'(carry);
  endfunction

  assign flush_n = i_rst_n && !i_restart;

  // input queue
  // Bursts of up to three samples come when a read ends with missing or overrun samples
  // queued behind it, so the queue absorbs them while a fit is in progress.
  pcp_fifo #(
      .WIDTH(RAW_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(flush_n),
      .i_push (i_raw_valid),
      .i_data (i_raw),
      .o_full (queue_full),
      .i_pop  (queue_pop),
      .o_data (queue_data),
      .o_empty(queue_empty),
      .o_count(queue_count)
  );

  assign queue_head = ecg_raw_t'(queue_data);
  assign update_neg_u = SU_W'(-sum_u_r);
  assign queue_pop = (update_state_r == U_IDLE) && !queue_empty;

  // slot ram, index low bits above the arrival time
  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = write_slot_r;
    ram_wdata = {update_sample_r.index[SLOT_INDEX_W-1:0], update_sample_r.arrival};
    case (update_state_r)
      U_READ_OLD: begin
        ram_en   = 1'b1;
        ram_addr = oldest_slot_r;
      end
      U_READ_NEXT: begin
        ram_en   = 1'b1;
        ram_addr = oldest_slot_r + 1'b1;
      end
      U_WRITE: begin
        ram_en = 1'b1;
        ram_we = 1'b1;
      end
      default: ;
    endcase
  end

  pcp_ram_1p #(
      .DEPTH(FIT_WINDOW),
      .WIDTH(SLOT_WIDTH)
  ) u_slots (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .i_wmask('1),
      .o_rdata(ram_rdata)
  );

  // removal products, dist^2 and dist * y
  assign update_mul_start = (update_state_r == U_OLD_EXTEND && update_first) ||
      ((update_state_r == U_SQUARE) && update_mul_done);
  assign update_mul_a = (update_state_r == U_OLD_EXTEND) ? SUM_W'(dist_r) : extended_r;

  pcp_ecg_multiplier #(
      .A_W(SUM_W),
      .B_W(DIST_W + 1)
  ) u_update_mul (
      .i_clk    (i_clk),
      .i_rst_n  (flush_n),
      .i_start  (update_mul_start),
      .i_a      (update_mul_a),
      .i_b      (dist_r),
      .i_steps  ($clog2(DIST_W + 2)'(DIST_W + 1)),
      .o_busy   (update_mul_busy),
      .o_done   (update_mul_done),
      .o_product(update_mul_product)
  );

  // update stage
  // Every add wider than 32 bits is made a quarter per clock, low quarter first, with
  // the carry of each quarter in a register. The shorter adds go along in the first
  // clocks.
  assign update_first = (update_chunk_r == '0);
  assign update_last = (update_chunk_r == LAST_CHUNK);
  assign extend_addend = (update_state_r == U_EXTEND) ? SUM_W'(delta_r) : ~SUM_W'(delta_r);
  assign arrival_extended = SUM_W'(update_sample_r.arrival);

  always_ff @(posedge i_clk) begin
    if (!flush_n) begin
      update_state_r   <= U_IDLE;
      update_chunk_r   <= '0;
      update_sample_r  <= '0;
      count_r          <= '0;
      sum_u_r          <= '0;
      sum_uu_r         <= '0;
      sum_uy_r         <= '0;
      sum_y_r          <= '0;
      newest_ext_r     <= '0;
      newest_arrival_r <= '0;
      dist_r           <= '0;
      write_slot_r     <= '0;
      delta_r          <= '0;
      extended_r       <= '0;
      square_r         <= '0;
      removing_r       <= 1'b0;
      span_removal_r   <= 1'b0;
      oldest_slot_r    <= '0;
      rebase_term_r    <= '0;
      sum_uu_carry_r   <= 1'b0;
      sum_uy_carry_r   <= 1'b0;
      sum_y_carry_r    <= 1'b0;
      extended_carry_r <= 1'b0;
      delta_carry_r    <= 1'b0;
      moment_full_r    <= 1'b0;
      moment_sample_r  <= '0;
      moment_count_r   <= '0;
      moment_neg_u_r   <= '0;
      moment_sum_uu_r  <= '0;
      moment_sum_uy_r  <= '0;
      moment_sum_y_r   <= '0;
      moment_newest_r  <= '0;
    end else begin
      if (moment_state_r == M_DONE && !slope_full_r) begin
        moment_full_r <= 1'b0;
      end

      case (update_state_r)
        U_IDLE: begin
          rebase_term_r <= SUU_W'({update_neg_u, 1'b0}) + SUU_W'(count_r);
          if (!queue_empty) begin
            update_sample_r <= queue_head;
            update_state_r  <= U_REBASE;
          end
        end

        // move the origin one index on
        U_REBASE: begin
          update_chunk_r <= update_chunk_r + 1'b1;
          if (update_first) begin
            sum_u_r <= sum_u_r - SU_W'(count_r);
            dist_r  <= dist_r + 1'b1;
          end
          if (update_chunk_r < CHUNK_INDEX_W'(SUU_CHUNKS)) begin
            {sum_uu_carry_r, sum_uu_r[update_chunk_r*SUU_CHUNK_W+:SUU_CHUNK_W]} <=
                suu_chunk(sum_uu_r, rebase_term_r, update_chunk_r, !update_first && sum_uu_carry_r);
          end
          {sum_uy_carry_r, sum_uy_r[update_chunk_r*SUM_CHUNK_W+:SUM_CHUNK_W]} <= sum_chunk(
              sum_uy_r, ~sum_y_r, update_chunk_r, update_first || sum_uy_carry_r
          );
          if (update_last) begin
            update_state_r <= U_CHECK;
          end
        end

        // the oldest sample leaves once it is FIT_SPAN indices back
        U_CHECK: begin
          update_chunk_r <= update_chunk_r + 1'b1;
          if (update_first) begin
            span_removal_r <= (count_r != '0) && (dist_r >= SPAN_LIMIT);
            removing_r     <= (count_r != '0) && (dist_r >= SPAN_LIMIT);
            oldest_slot_r  <= write_slot_r - count_r[SLOT_W-1:0];
          end
          {delta_carry_r, delta_r[update_chunk_r*TIME_CHUNK_W+:TIME_CHUNK_W]} <= time_chunk(
              update_sample_r.arrival,
              ~newest_arrival_r,
              update_chunk_r,
              update_first || delta_carry_r
          );
          if (update_last) begin
            if (!update_sample_r.missing) begin
              update_state_r <= U_EXTEND;
            end else if (span_removal_r) begin
              update_state_r <= U_READ_OLD;
            end else begin
              update_state_r <= U_DONE;
            end
          end
        end

        // arrival time carried on past the 48-bit wrap
        U_EXTEND: begin
          update_chunk_r <= update_chunk_r + 1'b1;
          {extended_carry_r, extended_r[update_chunk_r*SUM_CHUNK_W+:SUM_CHUNK_W]} <=
              (count_r == '0) ?
              {1'b0, arrival_extended[update_chunk_r*SUM_CHUNK_W+:SUM_CHUNK_W]} :
              sum_chunk(
              newest_ext_r, extend_addend, update_chunk_r, !update_first && extended_carry_r
          );
          if (update_last) begin
            update_state_r <= U_ADD;
          end
        end

        U_ADD: begin
          update_chunk_r <= update_chunk_r + 1'b1;
          {sum_y_carry_r, sum_y_r[update_chunk_r*SUM_CHUNK_W+:SUM_CHUNK_W]} <= sum_chunk(
              sum_y_r, extended_r, update_chunk_r, !update_first && sum_y_carry_r
          );
          if (update_last) begin
            newest_ext_r <= extended_r;
            newest_arrival_r <= update_sample_r.arrival;
            removing_r <= span_removal_r || (count_r == WINDOW_FULL);
            if (count_r == '0) begin
              dist_r <= '0;
            end
            if (count_r != WINDOW_FULL) begin
              count_r <= count_r + 1'b1;
            end
            update_state_r <= (span_removal_r || count_r == WINDOW_FULL) ? U_READ_OLD : U_WRITE;
          end
        end

        // when the window is full the oldest sample sits in the slot that the newest takes
        U_READ_OLD: update_state_r <= U_OLD;

        // the slot ram holds its read data while it is not enabled
        U_OLD: begin
          update_chunk_r <= update_chunk_r + 1'b1;
          {delta_carry_r, delta_r[update_chunk_r*TIME_CHUNK_W+:TIME_CHUNK_W]} <= time_chunk(
              newest_arrival_r,
              ~ram_rdata[TIME_W-1:0],
              update_chunk_r,
              update_first || delta_carry_r
          );
          if (update_last) begin
            update_state_r <= U_OLD_EXTEND;
          end
        end

        U_OLD_EXTEND: begin
          update_chunk_r <= update_chunk_r + 1'b1;
          {extended_carry_r, extended_r[update_chunk_r*SUM_CHUNK_W+:SUM_CHUNK_W]} <= sum_chunk(
              newest_ext_r, extend_addend, update_chunk_r, update_first || extended_carry_r
          );
          if (update_last) begin
            update_state_r <= U_SQUARE;
          end
        end

        U_SQUARE: begin
          if (update_mul_done) begin
            square_r       <= update_mul_product[SUU_W-1:0];
            update_state_r <= U_CROSS;
          end
        end

        U_CROSS: begin
          if (update_mul_done) begin
            update_state_r <= U_REMOVE;
          end
        end

        // the oldest sample sits at u = -dist
        U_REMOVE: begin
          update_chunk_r <= update_chunk_r + 1'b1;
          if (update_first) begin
            sum_u_r <= sum_u_r + SU_W'(dist_r);
          end
          if (update_chunk_r < CHUNK_INDEX_W'(SUU_CHUNKS)) begin
            {sum_uu_carry_r, sum_uu_r[update_chunk_r*SUU_CHUNK_W+:SUU_CHUNK_W]} <=
                suu_chunk(sum_uu_r, ~square_r, update_chunk_r, update_first || sum_uu_carry_r);
          end
          {sum_uy_carry_r, sum_uy_r[update_chunk_r*SUM_CHUNK_W+:SUM_CHUNK_W]} <= sum_chunk(
              sum_uy_r, update_mul_product, update_chunk_r, !update_first && sum_uy_carry_r
          );
          {sum_y_carry_r, sum_y_r[update_chunk_r*SUM_CHUNK_W+:SUM_CHUNK_W]} <= sum_chunk(
              sum_y_r, ~extended_r, update_chunk_r, update_first || sum_y_carry_r
          );
          if (update_last) begin
            if (span_removal_r) begin
              count_r <= count_r - 1'b1;
            end
            if (!update_sample_r.missing) begin
              update_state_r <= U_WRITE;
            end else begin
              update_state_r <= (count_r == COUNT_W'(1)) ? U_DONE : U_READ_NEXT;
            end
          end
        end

        U_WRITE: begin
          write_slot_r   <= write_slot_r + 1'b1;
          update_state_r <= removing_r ? U_READ_NEXT : U_DONE;
        end

        U_READ_NEXT: update_state_r <= U_NEXT;

        U_NEXT: begin
          dist_r <= (DIST_W + 1)'(update_sample_r.index[SLOT_INDEX_W-1:0] -
                                  ram_rdata[TIME_W+:SLOT_INDEX_W]);
          update_state_r <= U_DONE;
        end

        U_DONE: begin
          if (!moment_full_r) begin
            moment_full_r   <= 1'b1;
            moment_sample_r <= update_sample_r;
            moment_count_r  <= count_r;
            moment_neg_u_r  <= update_neg_u;
            moment_sum_uu_r <= sum_uu_r;
            moment_sum_uy_r <= sum_uy_r;
            moment_sum_y_r  <= sum_y_r;
            moment_newest_r <= newest_ext_r;
            update_state_r  <= U_IDLE;
          end
        end

        default: update_state_r <= U_IDLE;
      endcase
    end
  end

  // moments: Dxx = N Suu - Su^2, Dxy = N Suy - Su Sy, Sv = Sy - N y_n
  // The add after a product takes the product into a register at its done and is made
  // a quarter per clock, while the next product is formed.
  assign moment_first = (moment_chunk_r == '0);
  assign moment_last  = (moment_chunk_r == LAST_CHUNK);
  assign moment_neg_u = moment_neg_u_r;

  always_comb begin
    moment_mul_start = 1'b0;
    moment_mul_a     = SUM_W'(moment_sum_uu_r);
    moment_mul_b     = MUL_B_W'(moment_count_r);
    moment_mul_steps = MUL_STEPS_W'(COUNT_W);
    case (moment_state_r)
      M_IDLE: begin
        moment_mul_start = moment_full_r && !moment_sample_r.missing &&
            (moment_count_r >= COUNT_W'(2));
      end
      M_COUNT_SQUARES: begin
        moment_mul_start = moment_mul_done;
        moment_mul_a     = SUM_W'(moment_neg_u);
        moment_mul_b     = moment_neg_u;
        moment_mul_steps = MUL_STEPS_W'(MUL_B_W);
      end
      M_SUM_SQUARE: begin
        moment_mul_start = moment_mul_done;
        moment_mul_a     = moment_sum_uy_r;
      end
      M_COUNT_CROSS: begin
        moment_mul_start = moment_mul_done;
        moment_mul_a     = moment_sum_y_r;
        moment_mul_b     = moment_neg_u;
        moment_mul_steps = MUL_STEPS_W'(MUL_B_W);
      end
      M_SUM_CROSS: begin
        moment_mul_start = moment_mul_done;
        moment_mul_a     = moment_newest_r;
      end
      default: ;
    endcase
  end

  pcp_ecg_multiplier #(
      .A_W(SUM_W),
      .B_W(MUL_B_W)
  ) u_moment_mul (
      .i_clk    (i_clk),
      .i_rst_n  (flush_n),
      .i_start  (moment_mul_start),
      .i_a      (moment_mul_a),
      .i_b      (moment_mul_b),
      .i_steps  (moment_mul_steps),
      .o_busy   (moment_mul_busy),
      .o_done   (moment_mul_done),
      .o_product(moment_mul_product)
  );

  always_ff @(posedge i_clk) begin
    if (!flush_n) begin
      moment_state_r <= M_IDLE;
      moment_add_r   <= 1'b0;
      add_target_r   <= TARGET_DXX;
      moment_term_r  <= '0;
      moment_chunk_r <= '0;
      moment_carry_r <= 1'b0;
      product_r      <= '0;
      dxx_r          <= '0;
      dxy_r          <= '0;
      slope_full_r   <= 1'b0;
      slope_sample_r <= '0;
      slope_count_r  <= '0;
      slope_neg_u_r  <= '0;
      slope_dxx_r    <= '0;
      slope_dxy_r    <= '0;
      slope_sv_r     <= '0;
    end else begin
      if (slope_state_r == S_DONE && !offset_full_r) begin
        slope_full_r <= 1'b0;
      end

      // add after a product
      if (moment_add_r) begin
        moment_add_r   <= !moment_last;
        moment_chunk_r <= moment_chunk_r + 1'b1;
        case (add_target_r)
          TARGET_DXX: begin
            {moment_carry_r, dxx_r[moment_chunk_r*DXX_CHUNK_W+:DXX_CHUNK_W]} <= dxx_chunk(
                product_r[DXX_W-1:0],
                ~moment_term_r[DXX_W-1:0],
                moment_chunk_r,
                moment_first || moment_carry_r
            );
          end
          TARGET_DXY: begin
            {moment_carry_r, dxy_r[moment_chunk_r*SUM_CHUNK_W+:SUM_CHUNK_W]} <= sum_chunk(
                product_r, moment_term_r, moment_chunk_r, !moment_first && moment_carry_r);
          end
          default: begin
            {moment_carry_r, product_r[moment_chunk_r*SUM_CHUNK_W+:SUM_CHUNK_W]} <= sum_chunk(
                moment_sum_y_r, ~moment_term_r, moment_chunk_r, moment_first || moment_carry_r);
          end
        endcase
      end

      case (moment_state_r)
        M_IDLE: begin
          if (moment_full_r) begin
            moment_state_r <= moment_mul_start ? M_COUNT_SQUARES : M_DONE;
          end
        end
        M_COUNT_SQUARES: begin
          if (moment_mul_done) begin
            product_r      <= moment_mul_product;
            moment_state_r <= M_SUM_SQUARE;
          end
        end
        M_SUM_SQUARE: begin
          if (moment_mul_done) begin
            moment_add_r   <= 1'b1;
            add_target_r   <= TARGET_DXX;
            moment_term_r  <= moment_mul_product;
            moment_state_r <= M_COUNT_CROSS;
          end
        end
        M_COUNT_CROSS: begin
          if (moment_mul_done) begin
            product_r      <= moment_mul_product;
            moment_state_r <= M_SUM_CROSS;
          end
        end
        M_SUM_CROSS: begin
          if (moment_mul_done) begin
            moment_add_r   <= 1'b1;
            add_target_r   <= TARGET_DXY;
            moment_term_r  <= moment_mul_product;
            moment_state_r <= M_COUNT_NEWEST;
          end
        end
        M_COUNT_NEWEST: begin
          if (moment_mul_done) begin
            moment_add_r  <= 1'b1;
            add_target_r  <= TARGET_SV;
            moment_term_r <= moment_mul_product;
          end
          if (moment_add_r && moment_last && add_target_r == TARGET_SV) begin
            moment_state_r <= M_DONE;
          end
        end
        M_DONE: begin
          if (!slope_full_r) begin
            slope_full_r   <= 1'b1;
            slope_sample_r <= moment_sample_r;
            slope_count_r  <= moment_count_r;
            slope_neg_u_r  <= moment_neg_u;
            slope_dxx_r    <= dxx_r;
            slope_dxy_r    <= dxy_r;
            slope_sv_r     <= product_r[SUM_W-ECG_PERIOD_FRAC_W-1:0];
            moment_state_r <= M_IDLE;
          end
        end
        default: moment_state_r <= M_IDLE;
      endcase
    end
  end

  // slope, rounded half up; a negative Dxy gives 0 and an oversized one saturates
  always_comb begin
    if (slope_dxy_r[SUM_W-1]) begin
      dxy_limited = '0;
    end else if (slope_dxy_r[SUM_W-2:DXY_LIMIT_W] != '0) begin
      dxy_limited = '1;
    end else begin
      dxy_limited = slope_dxy_r[DXY_LIMIT_W-1:0];
    end
  end

  assign slope_base = {dxy_limited, (ECG_PERIOD_FRAC_W + 1)'(0)};
  assign slope_addend = SLOPE_NUM_W'(slope_dxx_r);
  assign slope_den = {slope_dxx_r[SLOPE_DEN_W-2:0], 1'b0};
  assign slope_start = (slope_state_r == S_START);

  pcp_ecg_slope_divider #(
      .NUM_W(SLOPE_NUM_W),
      .DEN_W(SLOPE_DEN_W),
      .QUO_W(ECG_PERIOD_W)
  ) u_slope_div (
      .i_clk     (i_clk),
      .i_rst_n   (flush_n),
      .i_start   (slope_start),
      .i_num     (slope_num_r),
      .i_den     (slope_den),
      .o_busy    (slope_busy),
      .o_done    (slope_done),
      .o_quotient(slope_quotient)
  );

  always_ff @(posedge i_clk) begin
    if (!flush_n) begin
      slope_state_r   <= S_IDLE;
      slope_num_r     <= '0;
      slope_chunk_r   <= '0;
      slope_carry_r   <= 1'b0;
      slope_period_r  <= '0;
      offset_full_r   <= 1'b0;
      offset_sample_r <= '0;
      offset_count_r  <= '0;
      offset_neg_u_r  <= '0;
      offset_sv_r     <= '0;
      offset_period_r <= '0;
    end else begin
      if (emit_now) begin
        offset_full_r <= 1'b0;
      end

      case (slope_state_r)
        S_IDLE: begin
          if (slope_full_r) begin
            slope_period_r <= '0;
            slope_chunk_r <= '0;
            slope_state_r  <= (!slope_sample_r.missing && slope_count_r >= COUNT_W'(2)) ?
                S_NUMBER : S_DONE;
          end
        end

        // numerator a quarter per clock, low quarter first
        S_NUMBER: begin
          slope_chunk_r <= slope_chunk_r + 1'b1;
          case (slope_chunk_r)
            2'd0: begin
              {slope_carry_r, slope_num_r[SLOPE_CHUNK_W-1:0]} <=
                  {1'b0, slope_base[SLOPE_CHUNK_W-1:0]} + {1'b0, slope_addend[SLOPE_CHUNK_W-1:0]};
            end
            2'd1: begin
              {slope_carry_r, slope_num_r[SLOPE_CHUNK_W+:SLOPE_CHUNK_W]} <=
                  {1'b0, slope_base[SLOPE_CHUNK_W+:SLOPE_CHUNK_W]} +
                  {1'b0, slope_addend[SLOPE_CHUNK_W+:SLOPE_CHUNK_W]} +
                  (SLOPE_CHUNK_W + 1)'(slope_carry_r);
            end
            2'd2: begin
              {slope_carry_r, slope_num_r[2*SLOPE_CHUNK_W+:SLOPE_CHUNK_W]} <=
                  {1'b0, slope_base[2*SLOPE_CHUNK_W+:SLOPE_CHUNK_W]} +
                  {1'b0, slope_addend[2*SLOPE_CHUNK_W+:SLOPE_CHUNK_W]} +
                  (SLOPE_CHUNK_W + 1)'(slope_carry_r);
            end
            default: begin
              slope_num_r[SLOPE_NUM_W-1:3*SLOPE_CHUNK_W] <=
                  slope_base[SLOPE_NUM_W-1:3*SLOPE_CHUNK_W] +
                  slope_addend[SLOPE_NUM_W-1:3*SLOPE_CHUNK_W] + SLOPE_TOP_W'(slope_carry_r);
              slope_state_r <= S_START;
            end
          endcase
        end

        S_START: slope_state_r <= S_DIVIDE;

        S_DIVIDE: begin
          if (slope_done) begin
            slope_period_r <= slope_quotient;
            slope_state_r  <= S_DONE;
          end
        end
        S_DONE: begin
          if (!offset_full_r) begin
            offset_full_r   <= 1'b1;
            offset_sample_r <= slope_sample_r;
            offset_count_r  <= slope_count_r;
            offset_neg_u_r  <= slope_neg_u_r;
            offset_sv_r     <= slope_sv_r;
            offset_period_r <= slope_period_r;
            slope_state_r   <= S_IDLE;
          end
        end
        default: slope_state_r <= S_IDLE;
      endcase
    end
  end

  // intercept at the newest index: round((2^16 Sv - P Su) / N)
  assign offset_mul_start = (offset_state_r == I_IDLE) && offset_full_r &&
      !offset_sample_r.missing && (offset_count_r >= COUNT_W'(2));

  pcp_ecg_multiplier #(
      .A_W(SUM_W),
      .B_W(MUL_B_W)
  ) u_offset_mul (
      .i_clk    (i_clk),
      .i_rst_n  (flush_n),
      .i_start  (offset_mul_start),
      .i_a      (SUM_W'(offset_period_r)),
      .i_b      (offset_neg_u_r),
      .i_steps  (MUL_STEPS_W'(MUL_B_W)),
      .o_busy   (offset_mul_busy),
      .o_done   (offset_mul_done),
      .o_product(offset_mul_product)
  );

  assign offset_start = (offset_state_r == I_START);
  assign offset_den   = {offset_count_r, 1'b0};

  pcp_divider #(
      .NUM_W(OFFSET_NUM_W),
      .DEN_W(OFFSET_DEN_W)
  ) u_offset_div (
      .i_clk      (i_clk),
      .i_rst_n    (flush_n),
      .i_start    (offset_start),
      .i_num      (offset_num_r),
      .i_den      (offset_den),
      .o_busy     (offset_busy),
      .o_done     (offset_done),
      .o_quotient (offset_quotient),
      .o_remainder(offset_remainder),
      .o_div_zero (offset_zero)
  );

  // |A| saturates at 2^70, and a negative A has |A| = ~A + 1
  assign offset_saturated = offset_r[SUM_W-1] ?
      (offset_r[SUM_W-1:OFFSET_LIMIT_W] != '1) || (offset_r[OFFSET_LIMIT_W-1:0] == '0) :
      (offset_r[SUM_W-1:OFFSET_LIMIT_W] != '0);
  assign arrival_fixed = {offset_sample_r.arrival, ECG_PERIOD_FRAC_W'(0)};

  // samples leave at least OUTPUT_SPACING clocks apart, as the detector expects
  assign emit_now = (offset_state_r == I_EMIT) && (spacing_r == '0);

  always_ff @(posedge i_clk) begin
    if (!flush_n) begin
      spacing_r <= '0;
    end else if (emit_now) begin
      spacing_r <= SPACING_W'(OUTPUT_SPACING - 1);
    end else if (spacing_r != '0) begin
      spacing_r <= spacing_r - 1'b1;
    end
  end

  // every add wider than 32 bits is made a quarter per clock, low quarter first
  assign offset_adding = offset_mul_done || offset_adding_r;
  assign offset_first = (offset_chunk_r == '0);
  assign offset_last = (offset_chunk_r == LAST_CHUNK);
  assign offset_base = {offset_sv_r, ECG_PERIOD_FRAC_W'(0)};
  assign offset_num_base = {1'b0, offset_magnitude_r, offset_low_bit_r};
  assign line_addend = (offset_state_r == I_LINE) ? relative_r : FIX_W'(line_r.period);
  assign line_sum = (offset_state_r == I_LINE) ? arrival_fixed : line_step_r;

  always_ff @(posedge i_clk) begin
    if (!flush_n) begin
      offset_state_r     <= I_IDLE;
      offset_adding_r    <= 1'b0;
      offset_chunk_r     <= '0;
      offset_carry_r     <= 1'b0;
      line_new_r         <= 1'b0;
      offset_r           <= '0;
      offset_negative_r  <= 1'b0;
      offset_magnitude_r <= '0;
      offset_low_bit_r   <= 1'b0;
      offset_addend_r    <= '0;
      offset_num_r       <= '0;
      relative_r         <= '0;
      line_r             <= '0;
      line_step_r        <= '0;
      line_update_r      <= 1'b0;
      emit_fixed_r       <= '0;
      emit_period_r      <= '0;
      emit_from_line_r   <= 1'b0;
      stamp_r            <= '0;
      fit_valid_r        <= 1'b0;
      sample_r           <= '0;
      sample_valid_r     <= 1'b0;
    end else begin
      line_update_r  <= 1'b0;
      sample_valid_r <= 1'b0;

      case (offset_state_r)
        I_IDLE: begin
          if (offset_full_r) begin
            offset_state_r <= offset_mul_start ? I_MULTIPLY : I_STEP;
          end
        end

        I_MULTIPLY: begin
          if (offset_adding) begin
            offset_adding_r <= !offset_last;
            offset_chunk_r <= offset_chunk_r + 1'b1;
            {offset_carry_r, offset_r[offset_chunk_r*SUM_CHUNK_W+:SUM_CHUNK_W]} <= sum_chunk(
                offset_base, offset_mul_product, offset_chunk_r, !offset_first && offset_carry_r
            );
            if (offset_last) begin
              offset_state_r <= I_SIGN;
            end
          end
        end

        // 2|A| + N - neg, made from ~A and a low bit when A is negative
        I_SIGN: begin
          offset_negative_r <= offset_r[SUM_W-1];
          if (offset_saturated) begin
            offset_magnitude_r <= '1;
          end else if (offset_r[SUM_W-1]) begin
            offset_magnitude_r <= ~offset_r[OFFSET_LIMIT_W-1:0];
          end else begin
            offset_magnitude_r <= offset_r[OFFSET_LIMIT_W-1:0];
          end
          offset_low_bit_r <= offset_r[SUM_W-1] && !offset_saturated;
          offset_addend_r <= (offset_r[SUM_W-1] && offset_saturated) ? offset_count_r - 1'b1 :
              offset_count_r;
          offset_state_r <= I_NUMBER;
        end

        I_NUMBER: begin
          offset_chunk_r <= offset_chunk_r + 1'b1;
          {offset_carry_r, offset_num_r[offset_chunk_r*OFFSET_CHUNK_W+:OFFSET_CHUNK_W]} <=
              {1'b0, offset_num_base[offset_chunk_r*OFFSET_CHUNK_W+:OFFSET_CHUNK_W]} +
              (offset_first ? (OFFSET_CHUNK_W + 1)'(offset_addend_r) :
                              (OFFSET_CHUNK_W + 1)'(offset_carry_r));
          if (offset_last) begin
            offset_state_r <= I_START;
          end
        end

        I_START: offset_state_r <= I_DIVIDE;

        // a negative intercept is ~q here, and its + 1 is the carry into the line
        I_DIVIDE: begin
          if (offset_done) begin
            relative_r <= offset_negative_r ? ~FIX_W'(offset_quotient) : FIX_W'(offset_quotient);
            offset_state_r <= I_LINE;
          end
        end

        I_LINE: begin
          offset_chunk_r <= offset_chunk_r + 1'b1;
          {offset_carry_r, line_step_r[offset_chunk_r*FIX_CHUNK_W+:FIX_CHUNK_W]} <= fix_chunk(
              line_sum,
              line_addend,
              offset_chunk_r,
              offset_first ? offset_negative_r : offset_carry_r
          );
          if (offset_last) begin
            line_r.valid <= 1'b1;
            line_r.index <= offset_sample_r.index;
            line_r.period <= offset_period_r;
            emit_period_r <= offset_period_r;
            emit_from_line_r <= 1'b1;
            line_new_r <= 1'b1;
            offset_state_r <= I_FINISH;
          end
        end

        // every sample without a fit of its own steps along the latest line, and one
        // without an arrival leaves on it
        I_STEP: begin
          offset_chunk_r <= offset_chunk_r + 1'b1;
          if (offset_first) begin
            emit_from_line_r <= line_r.valid && offset_sample_r.missing;
            emit_period_r    <= (line_r.valid && offset_sample_r.missing) ? line_r.period : '0;
          end
          if (line_r.valid) begin
            {offset_carry_r, line_step_r[offset_chunk_r*FIX_CHUNK_W+:FIX_CHUNK_W]} <=
                fix_chunk(line_sum, line_addend, offset_chunk_r, !offset_first && offset_carry_r);
          end
          if (offset_last) begin
            offset_state_r <= I_FINISH;
          end
        end

        I_FINISH: begin
          line_new_r <= 1'b0;
          if (line_new_r) begin
            line_r.time_fixed <= line_step_r;
            line_update_r     <= 1'b1;
          end
          if (line_r.valid) begin
            emit_fixed_r <= line_step_r;
          end
          offset_state_r <= I_ROUND;
        end

        // stamp rounded half up from 48.16
        I_ROUND: begin
          offset_chunk_r <= offset_chunk_r + 1'b1;
          {offset_carry_r, stamp_r[offset_chunk_r*STAMP_CHUNK_W+:STAMP_CHUNK_W]} <=
              {1'b0, emit_fixed_r[ECG_PERIOD_FRAC_W+offset_chunk_r*STAMP_CHUNK_W+:STAMP_CHUNK_W]} +
              (STAMP_CHUNK_W + 1)'(offset_first ? emit_fixed_r[ECG_PERIOD_FRAC_W-1] :
                                                  offset_carry_r);
          if (offset_last) begin
            offset_state_r <= I_EMIT;
          end
        end

        I_EMIT: begin
          if (emit_now) begin
            sample_valid_r <= 1'b1;
            sample_r.value <= offset_sample_r.value;
            sample_r.index <= offset_sample_r.index;
            sample_r.stamp <= emit_from_line_r ? stamp_r : offset_sample_r.arrival;
            sample_r.period <= emit_period_r;
            sample_r.missing <= offset_sample_r.missing;
            sample_r.leadoff <= offset_sample_r.leadoff;
            fit_valid_r <= (offset_count_r >= COUNT_W'(2));
            offset_state_r <= I_IDLE;
          end
        end

        default: offset_state_r <= I_IDLE;
      endcase
    end
  end

  assign o_sample       = sample_r;
  assign o_sample_valid = sample_valid_r;
  assign o_line         = line_r;
  assign o_line_update  = line_update_r;
  assign o_fit_valid    = fit_valid_r;
  assign o_fit_period   = sample_r.period;
  assign o_fit_time     = sample_r.stamp;
  assign o_fit_index    = sample_r.index;

  // assertions
`ifndef SYNTHESIS
  logic [ECG_INDEX_W-1:0] expected_index_r;
  logic seen_r;

  always_ff @(posedge i_clk) begin
    if (!flush_n) begin
      expected_index_r <= '0;
      seen_r           <= 1'b0;
    end else if (i_raw_valid) begin
      expected_index_r <= i_raw.index + 1'b1;
      seen_r           <= 1'b1;
    end
  end

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!flush_n) i_raw_valid |-> !queue_full)
  else $error("pcp_ecg_clockfit: sample arrived at a full queue");

  a_index_in_order :
  assert property (@(posedge i_clk) disable iff (!flush_n)
      i_raw_valid |-> (seen_r ? i_raw.index == expected_index_r : i_raw.index == '0))
  else $error("pcp_ecg_clockfit: sample index out of order");

  a_count_bounded :
  assert property (@(posedge i_clk) disable iff (!flush_n) count_r <= WINDOW_FULL)
  else $error("pcp_ecg_clockfit: window count above FIT_WINDOW");

  a_span_bounded :
  assert property (@(posedge i_clk) disable iff (!flush_n)
      update_state_r == U_DONE && count_r != '0 |-> dist_r < SPAN_LIMIT)
  else $error("pcp_ecg_clockfit: window spans FIT_SPAN indices");

  a_sum_u_not_positive :
  assert property (@(posedge i_clk) disable iff (!flush_n) !(sum_u_r > 0))
  else $error("pcp_ecg_clockfit: index sum above the origin");

  a_dxx_fits :
  assert property (@(posedge i_clk) disable iff (!flush_n)
      slope_start |-> slope_dxx_r != '0 && slope_dxx_r[DXX_W-1:SLOPE_DEN_W-1] == '0)
  else $error("pcp_ecg_clockfit: Dxx zero or wider than the divider");

  a_output_spacing :
  assert property (@(posedge i_clk) disable iff (!flush_n)
      sample_valid_r |=> !sample_valid_r [* OUTPUT_SPACING - 1])
  else $error("pcp_ecg_clockfit: samples closer than OUTPUT_SPACING clocks");
`endif

endmodule
