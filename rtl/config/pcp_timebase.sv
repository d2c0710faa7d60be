module pcp_timebase
  import pcp_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic  [TIME_STEP_W-1:0] i_time_step,
    output time_t                   o_local_time
);

  localparam int ACC_W = TIME_W + TIME_FRAC_W;

  logic [ACC_W-1:0] time_r;
  logic [ACC_W-1:0] time_nxt;

  assign time_nxt = time_r + ACC_W'(i_time_step);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      time_r <= '0;
    end else begin
      time_r <= time_nxt;
    end
  end

  assign o_local_time = time_r[ACC_W-1:TIME_FRAC_W];

`ifndef SYNTHESIS
  // a 16.16 step moves local time by at most 2^16 per clock
  a_time_step_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> ((o_local_time - $past(
      o_local_time
  )) <= time_t'(2 ** TIME_FRAC_W)))
  else $error("pcp_timebase: local time jumped");
`endif

endmodule
