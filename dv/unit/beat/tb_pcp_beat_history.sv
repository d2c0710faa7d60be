module tb_pcp_beat_history #(
    parameter int unsigned N_RANDOM = 4000
);
  import pcp_pkg::*;
  import pcp_beat_pkg::*;
  import pcp_tb_pkg::*;

  localparam longint unsigned BIN = 30518;

  logic clk, rst_n;
  logic push;
  coarse_t rr;
  logic [HIST_CW-1:0] count;
  coarse_t median;
  logic median_valid;

  pcp_tb_clk #(
      .MAX_CYCLES(2_000_000)
  ) u_clk (
      .o_clk  (clk),
      .o_rst_n(rst_n)
  );

  pcp_beat_history dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_push        (push),
      .i_rr          (rr),
      .o_count       (count),
      .o_median      (median),
      .o_median_valid(median_valid)
  );

  // model: the last 128 intervals and the median bin by counting
  longint unsigned history[$];
  int unsigned n_pushes, walk_max;

  function automatic longint unsigned bin_of(longint unsigned value);
    return (value / BIN > 255) ? 255 : value / BIN;
  endfunction

  function automatic longint unsigned model_median();
    int unsigned counts[256];
    int unsigned target, sum;
    foreach (counts[b]) counts[b] = 0;
    foreach (history[i]) counts[bin_of(history[i])]++;
    target = (history.size() + 1) / 2;
    sum = 0;
    for (int b = 0; b < 256; b++) begin
      sum += counts[b];
      if (sum >= target) return longint'(b) * BIN + BIN / 2;
    end
    return 0;
  endfunction

  // one interval in, its bin checked as it enters, then the median
  task automatic enter(longint unsigned value);
    int unsigned clocks;
    rr   <= coarse_t'(value);
    push <= 1'b1;
    @(posedge clk);
    push <= 1'b0;
    history.push_back(value);
    if (history.size() > 128) void'(history.pop_front());
    repeat (3) @(posedge clk);
    check(dut.step3_valid_r && (longint'(dut.step3_bin_r) == bin_of(value)), $sformatf(
          "rr %0d bin %0d expected %0d", value, dut.step3_bin_r, bin_of(value)));
    clocks = 4;
    while (!median_valid) begin
      @(posedge clk);
      clocks++;
    end
    if (clocks > walk_max) walk_max = clocks;
    check(longint'(median) == model_median() && count == HIST_CW'(history.size()), $sformatf(
          "after %0d: median %0d count %0d, expected %0d %0d",
          n_pushes,
          median,
          count,
          model_median(),
          history.size()
          ));
    n_pushes++;
  endtask

  initial begin
    push = 1'b0;
    rr = '0;
    n_pushes = 0;
    walk_max = 0;
    @(posedge rst_n);
    repeat (10) @(posedge clk);
    check(median_valid && count == 0 && median == coarse_t'(BIN / 2), "empty history");

    // both sides of every bin edge, and the end of the range
    for (longint unsigned b = 0; b <= 256; b++) begin
      if (b != 0) enter(b * BIN - 1);
      enter(b * BIN);
      enter(b * BIN + BIN / 2);
    end
    enter(24'hFF_FFFF);

    // random intervals, a few past the range
    for (int i = 0; i < N_RANDOM; i++) begin
      if ($urandom_range(99) < 5) enter($urandom_range(24'hFF_FFFF, 256 * BIN));
      else enter($urandom_range(256 * BIN - 1));
    end

    // one bin, then a slow drift of the median across the range
    for (int i = 0; i < 200; i++) enter(255 * BIN + 7);
    for (int i = 0; i < 600; i++) enter(longint'(i) * 12_000 + $urandom_range(BIN));

    $display("%0d intervals, median ready at most %0d clocks after the push", n_pushes, walk_max);
    finish(2 * n_pushes);
  end

endmodule
