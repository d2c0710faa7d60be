module pcp_ecg_fit_window
  import pcp_pkg::*;
  import pcp_ecg_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  ecg_raw_t i_queue_head,
    input  logic     i_queue_empty,
    output logic     o_queue_pop,

    // window sums of the newest sample, towards the moments
    output logic                   o_valid,
    input  logic                   i_release,
    output ecg_raw_t               o_sample,
    output logic     [COUNT_W-1:0] o_count,
    output logic     [   SU_W-1:0] o_neg_u,
    output logic     [  SUU_W-1:0] o_sum_uu,
    output logic     [  SUM_W-1:0] o_sum_uy,
    output logic     [  SUM_W-1:0] o_sum_y,
    output logic     [  SUM_W-1:0] o_newest
);

  localparam logic [COUNT_W-1:0] WINDOW_FULL = COUNT_W'(FIT_WINDOW);
  localparam logic [DIST_W:0] SPAN_LIMIT = (DIST_W + 1)'(FIT_SPAN);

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

  // the busy output of the multiplier repeats what the states know
  /* verilator lint_off UNUSEDSIGNAL */
  logic update_mul_busy;
  /* verilator lint_on UNUSEDSIGNAL */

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

  // removal multiplier
  logic update_mul_start;
  logic [SUM_W-1:0] update_mul_a;
  logic update_mul_done;
  logic [SUM_W-1:0] update_mul_product;

  // towards the moments
  logic moment_full_r;
  ecg_raw_t moment_sample_r;
  logic [COUNT_W-1:0] moment_count_r;
  logic [SU_W-1:0] moment_neg_u_r;
  logic [SUU_W-1:0] moment_sum_uu_r;
  logic [SUM_W-1:0] moment_sum_uy_r;
  logic [SUM_W-1:0] moment_sum_y_r;
  logic [SUM_W-1:0] moment_newest_r;

  assign update_neg_u = SU_W'(-sum_u_r);
  assign o_queue_pop  = (update_state_r == U_IDLE) && !i_queue_empty;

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

  // the slots stay idle in reset, since the update state is unknown until the
  // first clock of reset and could start an access of the macro
  pcp_ram_1p #(
      .DEPTH(FIT_WINDOW),
      .WIDTH(SLOT_WIDTH)
  ) u_slots (
      .i_clk  (i_clk),
      .i_en   (ram_en && i_rst_n),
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
      .i_rst_n  (i_rst_n),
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
    if (!i_rst_n) begin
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
      if (i_release) begin
        moment_full_r <= 1'b0;
      end

      case (update_state_r)
        U_IDLE: begin
          rebase_term_r <= SUU_W'({update_neg_u, 1'b0}) + SUU_W'(count_r);
          if (!i_queue_empty) begin
            update_sample_r <= i_queue_head;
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

  assign o_valid  = moment_full_r;
  assign o_sample = moment_sample_r;
  assign o_count  = moment_count_r;
  assign o_neg_u  = moment_neg_u_r;
  assign o_sum_uu = moment_sum_uu_r;
  assign o_sum_uy = moment_sum_uy_r;
  assign o_sum_y  = moment_sum_y_r;
  assign o_newest = moment_newest_r;

  // assertions
  a_count_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= WINDOW_FULL)
  else $error("pcp_ecg_fit_window: window count above FIT_WINDOW");

  a_span_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      update_state_r == U_DONE && count_r != '0 |-> dist_r < SPAN_LIMIT)
  else $error("pcp_ecg_fit_window: window spans FIT_SPAN indices");

  a_sum_u_not_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(sum_u_r > 0))
  else $error("pcp_ecg_fit_window: index sum above the origin");

endmodule
