module tb_pcp_divider #(
    parameter int unsigned NUM_W = 16,
    parameter int unsigned DEN_W = 11,
    parameter int unsigned N_DIVS = 400,
    parameter int unsigned QUOTIENT_W = NUM_W,
    parameter bit SPLIT_STEP = 1'b0
);
  import pcp_tb_pkg::*;

  localparam int unsigned STEP_CLOCKS = SPLIT_STEP ? 2 : 1;

  logic clk, rst_n;
  logic start, busy, done, div_zero;
  logic [NUM_W-1:0] num, quo;
  logic [DEN_W-1:0] den, rem;

  pcp_tb_clk #(
      .MAX_CYCLES((N_DIVS + 20) * (STEP_CLOCKS * QUOTIENT_W + 8))
  ) u_clk (
      .o_clk  (clk),
      .o_rst_n(rst_n)
  );

  pcp_divider #(
      .NUM_W(NUM_W),
      .DEN_W(DEN_W),
      .QUOTIENT_W(QUOTIENT_W),
      .SPLIT_STEP(SPLIT_STEP)
  ) dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_start    (start),
      .i_num      (num),
      .i_den      (den),
      .o_busy     (busy),
      .o_done     (done),
      .o_quotient (quo),
      .o_remainder(rem),
      .o_div_zero (div_zero)
  );

  task automatic divide(input logic [NUM_W-1:0] n, input logic [DEN_W-1:0] d);
    int unsigned latency = 0;
    logic [NUM_W-1:0] exp_q;
    logic [DEN_W-1:0] exp_r;
    @(negedge clk);
    check(!busy, "idle before start");
    start = 1'b1;
    num   = n;
    den   = d;
    @(negedge clk);
    start = 1'b0;
    num   = 'x;
    den   = 'x;
    while (!done) begin
      check(busy, "busy until done");
      latency++;
      @(negedge clk);
    end
    check(latency == STEP_CLOCKS * (QUOTIENT_W + 1), $sformatf("latency %0d", latency));
    if (d == 0) begin
      exp_q = '1;
      exp_r = DEN_W'(n);
    end else begin
      exp_q = NUM_W'(n / d);
      exp_r = DEN_W'(n % d);
    end
    check(div_zero == (d == 0), "div_zero flag");
    check(quo == exp_q && rem == exp_r, $sformatf(
          "%0d / %0d: got %0d r %0d, expected %0d r %0d", n, d, quo, rem, exp_q, exp_r));
    check(!busy, "not busy at done");
    @(negedge clk);
    check(!done, "done is one pulse");
    check(quo == exp_q && rem == exp_r, "results hold after done");
  endtask

  initial begin
    start = 1'b0;
    num   = '0;
    den   = '0;
    @(posedge rst_n);
    @(negedge clk);
    check(!busy && !done && !div_zero && quo == '0 && rem == '0, "values after reset");
    if (QUOTIENT_W == NUM_W) begin
      divide('0, '0);
      divide('1, '0);
      divide(NUM_W'(12345), '0);
      divide('1, '1);
      divide('1, DEN_W'(1));
    end else begin
      // a short quotient needs the numerator above QUOTIENT_W below the divisor
      divide(NUM_W'('1) >> (NUM_W - QUOTIENT_W), DEN_W'(1));
      divide((NUM_W'('1) >> (NUM_W - QUOTIENT_W - DEN_W)) - (NUM_W'(1) << QUOTIENT_W), '1);
      divide(NUM_W'(DEN_W'('1) - 1'b1) << QUOTIENT_W, '1);
    end
    divide('0, DEN_W'(7));
    divide(NUM_W'(7), DEN_W'(7));
    divide(NUM_W'(6), DEN_W'(7));
    for (int i = 0; i < N_DIVS; i++) begin
      logic [NUM_W-1:0] n;
      logic [DEN_W-1:0] d;
      n = NUM_W'({$urandom(), $urandom()});
      case ($urandom_range(
          0, 3
      ))
        0: d = DEN_W'($urandom_range(0, 15));
        1: n = NUM_W'($urandom_range(0, 255));
        default: ;
      endcase
      if ($urandom_range(0, 3) != 0) d = DEN_W'($urandom());
      if (QUOTIENT_W < NUM_W) begin
        if (d == '0) d = DEN_W'(1);
        n = ((NUM_W'(n >> QUOTIENT_W) % NUM_W'(d)) << QUOTIENT_W) | (n & ~(NUM_W'('1) << QUOTIENT_W));
      end
      divide(n, d);
      repeat ($urandom_range(0, 2)) @(negedge clk);
    end
    finish((N_DIVS + 8) * 8);
  end

endmodule
