module pcp_divider #(
    parameter int unsigned NUM_W = 16,
    parameter int unsigned DEN_W = 16,
    parameter int unsigned QUOTIENT_W = NUM_W,
    parameter bit SPLIT_STEP = 1'b0,
    localparam int unsigned CW = $clog2(NUM_W + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_start,
    input  logic [NUM_W-1:0] i_num,
    input  logic [DEN_W-1:0] i_den,
    output logic             o_busy,
    output logic             o_done,
    output logic [NUM_W-1:0] o_quotient,
    output logic [DEN_W-1:0] o_remainder,
    output logic             o_div_zero
);

  localparam int unsigned SUM_W = DEN_W + 2;
  localparam int unsigned BLOCK_W = 12;
  localparam int unsigned BLOCKS = (SUM_W + BLOCK_W - 1) / BLOCK_W;
  localparam int unsigned PAD_W = BLOCKS * BLOCK_W;

  logic busy_q, busy_nxt;
  logic second_q, second_nxt;
  logic fix_q, fix_nxt;
  logic done_q, done_nxt;
  logic div_zero_q, div_zero_nxt;
  logic [CW-1:0] steps_q, steps_nxt;
  logic [NUM_W-1:0] quo_q, quo_nxt;  // numerator bits shift out, quotient bits in
  logic [DEN_W:0] rem_q, rem_nxt;  // signed partial remainder
  logic [DEN_W-1:0] den_q, den_nxt;

  logic rem_negative;
  logic [SUM_W-1:0] shifted;
  logic [SUM_W-1:0] operand;
  logic [PAD_W-1:0] shifted_pad;
  logic [PAD_W-1:0] operand_pad;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BLOCKS:0] carry;
  logic [PAD_W-1:0] sum_pad;
  /* verilator lint_on UNUSEDSIGNAL */
  // the partial remainder always fits DEN_W + 1 bits, so the top bit only
  // repeats the sign
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SUM_W-1:0] sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DEN_W:0] fixed_rem;
  logic [DEN_W:0] num_high;

  // Non-restoring steps: a negative partial remainder adds the divisor back
  // in the next step instead of being restored in this one, so no select
  // follows the adder. Each new partial remainder equals the restoring trial
  // difference, so its sign gives the same quotient bit, and one last clock
  // adds the divisor to a negative remainder.
  assign rem_negative = rem_q[DEN_W];
  // With SPLIT_STEP the last correction uses the same adder over two clocks, on
  // the remainder unshifted. The operand and carry in of a negative remainder
  // are already the divisor and zero.
  assign shifted = (SPLIT_STEP && fix_q) ? {rem_q[DEN_W], rem_q} : {rem_q, quo_q[NUM_W-1]};
  assign operand = rem_negative ? {2'b00, den_q} : ~{2'b00, den_q};

  // carry select in blocks of BLOCK_W bits, so the longest chain is one
  // block's ripple and a select per block
  assign shifted_pad = PAD_W'(shifted);
  assign operand_pad = PAD_W'(operand);
  assign carry[0] = !rem_negative;

  for (genvar block = 0; block < BLOCKS; block++) begin : g_block
    logic [BLOCK_W:0] sum_c0;
    logic [BLOCK_W:0] sum_c1;
    logic [BLOCK_W:0] pick_c0;
    logic [BLOCK_W:0] pick_c1;

    assign sum_c0 = {1'b0, shifted_pad[block*BLOCK_W+:BLOCK_W]} +
        {1'b0, operand_pad[block*BLOCK_W+:BLOCK_W]};
    assign sum_c1 = {1'b0, shifted_pad[block*BLOCK_W+:BLOCK_W]} +
        {1'b0, operand_pad[block*BLOCK_W+:BLOCK_W]} + (BLOCK_W + 1)'(1);

    // With SPLIT_STEP the block sums are registered in the first clock of a step
    // and the carries pick them in the second. The operands hold over both clocks.
    if (SPLIT_STEP) begin : g_split
      logic [BLOCK_W:0] sum_c0_q;
      logic [BLOCK_W:0] sum_c1_q;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          sum_c0_q <= '0;
          sum_c1_q <= '0;
        end else begin
          sum_c0_q <= sum_c0;
          sum_c1_q <= sum_c1;
        end
      end

      assign pick_c0 = sum_c0_q;
      assign pick_c1 = sum_c1_q;
    end else begin : g_direct
      assign pick_c0 = sum_c0;
      assign pick_c1 = sum_c1;
    end

    assign sum_pad[block*BLOCK_W+:BLOCK_W] = carry[block] ? pick_c1[BLOCK_W-1:0] : pick_c0[BLOCK_W-1:0];
    assign carry[block+1] = carry[block] ? pick_c1[BLOCK_W] : pick_c0[BLOCK_W];
  end

  assign sum = sum_pad[SUM_W-1:0];

  assign fixed_rem = SPLIT_STEP ? sum[DEN_W:0] : rem_q + {1'b0, den_q};

  // numerator bits above a short quotient
  if (QUOTIENT_W < NUM_W) begin : g_short
    assign num_high = (DEN_W + 1)'(i_num[NUM_W-1:QUOTIENT_W]);
  end else begin : g_full
    assign num_high = '0;
  end

  always_comb begin
    busy_nxt     = busy_q;
    second_nxt   = 1'b0;
    fix_nxt      = 1'b0;
    done_nxt     = 1'b0;
    div_zero_nxt = div_zero_q;
    steps_nxt    = steps_q;
    quo_nxt      = quo_q;
    rem_nxt      = rem_q;
    den_nxt      = den_q;
    if (fix_q && SPLIT_STEP && !second_q) begin
      fix_nxt    = 1'b1;
      second_nxt = 1'b1;
    end else if (fix_q) begin
      if (rem_negative) begin
        rem_nxt = fixed_rem;
      end
      busy_nxt = 1'b0;
      done_nxt = 1'b1;
    end else if (busy_q && SPLIT_STEP && !second_q) begin
      second_nxt = 1'b1;
    end else if (busy_q) begin
      // a zero divisor keeps the remainder positive, as the restoring steps did
      rem_nxt   = {sum[DEN_W] && !div_zero_q, sum[DEN_W-1:0]};
      quo_nxt   = {quo_q[NUM_W-2:0], !sum[SUM_W-1]};
      steps_nxt = steps_q - 1'b1;
      if (steps_q == CW'(1)) begin
        fix_nxt = 1'b1;
      end
    end else if (i_start) begin
      // A zero divisor gives an all-ones quotient and i_num cut to DEN_W bits as
      // remainder. With a short quotient the bits of i_num above QUOTIENT_W, which
      // the caller keeps below the divisor, are the first partial remainder.
      busy_nxt     = 1'b1;
      div_zero_nxt = (i_den == '0);
      steps_nxt    = CW'(QUOTIENT_W);
      quo_nxt      = i_num << (NUM_W - QUOTIENT_W);
      rem_nxt      = num_high;
      den_nxt      = i_den;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_q     <= 1'b0;
      second_q   <= 1'b0;
      fix_q      <= 1'b0;
      done_q     <= 1'b0;
      div_zero_q <= 1'b0;
      steps_q    <= '0;
      quo_q      <= '0;
      rem_q      <= '0;
      den_q      <= '0;
    end else begin
      busy_q     <= busy_nxt;
      second_q   <= second_nxt;
      fix_q      <= fix_nxt;
      done_q     <= done_nxt;
      div_zero_q <= div_zero_nxt;
      steps_q    <= steps_nxt;
      quo_q      <= quo_nxt;
      rem_q      <= rem_nxt;
      den_q      <= den_nxt;
    end
  end

  assign o_busy      = busy_q;
  assign o_done      = done_q;
  assign o_quotient  = quo_q;
  assign o_remainder = rem_q[DEN_W-1:0];
  assign o_div_zero  = div_zero_q;

  // assertions
  if (NUM_W < 2 || DEN_W < 1) begin : g_bad_width
    $error("pcp_divider: NUM_W must be at least 2 and DEN_W at least 1");
  end
  if (QUOTIENT_W < 1 || QUOTIENT_W > NUM_W || NUM_W - QUOTIENT_W > DEN_W) begin : g_bad_quotient
    $error("pcp_divider: QUOTIENT_W must be 1 to NUM_W and leave at most DEN_W bits above it");
  end

  a_no_start_when_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy)
  else $error("pcp_divider: start while busy");

  a_short_quotient :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_start && QUOTIENT_W < NUM_W |-> i_den != '0 && num_high < {1'b0, i_den})
  else $error("pcp_divider: quotient wider than QUOTIENT_W");

  a_done_one_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done)
  else $error("pcp_divider: done longer than one clock");

  a_rem_below_den :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done && !o_div_zero |->
                   (o_remainder < den_q))
  else $error("pcp_divider: remainder not below the divisor");

endmodule
