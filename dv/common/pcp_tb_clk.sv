module pcp_tb_clk #(
    parameter int unsigned MAX_CYCLES   = 100000,
    parameter int unsigned RESET_CYCLES = 4
) (
    output logic o_clk,
    output logic o_rst_n
);

  longint unsigned cycles = 0;
  longint unsigned max_cycles = MAX_CYCLES;

  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = MAX_CYCLES;
    o_clk   = 1'b0;
    o_rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge o_clk);
    o_rst_n <= 1'b1;
  end

  // 64 MHz; the half periods differ by 1 ps because a 7.8125 ns delay rounds
  // to 7.813 ns at 1 ps precision, which ran the clock 64 ppm slow against
  // models that keep real time
  always begin
    #7.812 o_clk = 1'b1;
    #7.813 o_clk = 1'b0;
  end

  always @(posedge o_clk) begin
    cycles++;
    if (cycles >= max_cycles) begin
      $display("TEST FAILED: watchdog, %0d cycles", cycles);
      $fatal(1, "watchdog expired");
    end
  end

endmodule
