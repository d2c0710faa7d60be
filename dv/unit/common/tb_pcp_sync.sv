module tb_pcp_sync #(
    parameter int unsigned WIDTH = 3,
    parameter logic [WIDTH-1:0] RESET_VALUE = 3'b101,
    parameter int unsigned N_CYCLES = 500
);
  import pcp_tb_pkg::*;

  logic clk, rst_n;
  logic [WIDTH-1:0] din, dout;
  logic [WIDTH-1:0] hist[$];

  pcp_tb_clk #(
      .MAX_CYCLES(N_CYCLES + 100)
  ) u_clk (
      .o_clk  (clk),
      .o_rst_n(rst_n)
  );

  pcp_sync #(
      .WIDTH(WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_data (din),
      .o_data (dout)
  );

  initial begin
    din = ~RESET_VALUE;
    @(negedge clk);
    @(negedge clk);
    check(dout == RESET_VALUE, $sformatf("reset value %b", dout));
    @(posedge rst_n);
    hist = '{RESET_VALUE, RESET_VALUE};
    for (int i = 0; i < N_CYCLES; i++) begin
      @(negedge clk);
      // hist holds what was driven before the last two edges, oldest first.
      check(dout == hist[0], $sformatf("cycle %0d: out %b, expected %b", i, dout, hist[0]));
      void'(hist.pop_front());
      din = WIDTH'($urandom());
      hist.push_back(din);
    end
    finish(N_CYCLES + 1);
  end

endmodule
