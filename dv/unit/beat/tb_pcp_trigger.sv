module tb_pcp_trigger #(
    parameter longint unsigned TIME_STEP = 64'h0F42_4000,
    parameter int unsigned LATENCY = 0,
    parameter int unsigned N_PULSES = 200
);
  import pcp_pkg::*;
  import pcp_tb_pkg::*;

  logic clk, clk_rst_n, rst_n, tb_rst_n;
  logic  rtrig;
  time_t local_time;
  logic  rwave_valid;
  time_t rwave_time;

  pcp_tb_clk #(
      .MAX_CYCLES(N_PULSES * 80 + 3000)
  ) u_clk (
      .o_clk  (clk),
      .o_rst_n(clk_rst_n)
  );

  assign rst_n = clk_rst_n && tb_rst_n;

  pcp_trigger dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_rtrig          (rtrig),
      .i_local_time     (local_time),
      .i_trigger_latency(coarse_t'(LATENCY)),
      .o_rwave_valid    (rwave_valid),
      .o_rwave_time     (rwave_time)
  );

  function automatic time_t local_at(longint n);
    logic [127:0] product;
    product = 128'(n) * 128'(TIME_STEP);
    return time_t'(product >> 16);
  endfunction

  // edge n is the n-th rising edge with reset sampled high, from 0
  longint edge_n;
  logic sample_prev;
  logic sample_prev_valid;
  longint expected_edge[$];
  time_t expected_time[$];
  int unsigned n_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      edge_n <= -1;
      local_time <= '0;
      sample_prev_valid <= 1'b0;
      expected_edge.delete();
      expected_time.delete();
    end else begin
      longint n;
      n = edge_n + 1;
      edge_n <= n;
      local_time <= local_at(n + 1);
      if (sample_prev_valid && !sample_prev && rtrig) begin
        expected_edge.push_back(n + 3);
        expected_time.push_back(local_at(n + 2) - (time_t'(LATENCY) << 16));
      end
      sample_prev <= rtrig;
      sample_prev_valid <= 1'b1;
      // the pulse registered at edge k + 2 is seen at edge k + 3
      if (rwave_valid) begin
        if (expected_edge.size() == 0) begin
          check(0, $sformatf("unexpected r-wave at edge %0d", n));
        end else begin
          check(expected_edge[0] == n, $sformatf(
                "r-wave at edge %0d expected %0d", n, expected_edge[0]));
          check(rwave_time == expected_time[0], $sformatf(
                "t_R %h expected %h", rwave_time, expected_time[0]));
          void'(expected_edge.pop_front());
          void'(expected_time.pop_front());
          n_seen++;
        end
      end
    end
  end

  task automatic pulse(int unsigned high, int unsigned low);
    // edges fall between clock edges at a random offset
    #($urandom_range(1, 14));
    rtrig = 1'b1;
    repeat (high) @(posedge clk);
    #($urandom_range(1, 14));
    rtrig = 1'b0;
    repeat (low) @(posedge clk);
  endtask

  initial begin
    tb_rst_n = 1'b1;
    rtrig = 1'b1;
    n_seen = 0;
    edge_n = -1;
    // high through reset: no edge is seen until it has been low
    @(posedge clk_rst_n);
    repeat (10) @(posedge clk);
    check(n_seen == 0 && expected_edge.size() == 0, "r-wave from a level held through reset");
    rtrig = 1'b0;
    repeat (6) @(posedge clk);

    for (int i = 0; i < N_PULSES / 2; i++) begin
      pulse($urandom_range(4, 12), $urandom_range(4, 40));
    end

    // reset in mid-traffic, with a pulse in flight
    fork
      pulse(6, 6);
      begin
        repeat (2) @(posedge clk);
        tb_rst_n = 1'b0;
      end
    join
    repeat (3) @(posedge clk);
    tb_rst_n = 1'b1;
    rtrig = 1'b0;
    repeat (3) @(posedge clk);
    // an edge right after reset
    pulse(5, 8);
    for (int i = 0; i < N_PULSES / 2; i++) begin
      pulse($urandom_range(4, 12), $urandom_range(4, 40));
    end
    repeat (10) @(posedge clk);
    check(expected_edge.size() == 0, $sformatf("%0d r-waves missing", expected_edge.size()));
    $display("%0d r-waves checked", n_seen);
    check(n_seen >= N_PULSES, "too few r-waves");
    finish(2 * N_PULSES);
  end

endmodule
