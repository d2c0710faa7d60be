module tb_pcp_fifo #(
    parameter int unsigned WIDTH = 12,
    parameter int unsigned DEPTH = 5,
    parameter int unsigned N_CYCLES = 4000
);
  import pcp_tb_pkg::*;

  localparam int unsigned CW = $clog2(DEPTH + 1);

  logic clk, rst_base_n, rst_tb_n, rst_n;
  logic push, pop, full, empty;
  logic [WIDTH-1:0] din, dout;
  logic [CW-1:0] count;
  logic [WIDTH-1:0] model[$];
  int unsigned n_full = 0, n_empty = 0, n_both = 0, n_resets = 0;

  pcp_tb_clk #(
      .MAX_CYCLES(N_CYCLES + 1000)
  ) u_clk (
      .o_clk  (clk),
      .o_rst_n(rst_base_n)
  );

  assign rst_n = rst_base_n && rst_tb_n;

  pcp_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_push (push),
      .i_data (din),
      .o_full (full),
      .i_pop  (pop),
      .o_data (dout),
      .o_empty(empty),
      .o_count(count)
  );

  initial begin
    int unsigned push_pct;
    rst_tb_n = 1'b1;
    push = 1'b0;
    pop = 1'b0;
    din = '0;
    @(posedge rst_base_n);
    for (int unsigned cyc = 0; cyc < N_CYCLES; cyc++) begin
      @(negedge clk);
      // outputs against the model
      check(count == CW'(model.size()), $sformatf("count %0d, model %0d", count, model.size()));
      check(empty == (model.size() == 0), "empty flag");
      check(full == (model.size() == DEPTH), "full flag");
      if (model.size() != 0)
        check(dout == model[0], $sformatf("data %h, model %h", dout, model[0]));
      if (full) n_full++;
      if (empty) n_empty++;
      // reset mid-traffic, twice
      if (cyc == N_CYCLES / 3 || cyc == (2 * N_CYCLES) / 3) begin
        rst_tb_n = 1'b0;
        push = $urandom_range(0, 1);
        pop = 1'b0;
        model.delete();
        n_resets++;
        @(negedge clk);
        rst_tb_n = 1'b1;
        push = 1'b0;
        continue;
      end
      // alternate filling and draining phases so that full and empty are reached
      push_pct = ((cyc / 200) % 2 == 0) ? 75 : 25;
      push = ($urandom_range(0, 99) < push_pct) && !full;
      pop = ($urandom_range(0, 99) < 50) && !empty;
      din = WIDTH'($urandom());
      if (push && pop) n_both++;
      if (pop) void'(model.pop_front());
      if (push) model.push_back(din);
    end
    @(negedge clk);
    check(n_full > 10 && n_empty > 10 && (n_both > 10 || DEPTH == 1) && n_resets == 2, $sformatf(
          "coverage: full %0d, empty %0d, push and pop %0d", n_full, n_empty, n_both));
    finish(4 * N_CYCLES / 2);
  end

endmodule
