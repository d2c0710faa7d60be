module pcp_coinc_fifo2 #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 8,
    localparam int unsigned AW = $clog2(DEPTH),
    localparam int unsigned CW = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [      1:0] i_push,
    input  logic [WIDTH-1:0] i_data     [2],
    input  logic [      1:0] i_pop_count,
    output logic [WIDTH-1:0] o_data     [2],
    output logic [   CW-1:0] o_count
);

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [AW-1:0] wr_r, wr_nxt;
  logic [AW-1:0] rd_r, rd_nxt;
  logic [CW-1:0] count_r, count_nxt;
  logic [1:0] push_count;
  logic [AW-1:0] second_slot;

  assign push_count  = {1'b0, i_push[0]} + {1'b0, i_push[1]};
  assign second_slot = wr_r + AW'(i_push[0]);

  always_comb begin
    wr_nxt = wr_r + AW'(push_count);
    rd_nxt = rd_r + AW'(i_pop_count);
    count_nxt = count_r + CW'(push_count) - CW'(i_pop_count);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_r <= '0;
      rd_r <= '0;
      count_r <= '0;
    end else begin
      wr_r <= wr_nxt;
      rd_r <= rd_nxt;
      count_r <= count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push[0]) mem_r[wr_r] <= i_data[0];
    if (i_push[1]) mem_r[second_slot] <= i_data[1];
  end

  assign o_data[0] = mem_r[rd_r];
  assign o_data[1] = mem_r[rd_r+1'b1];
  assign o_count   = count_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      {1'b0, count_r} + (CW + 1)'(push_count) <= (CW + 1)'(DEPTH) + (CW + 1)'(i_pop_count));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) CW'(i_pop_count) <= count_r);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop_count != 2'd3);
`endif

endmodule
