module pcp_coinc_rank
  import pcp_pkg::*;
  import pcp_coinc_pkg::*;
(
    input  logic                                                i_clk,
    input  logic                                                i_rst_n,
    input  logic      [     1:0][     LOOK-1:0]                 i_covered,
    input  logic      [LOOK-1:0][     LOOK-1:0]                 i_order,
    input  line_pos_t                                           i_end      [2],
    output logic      [     1:0][LINE_ROWS-1:0][LINE_BANKS-1:0] o_drop_at,
    output logic      [     3:0]                                o_drop_line[2],
    output logic      [     3:0]                                o_dropped,
    output logic                                                o_excess
);

  logic [1:0][LOOK-1:0] covered_r;
  logic [LOOK-1:0][LOOK-1:0] order_r;
  line_pos_t end_r[2];
  logic [1:0][LOOK-1:0] dropped;
  logic [1:0][LINE_ROWS-1:0][LINE_BANKS-1:0] drop_at;
  logic excess;
  logic [3:0] dropped_count;

  // Windows of both lines around the first lane of the delayed match, with their
  // order by start time. A window whose rank among them is OPEN_MAX or more is
  // dropped. The windows are registered here in one clock and their drops in the
  // next, while the lane waits.
  always_comb begin
    logic [4:0] count;
    count = 5'(count_look(covered_r[0])) + 5'(count_look(covered_r[1]));
    excess = count > 5'(OPEN_MAX);
    dropped_count = excess ? 4'(count - 5'(OPEN_MAX)) : '0;
    for (int k = 0; k < LOOK; k++) begin
      logic [4:0] rank0;
      logic [4:0] rank1;
      rank0 = 5'(count_look(covered_r[0] & LOOK'((1 << k) - 1)));
      rank1 = 5'(count_look(covered_r[1] & LOOK'((1 << k) - 1)));
      rank0 = rank0 + 5'(count_look(covered_r[1] & order_r[k]));
      for (int m = 0; m < LOOK; m++) rank1 = rank1 + 5'(covered_r[0][m] && !order_r[m][k]);
      dropped[0][k] = covered_r[0][k] && rank0 >= 5'(OPEN_MAX);
      dropped[1][k] = covered_r[1][k] && rank1 >= 5'(OPEN_MAX);
    end
  end

  // the drops in their banks, from the end pointers of the registered windows
  always_comb begin
    drop_at = '0;
    for (int l = 0; l < 2; l++) begin
      for (int b = 0; b < LINE_BANKS; b++) begin
        logic [ROW_W-1:0] row;
        logic drop;
        row  = (BANK_W'(b) < end_r[l].bank) ? end_r[l].row + 1'b1 : end_r[l].row;
        drop = 1'b0;
        for (int e = 0; e < LINE_BANKS; e++) begin
          drop = drop | (end_r[l].bank == BANK_W'(e) && dropped[l][(b+LINE_BANKS-e)%LINE_BANKS]);
        end
        drop_at[l][row][b] = drop;
      end
    end
  end

  // qualified by the waiting lane of the delayed match
  always_ff @(posedge i_clk) begin
    covered_r <= i_covered;
    order_r <= i_order;
    end_r <= i_end;
    o_drop_at <= drop_at;
    for (int l = 0; l < 2; l++) o_drop_line[l] <= count_look(dropped[l]);
    o_dropped <= dropped_count;
    o_excess  <= excess;
  end

`ifndef SYNTHESIS
  // the ranks drop exactly the windows past OPEN_MAX
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_look(
      dropped[0]
  ) + count_look(
      dropped[1]
  ) == dropped_count);
`endif

endmodule
