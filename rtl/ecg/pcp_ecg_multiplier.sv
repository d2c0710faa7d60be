module pcp_ecg_multiplier #(
    parameter  int unsigned A_W = 80,
    parameter  int unsigned B_W = 26,
    localparam int unsigned SW  = $clog2(B_W + 1)
) (
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  logic           i_start,
    input  logic [A_W-1:0] i_a,
    input  logic [B_W-1:0] i_b,
    input  logic [ SW-1:0] i_steps,
    output logic           o_busy,
    output logic           o_done,
    output logic [A_W-1:0] o_product
);

  localparam int unsigned CHUNKS = 4;
  localparam int unsigned CHUNK_W = A_W / CHUNKS;
  localparam int unsigned CHUNK_INDEX_W = $clog2(CHUNKS);

  typedef enum logic [1:0] {
    MUL_IDLE,
    MUL_STEP,
    MUL_RESOLVE
  } mul_state_e;

  mul_state_e state_r, state_nxt;
  logic done_r, done_nxt;
  logic [SW-1:0] steps_r, steps_nxt;
  logic [A_W-1:0] a_r, a_nxt;
  logic [B_W-1:0] b_r, b_nxt;
  logic [A_W-1:0] sum_r, sum_nxt;
  logic [A_W-1:0] carry_r, carry_nxt;
  logic chunk_carry_r, chunk_carry_nxt;
  logic [CHUNK_INDEX_W-1:0] chunk_r, chunk_nxt;
  logic [  A_W-1:0] shifted_sum;
  logic [  A_W-1:0] shifted_carry;
  logic [  A_W-1:0] addend;
  logic [  A_W-2:0] majority;
  logic [CHUNK_W:0] chunk_total;

  // one multiplier bit per clock, most significant first, kept modulo 2^A_W
  // The accumulator stays in carry-save form while the bits go in, so that a step is
  // one full adder deep. Sum and carry are then added a quarter per clock.
  assign shifted_sum = {sum_r[A_W-2:0], 1'b0};
  assign shifted_carry = {carry_r[A_W-2:0], 1'b0};
  assign addend = b_r[B_W-1] ? a_r : '0;
  assign majority = (shifted_sum[A_W-2:0] & shifted_carry[A_W-2:0]) |
      (shifted_sum[A_W-2:0] & addend[A_W-2:0]) | (shifted_carry[A_W-2:0] & addend[A_W-2:0]);
  assign chunk_total = {1'b0, sum_r[chunk_r*CHUNK_W+:CHUNK_W]} +
      {1'b0, carry_r[chunk_r*CHUNK_W+:CHUNK_W]} + (CHUNK_W + 1)'(chunk_carry_r);

  always_comb begin
    state_nxt       = state_r;
    done_nxt        = 1'b0;
    steps_nxt       = steps_r;
    a_nxt           = a_r;
    b_nxt           = b_r;
    sum_nxt         = sum_r;
    carry_nxt       = carry_r;
    chunk_carry_nxt = chunk_carry_r;
    chunk_nxt       = chunk_r;
    unique case (state_r)
      MUL_IDLE: begin
        if (i_start) begin
          state_nxt       = (i_steps != '0) ? MUL_STEP : MUL_RESOLVE;
          steps_nxt       = i_steps;
          a_nxt           = i_a;
          b_nxt           = i_b << (SW'(B_W) - i_steps);
          sum_nxt         = '0;
          carry_nxt       = '0;
          chunk_carry_nxt = 1'b0;
          chunk_nxt       = '0;
        end
      end

      MUL_STEP: begin
        sum_nxt   = shifted_sum ^ shifted_carry ^ addend;
        carry_nxt = {majority, 1'b0};
        b_nxt     = {b_r[B_W-2:0], 1'b0};
        steps_nxt = steps_r - 1'b1;
        if (steps_r == SW'(1)) begin
          state_nxt = MUL_RESOLVE;
        end
      end

      MUL_RESOLVE: begin
        {chunk_carry_nxt, sum_nxt[chunk_r*CHUNK_W+:CHUNK_W]} = chunk_total;
        chunk_nxt = chunk_r + 1'b1;
        if (chunk_r == CHUNK_INDEX_W'(CHUNKS - 1)) begin
          done_nxt  = 1'b1;
          state_nxt = MUL_IDLE;
        end
      end

      default: state_nxt = MUL_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= MUL_IDLE;
      done_r        <= 1'b0;
      steps_r       <= '0;
      a_r           <= '0;
      b_r           <= '0;
      sum_r         <= '0;
      carry_r       <= '0;
      chunk_carry_r <= 1'b0;
      chunk_r       <= '0;
    end else begin
      state_r       <= state_nxt;
      done_r        <= done_nxt;
      steps_r       <= steps_nxt;
      a_r           <= a_nxt;
      b_r           <= b_nxt;
      sum_r         <= sum_nxt;
      carry_r       <= carry_nxt;
      chunk_carry_r <= chunk_carry_nxt;
      chunk_r       <= chunk_nxt;
    end
  end

  assign o_busy    = (state_r != MUL_IDLE);
  assign o_done    = done_r;
  assign o_product = sum_r;

  // assertions
  if (A_W < 2 || B_W < 2 || A_W % CHUNKS != 0) begin : g_bad_width
    $error("pcp_ecg_multiplier: A_W and B_W must be at least 2 and A_W a multiple of 4");
  end

  a_no_start_when_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy)
  else $error("pcp_ecg_multiplier: start while busy");

  a_steps_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> i_steps <= SW'(B_W))
  else $error("pcp_ecg_multiplier: more steps than multiplier bits");

  a_high_bits_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start && i_steps < SW'(B_W) |-> (i_b >> i_steps) == '0)
  else $error("pcp_ecg_multiplier: multiplier wider than its steps");

endmodule
