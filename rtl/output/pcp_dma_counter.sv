module pcp_dma_counter #(
    parameter int STEP_W = 8
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic [STEP_W-1:0] i_step,
    output logic [      31:0] o_count
);

  localparam int LOW_W = STEP_W + 1;
  localparam int HIGH_W = 32 - LOW_W;

  logic [ LOW_W-1:0] low_r;
  logic [ LOW_W-1:0] low_nxt;
  logic              carry_r;
  logic              carry_nxt;
  logic [HIGH_W-1:0] high_r;
  logic [HIGH_W-1:0] high_up_r;
  logic [HIGH_W-1:0] high;

  // The step comes late in the clock, so it is added to the low part alone and
  // the carry is registered. The high part is then selected by the carry
  // between two registers, the old value and the old value plus one.
  assign {carry_nxt, low_nxt} = {1'b0, low_r} + (LOW_W + 1)'(i_step);
  assign high = carry_r ? high_up_r : high_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_r     <= '0;
      carry_r   <= 1'b0;
      high_r    <= '0;
      high_up_r <= HIGH_W'(1);
    end else begin
      low_r     <= low_nxt;
      carry_r   <= carry_nxt;
      high_r    <= high;
      high_up_r <= high + 1'b1;
    end
  end

  assign o_count = {high, low_r};

`ifndef SYNTHESIS
  a_high_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) high_up_r == high_r + 1'b1)
  else $error("pcp_dma_counter: high part and its successor disagree");

  a_count_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> o_count == $past(
      o_count
  ) + 32'($past(
      i_step
  )))
  else $error("pcp_dma_counter: count is not the sum of its steps");
`endif

endmodule
