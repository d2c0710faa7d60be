module tb_pcp_ecg_slope_divider #(
    parameter int unsigned N_DIVS = 3000
);
  import pcp_tb_pkg::*;

  localparam int unsigned NUM_W = 94;
  localparam int unsigned DEN_W = 50;
  localparam int unsigned QUO_W = 48;
  localparam logic [NUM_W-1:0] QUO_LIMIT = NUM_W'(1) << QUO_W;

  logic clk, rst_n;
  logic start, busy, done;
  logic [NUM_W-1:0] num;
  logic [DEN_W-1:0] den;
  logic [QUO_W-1:0] quo;
  int unsigned saturated = 0;

  pcp_tb_clk #(
      .MAX_CYCLES((N_DIVS + 20) * (2 * QUO_W + 8))
  ) u_clk (
      .o_clk  (clk),
      .o_rst_n(rst_n)
  );

  pcp_ecg_slope_divider #(
      .NUM_W(NUM_W),
      .DEN_W(DEN_W),
      .QUO_W(QUO_W)
  ) dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_start   (start),
      .i_num     (num),
      .i_den     (den),
      .o_busy    (busy),
      .o_done    (done),
      .o_quotient(quo)
  );

  // the expected quotient comes from the simulator's own wide division
  task automatic divide(input logic [NUM_W-1:0] n, input logic [DEN_W-1:0] d);
    int unsigned latency = 0;
    logic [NUM_W-1:0] expected;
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
    check(latency == 2 * (QUO_W + 1), $sformatf("latency %0d", latency));
    expected = n / NUM_W'(d);
    if (expected >= QUO_LIMIT) begin
      expected = QUO_LIMIT - 1'b1;
      saturated++;
    end
    check(quo == expected[QUO_W-1:0], $sformatf(
          "%h / %h: got %h, expected %h", n, d, quo, expected[QUO_W-1:0]));
    @(negedge clk);
    check(!done, "done is one pulse");
    check(quo == expected[QUO_W-1:0], "result holds after done");
  endtask

  initial begin
    start = 1'b0;
    num   = '0;
    den   = '0;
    @(posedge rst_n);
    @(negedge clk);
    check(!busy && !done && quo == '0, "values after reset");

    // edges of the range and of saturation
    divide('0, DEN_W'(1));
    divide('1, DEN_W'(1));
    divide('1, '1);
    divide(NUM_W'(DEN_W'('1)) * (QUO_LIMIT - 1'b1), '1);
    divide(NUM_W'(DEN_W'('1)) * QUO_LIMIT - 1'b1, '1);
    divide(NUM_W'(DEN_W'('1)) * QUO_LIMIT, '1);
    divide(QUO_LIMIT - 1'b1, DEN_W'(1));
    divide(QUO_LIMIT, DEN_W'(1));
    divide(NUM_W'(7) * QUO_LIMIT - 1'b1, DEN_W'(7));
    divide(NUM_W'(7) * QUO_LIMIT, DEN_W'(7));

    for (int i = 0; i < N_DIVS; i++) begin
      logic [NUM_W-1:0] n;
      logic [DEN_W-1:0] d;
      d = DEN_W'({$urandom(), $urandom()}) >> $urandom_range(DEN_W - 1, 0);
      if (d == '0) d = DEN_W'(1);
      n = NUM_W'({$urandom(), $urandom(), $urandom()}) >> $urandom_range(NUM_W - 1, 0);
      // numerators near the saturation limit, on both sides
      case ($urandom_range(
          0, 3
      ))
        0:
        n = NUM_W'(d) * (QUO_LIMIT - NUM_W'($urandom_range(0, 2))) + NUM_W'($urandom_range(0, 2));
        1:
        n = NUM_W'(d) * NUM_W'({$urandom(), $urandom()} >> $urandom_range(16, 0)) +
            NUM_W'(d - 1'b1);
        default: ;
      endcase
      divide(n, d);
      repeat ($urandom_range(0, 2)) @(negedge clk);
    end
    check(saturated > N_DIVS / 8, $sformatf("%0d saturated quotients", saturated));
    finish((N_DIVS + 10) * 5);
  end

endmodule
