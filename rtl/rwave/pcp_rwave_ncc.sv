module pcp_rwave_ncc
  import pcp_pkg::*;
  import pcp_rwave_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_restart,
    input  logic                                i_band_valid,
    input  value_t                              i_band,
    input  logic                                i_learn_clear,
    input  logic                                i_learn_add,
    input  logic                                i_learn_negate,
    input  logic                                i_learn_close,
    output logic                                o_done,
    output logic signed [          CROSS_W-1:0] o_cross,
    output logic        [  WINDOW_ENERGY_W-1:0] o_energy,
    output value_t                              o_lead,
    output logic                                o_template_done,
    output logic        [TEMPLATE_ENERGY_W-1:0] o_template_energy,
    output logic                                o_busy
);

  localparam int STEP_W = 7;
  localparam int SHIFT_W = 5;
  localparam int MUL_W = 2 * VALUE_W;
  localparam int DIGIT_W = VALUE_W / 3;
  localparam int PART_W = VALUE_W + DIGIT_W + 1;
  localparam int PAIR_W = PART_W + DIGIT_W;
  localparam int HALF_W = VALUE_W / 2;
  localparam int QUARTER_W = HALF_W + DIGIT_W + 2;
  localparam int SUM_W = MUL_W + 8;
  localparam int SUM_HALF_W = SUM_W / 2;
  localparam int ENERGY_HALF_W = WINDOW_ENERGY_W / 2;
  localparam logic [STEP_W-1:0] STEP_SQUARE_NEW = STEP_W'(0);
  localparam logic [STEP_W-1:0] STEP_SQUARE_OLD = STEP_W'(1);
  localparam logic [STEP_W-1:0] STEP_CROSS_FIRST = STEP_W'(2);
  localparam logic [STEP_W-1:0] STEP_CROSS_LAST = STEP_W'(NCC_TAPS + 1);

  typedef enum logic [1:0] {
    MODE_IDLE,
    MODE_SAMPLE,
    MODE_TEMPLATE
  } mode_t;

  typedef enum logic [1:0] {
    KIND_SQUARE_NEW,
    KIND_SQUARE_OLD,
    KIND_CROSS,
    KIND_TEMPLATE
  } kind_t;

  value_t line_r[LINE_LEN];
  logic signed [TEMPLATE_SUM_W-1:0] learn_sum_r[NCC_TAPS];
  logic [SHIFT_W-1:0] template_shift_r;
  logic [ENERGY_HALF_W-1:0] energy_low_r, energy_high_r;
  logic [WINDOW_ENERGY_W-1:0] energy_r;
  logic signed [CROSS_W-1:0] cross_r;
  logic [TEMPLATE_ENERGY_W-1:0] template_energy_r;
  mode_t mode_r;
  logic [STEP_W-1:0] step_r;
  logic done_r;
  logic template_done_r;
  logic shift_pending_r;

  // multiplier pipeline: operands, quarter products, partial products, product,
  // split sums
  logic op_valid_r, op_last_r;
  kind_t op_kind_r;
  logic signed [VALUE_W-1:0] op_a_r;
  logic signed [VALUE_W-1:0] op_b_r;
  logic quarter_valid_r, quarter_last_r;
  kind_t quarter_kind_r;
  logic signed [QUARTER_W-1:0] quarter_r[3][2];
  logic signed [HALF_W:0] op_a_low, op_a_high;
  logic signed [DIGIT_W:0] digit[3];
  logic part_valid_r, part_last_r;
  kind_t part_kind_r;
  logic signed [PART_W-1:0] part_low_r, part_mid_r;
  logic signed [PART_W-2:0] part_high_r;
  logic pair_valid_r, pair_last_r;
  kind_t pair_kind_r;
  logic signed [PAIR_W-1:0] pair_r;
  logic signed [PART_W-2:0] pair_high_r;
  logic prod_valid_r, prod_last_r;
  kind_t prod_kind_r;
  logic signed [MUL_W-1:0] prod_r;
  logic low_valid_r, low_last_r;
  kind_t low_kind_r;
  logic [SUM_HALF_W-1:0] sum_low_r, sum_high_r;
  logic [SUM_HALF_W-1:0] high_part_r;
  logic carry_r;
  logic [ENERGY_HALF_W:0] energy_low_sum;
  logic [SUM_HALF_W:0] sum_low_sum;
  logic [WINDOW_ENERGY_W-1:0] energy_term;
  logic [SUM_W-1:0] sum_term;
  logic [SUM_W-1:0] sum_total;

  logic [TEMPLATE_SUM_W-1:0] magnitude_or;
  logic [SHIFT_W-1:0] shift_nxt;
  logic signed [TEMPLATE_W-1:0] tap_template;
  logic [STEP_W-1:0] tap_select;
  logic signed [TEMPLATE_SUM_W-1:0] tap_sum;
  value_t tap_line;
  logic [STEP_W-1:0] tap_index;
  logic issue_last;


  // template scale, so the largest tap fits 16 bits
  always_comb begin
    magnitude_or = '0;
    for (int i = 0; i < NCC_TAPS; i++) begin
      magnitude_or |= learn_sum_r[i][TEMPLATE_SUM_W-1] ? TEMPLATE_SUM_W'(-learn_sum_r[i]) :
          TEMPLATE_SUM_W'(learn_sum_r[i]);
    end
    shift_nxt = '0;
    for (int b = TEMPLATE_W; b < TEMPLATE_SUM_W; b++) begin
      if (magnitude_or[b-1]) shift_nxt = SHIFT_W'(b - (TEMPLATE_W - 1));
    end
  end

  assign tap_index  = step_r - STEP_CROSS_FIRST;
  // template tap and band sample of this step; the loops keep every read inside the arrays
  assign tap_select = (mode_r == MODE_TEMPLATE) ? step_r : tap_index;
  always_comb begin
    tap_sum  = '0;
    tap_line = '0;
    for (int i = 0; i < NCC_TAPS; i++) begin
      if (tap_select == STEP_W'(i)) begin
        tap_sum  = learn_sum_r[i];
        tap_line = line_r[NCC_TAPS-1-i];
      end
    end
  end
  assign tap_template = TEMPLATE_W'(tap_sum >>> template_shift_r);
  assign issue_last = (mode_r == MODE_SAMPLE) ? (step_r == STEP_CROSS_LAST) :
      (step_r == STEP_W'(NCC_TAPS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      for (int i = 0; i < LINE_LEN; i++) line_r[i] <= '0;
      for (int i = 0; i < NCC_TAPS; i++) learn_sum_r[i] <= '0;
      template_shift_r  <= '0;
      energy_low_r      <= '0;
      energy_high_r     <= '0;
      cross_r           <= '0;
      template_energy_r <= '0;
      mode_r            <= MODE_IDLE;
      step_r            <= '0;
      done_r            <= 1'b0;
      template_done_r   <= 1'b0;
      shift_pending_r   <= 1'b0;
      op_valid_r        <= 1'b0;
      op_last_r         <= 1'b0;
      op_kind_r         <= KIND_CROSS;
      op_a_r            <= '0;
      op_b_r            <= '0;
      quarter_valid_r   <= 1'b0;
      quarter_last_r    <= 1'b0;
      quarter_kind_r    <= KIND_CROSS;
      for (int d = 0; d < 3; d++) for (int h = 0; h < 2; h++) quarter_r[d][h] <= '0;
      part_valid_r <= 1'b0;
      part_last_r  <= 1'b0;
      part_kind_r  <= KIND_CROSS;
      part_low_r   <= '0;
      part_mid_r   <= '0;
      part_high_r  <= '0;
      pair_valid_r <= 1'b0;
      pair_last_r  <= 1'b0;
      pair_kind_r  <= KIND_CROSS;
      pair_r       <= '0;
      pair_high_r  <= '0;
      prod_valid_r <= 1'b0;
      prod_last_r  <= 1'b0;
      prod_kind_r  <= KIND_CROSS;
      prod_r       <= '0;
      low_valid_r  <= 1'b0;
      low_last_r   <= 1'b0;
      low_kind_r   <= KIND_CROSS;
      sum_low_r    <= '0;
      sum_high_r   <= '0;
      high_part_r  <= '0;
      carry_r      <= 1'b0;
    end else begin
      done_r          <= 1'b0;
      template_done_r <= 1'b0;
      shift_pending_r <= 1'b0;

      // band sample in
      if (i_band_valid) begin
        line_r[0] <= i_band;
        for (int i = 1; i < LINE_LEN; i++) line_r[i] <= line_r[i-1];
        mode_r     <= MODE_SAMPLE;
        step_r     <= '0;
        sum_low_r  <= '0;
        sum_high_r <= '0;
      end

      // template learning
      if (i_learn_clear) begin
        for (int i = 0; i < NCC_TAPS; i++) learn_sum_r[i] <= '0;
        template_shift_r <= '0;
      end else if (i_learn_add) begin
        for (int i = 0; i < NCC_TAPS; i++) begin
          learn_sum_r[i] <= i_learn_negate ?
              learn_sum_r[i] - TEMPLATE_SUM_W'(line_r[SEARCH_HOLD+NCC_TAPS-1-i]) :
              learn_sum_r[i] + TEMPLATE_SUM_W'(line_r[SEARCH_HOLD+NCC_TAPS-1-i]);
        end
      end
      if (i_learn_close) begin
        shift_pending_r <= 1'b1;
      end
      if (shift_pending_r) begin
        template_shift_r <= shift_nxt;
        mode_r           <= MODE_TEMPLATE;
        step_r           <= '0;
        sum_low_r        <= '0;
        sum_high_r       <= '0;
      end

      // operands
      op_valid_r <= 1'b0;
      op_last_r  <= 1'b0;
      if (mode_r == MODE_SAMPLE) begin
        op_valid_r <= 1'b1;
        op_last_r  <= issue_last;
        case (step_r)
          STEP_SQUARE_NEW: begin
            op_kind_r <= KIND_SQUARE_NEW;
            op_a_r    <= line_r[0];
            op_b_r    <= line_r[0];
          end
          STEP_SQUARE_OLD: begin
            op_kind_r <= KIND_SQUARE_OLD;
            op_a_r    <= line_r[NCC_TAPS];
            op_b_r    <= line_r[NCC_TAPS];
          end
          default: begin
            op_kind_r <= KIND_CROSS;
            op_a_r    <= tap_line;
            op_b_r    <= VALUE_W'(tap_template);
          end
        endcase
        step_r <= step_r + 1'b1;
        if (issue_last) mode_r <= MODE_IDLE;
      end else if (mode_r == MODE_TEMPLATE) begin
        op_valid_r <= 1'b1;
        op_last_r  <= issue_last;
        op_kind_r  <= KIND_TEMPLATE;
        op_a_r     <= VALUE_W'(tap_template);
        op_b_r     <= VALUE_W'(tap_template);
        step_r     <= step_r + 1'b1;
        if (issue_last) mode_r <= MODE_IDLE;
      end

      // Partial products on three 8-bit digits, the top one signed, each formed on
      // the two halves of the other operand and joined a clock later. The whole
      // 24 by 8 bit product missed the clock inside pcp_top.
      quarter_valid_r <= op_valid_r;
      quarter_last_r  <= op_last_r;
      quarter_kind_r  <= op_kind_r;
      for (int d = 0; d < 3; d++) begin
        quarter_r[d][0] <= op_a_low * digit[d];
        quarter_r[d][1] <= op_a_high * digit[d];
      end

      part_valid_r <= quarter_valid_r;
      part_last_r  <= quarter_last_r;
      part_kind_r  <= quarter_kind_r;
      part_low_r   <= PART_W'(quarter_r[0][0]) + (PART_W'(quarter_r[0][1]) <<< HALF_W);
      part_mid_r   <= PART_W'(quarter_r[1][0]) + (PART_W'(quarter_r[1][1]) <<< HALF_W);
      part_high_r  <= (PART_W - 1)'(quarter_r[2][0]) + ((PART_W - 1)'(quarter_r[2][1]) <<< HALF_W);

      pair_valid_r <= part_valid_r;
      pair_last_r  <= part_last_r;
      pair_kind_r  <= part_kind_r;
      pair_r       <= PAIR_W'(part_low_r) + (PAIR_W'(part_mid_r) <<< DIGIT_W);
      pair_high_r  <= part_high_r;

      prod_valid_r <= pair_valid_r;
      prod_last_r  <= pair_last_r;
      prod_kind_r  <= pair_kind_r;
      prod_r       <= MUL_W'(pair_r) + (MUL_W'(pair_high_r) <<< (2 * DIGIT_W));

      // sums in two halves, each low carry added to the high half a clock later; the
      // new square adds to the energy and the one leaving the window subtracts
      low_valid_r  <= prod_valid_r;
      low_last_r   <= prod_last_r;
      low_kind_r   <= prod_kind_r;
      if (prod_valid_r) begin
        if (prod_kind_r == KIND_SQUARE_NEW || prod_kind_r == KIND_SQUARE_OLD) begin
          energy_low_r <= energy_low_sum[ENERGY_HALF_W-1:0];
          carry_r      <= energy_low_sum[ENERGY_HALF_W];
          high_part_r  <= SUM_HALF_W'(energy_term[WINDOW_ENERGY_W-1:ENERGY_HALF_W]);
        end else begin
          sum_low_r   <= sum_low_sum[SUM_HALF_W-1:0];
          carry_r     <= sum_low_sum[SUM_HALF_W];
          high_part_r <= sum_term[SUM_W-1:SUM_HALF_W];
        end
      end
      if (low_valid_r) begin
        if (low_kind_r == KIND_SQUARE_NEW || low_kind_r == KIND_SQUARE_OLD) begin
          energy_high_r <= energy_high_r + ENERGY_HALF_W'(high_part_r) + ENERGY_HALF_W'(carry_r);
        end else begin
          sum_high_r <= sum_total[SUM_W-1:SUM_HALF_W];
        end
        if (low_last_r) begin
          if (low_kind_r == KIND_TEMPLATE) begin
            template_energy_r <= TEMPLATE_ENERGY_W'(sum_total);
            template_done_r   <= 1'b1;
          end else begin
            cross_r <= CROSS_W'(sum_total);
            done_r  <= 1'b1;
          end
        end
      end
    end
  end

  assign op_a_low = signed'({1'b0, op_a_r[HALF_W-1:0]});
  assign op_a_high = (HALF_W + 1)'(signed'(op_a_r[VALUE_W-1:HALF_W]));
  assign digit[0] = signed'({1'b0, op_b_r[DIGIT_W-1:0]});
  assign digit[1] = signed'({1'b0, op_b_r[2*DIGIT_W-1:DIGIT_W]});
  assign digit[2] = (DIGIT_W + 1)'(signed'(op_b_r[VALUE_W-1:2*DIGIT_W]));

  // the leaving square enters as its complement with a carry in
  assign energy_term = (prod_kind_r == KIND_SQUARE_OLD) ? ~WINDOW_ENERGY_W'(unsigned'(prod_r)) :
      WINDOW_ENERGY_W'(unsigned'(prod_r));
  assign energy_low_sum = energy_low_r + energy_term[ENERGY_HALF_W-1:0] +
      (ENERGY_HALF_W + 1)'(prod_kind_r == KIND_SQUARE_OLD);
  assign sum_term = SUM_W'(prod_r);
  assign sum_low_sum = sum_low_r + sum_term[SUM_HALF_W-1:0];
  assign sum_total = {sum_high_r + high_part_r + SUM_HALF_W'(carry_r), sum_low_r};
  assign energy_r = {energy_high_r, energy_low_r};

  assign o_done = done_r;
  assign o_cross = cross_r;
  assign o_energy = energy_r;
  assign o_lead = line_r[PEAK_LEAD];
  assign o_template_done = template_done_r;
  assign o_template_energy = template_energy_r;
  assign o_busy = (mode_r != MODE_IDLE) || op_valid_r || part_valid_r || pair_valid_r ||
      prod_valid_r || low_valid_r || shift_pending_r;

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_restart) i_band_valid |-> !o_busy)
  else $error("pcp_rwave_ncc: band sample while busy");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_restart)
      (i_learn_add || i_learn_close) |-> !o_busy && !i_band_valid)
  else $error("pcp_rwave_ncc: learning step while busy");

endmodule
