module pcp_dma_distance
  import pcp_dma_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic [RING_W-1:0] i_to,
    input  logic [  RING_W:0] i_direct,
    input  logic [  RING_W:0] i_wrapped,
    input  logic [RING_W-1:0] i_from,
    output logic [  RING_W:0] o_difference,
    output logic              o_high_zeros,
    output logic              o_high_ones
);

  // the flags cover the bits above the low half
  localparam int LOW_W = RING_W / 2;
  localparam int HIGH_W = RING_W + 1 - LOW_W;

  // a difference as its low half with the borrow out, and the high half both
  // without and with that borrow
  typedef struct packed {
    logic [HIGH_W-1:0] high;
    logic              high_zeros;
    logic              high_ones;
    logic [HIGH_W-1:0] high_less;
    logic              high_less_zeros;
    logic              high_less_ones;
    logic [LOW_W:0]    low;
  } split_difference_t;

  // to < from, from its halves
  typedef struct packed {
    logic low_below;
    logic high_below;
    logic high_at_most;
  } split_compare_t;

  split_compare_t               below_r;
  split_difference_t            direct_r;
  split_difference_t            wrapped_r;
  logic                         to_below;
  logic              [RING_W:0] direct;
  logic              [RING_W:0] wrapped;
  logic                         direct_zeros;
  logic                         direct_ones;
  logic                         wrapped_zeros;
  logic                         wrapped_ones;

  // The result is i_direct - i_from when i_to is at or above i_from, and
  // i_wrapped - i_from otherwise, for the inputs of the clock before. The
  // subtractions are registered in halves, because a full-width one does not
  // fit in the clock after the input port budget.
  function automatic split_difference_t split_subtract(logic [RING_W:0] value,
                                                       logic [RING_W-1:0] from);
    split_difference_t result;
    result.low = {1'b0, value[LOW_W-1:0]} - {1'b0, from[LOW_W-1:0]};
    result.high = value[RING_W:LOW_W] - HIGH_W'(from[RING_W-1:LOW_W]);
    result.high_less = value[RING_W:LOW_W] - HIGH_W'(from[RING_W-1:LOW_W]) - HIGH_W'(1);
    result.high_zeros = (result.high == '0);
    result.high_ones = (result.high == '1);
    result.high_less_zeros = (result.high_less == '0);
    result.high_less_ones = (result.high_less == '1);
    return result;
  endfunction

  function automatic logic [RING_W:0] join_difference(
      logic [HIGH_W-1:0] high, logic [HIGH_W-1:0] high_less, logic [LOW_W:0] low);
    return {low[LOW_W] ? high_less : high, low[LOW_W-1:0]};
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      below_r   <= '0;
      direct_r  <= split_subtract('0, '0);
      wrapped_r <= split_subtract('0, '0);
    end else begin
      below_r.low_below <= i_to[LOW_W-1:0] < i_from[LOW_W-1:0];
      below_r.high_below <= i_to[RING_W-1:LOW_W] < i_from[RING_W-1:LOW_W];
      below_r.high_at_most <= i_to[RING_W-1:LOW_W] <= i_from[RING_W-1:LOW_W];
      direct_r <= split_subtract(i_direct, i_from);
      wrapped_r <= split_subtract(i_wrapped, i_from);
    end
  end

  assign to_below = below_r.low_below ? below_r.high_at_most : below_r.high_below;
  assign direct = join_difference(direct_r.high, direct_r.high_less, direct_r.low);
  assign wrapped = join_difference(wrapped_r.high, wrapped_r.high_less, wrapped_r.low);
  assign direct_zeros = direct_r.low[LOW_W] ? direct_r.high_less_zeros : direct_r.high_zeros;
  assign direct_ones = direct_r.low[LOW_W] ? direct_r.high_less_ones : direct_r.high_ones;
  assign wrapped_zeros = wrapped_r.low[LOW_W] ? wrapped_r.high_less_zeros : wrapped_r.high_zeros;
  assign wrapped_ones = wrapped_r.low[LOW_W] ? wrapped_r.high_less_ones : wrapped_r.high_ones;

  assign o_difference = to_below ? wrapped : direct;
  assign o_high_zeros = to_below ? wrapped_zeros : direct_zeros;
  assign o_high_ones = to_below ? wrapped_ones : direct_ones;

`ifndef SYNTHESIS
  a_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_high_zeros == (o_difference[RING_W:LOW_W] == '0) &&
      o_high_ones == (o_difference[RING_W:LOW_W] == '1))
  else $error("pcp_dma_distance: flags disagree with the difference");
`endif

endmodule
