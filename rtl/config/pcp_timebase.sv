module pcp_timebase
  import pcp_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic  [TIME_STEP_W-1:0] i_time_step,
    output time_t                   o_local_time
);

  localparam int ACC_W = TIME_W + TIME_FRAC_W;
  localparam int HIGH_W = ACC_W - TIME_STEP_W;

  logic [TIME_STEP_W-1:0] low_r;
  logic [TIME_STEP_W-1:0] low_nxt;
  logic                   carry_r;
  logic                   carry_nxt;
  logic [     HIGH_W-1:0] high_r;
  logic [     HIGH_W-1:0] high_up_r;
  logic [     HIGH_W-1:0] high_now;

  // low half
  assign {carry_nxt, low_nxt} = {1'b0, low_r} + {1'b0, i_time_step};

  // high half
  // The carry out of the low half is registered and reaches the high half a
  // clock later. Local time stays exact because its high half is selected by
  // that carry between two registers, the old value and the old value plus one.
  assign high_now = carry_r ? high_up_r : high_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_r     <= '0;
      carry_r   <= 1'b0;
      high_r    <= '0;
      high_up_r <= HIGH_W'(1);
    end else begin
      low_r     <= low_nxt;
      carry_r   <= carry_nxt;
      high_r    <= high_now;
      high_up_r <= high_now + 1'b1;
    end
  end

  assign o_local_time = {high_now, low_r[TIME_STEP_W-1:TIME_FRAC_W]};

`ifndef SYNTHESIS
  // a 16.16 step moves local time by at most 2^16 per clock
  a_time_step_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> ((o_local_time - $past(
      o_local_time
  )) <= time_t'(2 ** TIME_FRAC_W)))
  else $error("pcp_timebase: local time jumped");

  a_high_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) high_up_r == high_r + 1'b1)
  else $error("pcp_timebase: high half and its successor disagree");
`endif

endmodule
