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

  logic busy_r, busy_nxt;
  logic done_r, done_nxt;
  logic [SW-1:0] steps_r, steps_nxt;
  logic [A_W-1:0] a_r, a_nxt;
  logic [B_W-1:0] b_r, b_nxt;
  logic [A_W-1:0] acc_r, acc_nxt;

  // one multiplier bit per clock, most significant first, kept modulo 2^A_W
  always_comb begin
    busy_nxt  = busy_r;
    done_nxt  = 1'b0;
    steps_nxt = steps_r;
    a_nxt     = a_r;
    b_nxt     = b_r;
    acc_nxt   = acc_r;
    if (busy_r) begin
      acc_nxt   = {acc_r[A_W-2:0], 1'b0} + (b_r[B_W-1] ? a_r : '0);
      b_nxt     = {b_r[B_W-2:0], 1'b0};
      steps_nxt = steps_r - 1'b1;
      if (steps_r == SW'(1)) begin
        busy_nxt = 1'b0;
        done_nxt = 1'b1;
      end
    end else if (i_start) begin
      busy_nxt  = (i_steps != '0);
      done_nxt  = (i_steps == '0);
      steps_nxt = i_steps;
      a_nxt     = i_a;
      b_nxt     = i_b << (SW'(B_W) - i_steps);
      acc_nxt   = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= 1'b0;
      done_r  <= 1'b0;
      steps_r <= '0;
      a_r     <= '0;
      b_r     <= '0;
      acc_r   <= '0;
    end else begin
      busy_r  <= busy_nxt;
      done_r  <= done_nxt;
      steps_r <= steps_nxt;
      a_r     <= a_nxt;
      b_r     <= b_nxt;
      acc_r   <= acc_nxt;
    end
  end

  assign o_busy    = busy_r;
  assign o_done    = done_r;
  assign o_product = acc_r;

  // assertions
  if (A_W < 2 || B_W < 2) begin : g_bad_width
    $error("pcp_ecg_multiplier: A_W and B_W must be at least 2");
  end

  a_no_start_when_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r)
  else $error("pcp_ecg_multiplier: start while busy");

  a_steps_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> i_steps <= SW'(B_W))
  else $error("pcp_ecg_multiplier: more steps than multiplier bits");

  a_high_bits_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start && i_steps < SW'(B_W) |-> (i_b >> i_steps) == '0)
  else $error("pcp_ecg_multiplier: multiplier wider than its steps");

endmodule
