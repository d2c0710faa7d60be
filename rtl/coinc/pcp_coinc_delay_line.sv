module pcp_coinc_delay_line
  import pcp_coinc_pkg::*;
#(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 64,
    localparam int unsigned CW = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_flush,
    input  logic [      1:0] i_push,
    input  logic [WIDTH-1:0] i_data     [2],
    input  logic [      1:0] i_pop_count,
    output logic [WIDTH-1:0] o_data     [3],
    output logic [      2:0] o_valid,
    output logic [   CW-1:0] o_count
);

  // The three oldest entries sit in registers and the rest in the FIFO behind
  // them, so the admission reads them without the FIFO's read multiplexer.
  // The FIFO holds entries only while every head register is full.
  logic [WIDTH-1:0] head_r[3];
  logic [2:0] head_valid_r;
  logic [CW-1:0] count_r;

  logic [1:0] tail_push;
  logic [WIDTH-1:0] tail_in[2];
  logic [1:0] tail_pop;
  logic [WIDTH-1:0] tail_out[2];
  logic [CW-1:0] tail_count;

  logic [WIDTH-1:0] head_nxt[3];
  logic [2:0] head_valid_nxt;

  pcp_coinc_fifo2 #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_tail (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_push     (tail_push),
      .i_data     (tail_in),
      .i_pop_count(tail_pop),
      .o_data     (tail_out),
      .o_count    (tail_count)
  );

  // heads left after the pops, then the tail, then this clock's pushes
  always_comb begin
    logic [WIDTH-1:0] source[7];
    logic [6:0] present;
    logic [6:3] taken;
    logic [1:0] filled;

    source = '{head_r[0], head_r[1], head_r[2], tail_out[0], tail_out[1], i_data[0], i_data[1]};
    present[0] = head_valid_r[0] && i_pop_count == 2'd0;
    present[1] = head_valid_r[1] && i_pop_count != 2'd2;
    present[2] = head_valid_r[2];
    present[3] = tail_count != '0;
    present[4] = tail_count > CW'(1);
    present[5] = i_push[0];
    present[6] = i_push[1];

    head_nxt = head_r;
    head_valid_nxt = '0;
    taken = '0;
    filled = '0;
    for (int i = 0; i < 7; i++) begin
      if (present[i] && filled != 2'd3) begin
        head_nxt[filled] = source[i];
        head_valid_nxt[filled] = 1'b1;
        if (i >= 3) taken[i] = 1'b1;
        filled = filled + 1'b1;
      end
    end

    tail_pop  = {1'b0, taken[3]} + {1'b0, taken[4]};
    tail_push = '0;
    tail_in   = i_data;
    if (present[5] && !taken[5]) begin
      tail_push = i_push;
    end else if (present[6] && !taken[6]) begin
      tail_push  = 2'b01;
      tail_in[0] = i_data[1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      head_valid_r <= '0;
      count_r <= '0;
    end else begin
      head_valid_r <= head_valid_nxt;
      count_r <= count_r + CW'({1'b0, i_push[0]} + {1'b0, i_push[1]}) - CW'(i_pop_count);
    end
  end

  always_ff @(posedge i_clk) begin
    head_r <= head_nxt;
  end

  assign o_data  = head_r;
  assign o_valid = head_valid_r;
  assign o_count = count_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid_r == {count_r > CW'(2), count_r > CW'(1), count_r != '0});

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r == tail_count + CW'(head_valid_r[0]) + CW'(head_valid_r[1]) +
      CW'(head_valid_r[2]));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) CW'(i_pop_count) <= count_r);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      {1'b0, count_r} + (CW + 1)'(i_push[0]) + (CW + 1)'(i_push[1]) <=
      (CW + 1)'(DEPTH) + (CW + 1)'(i_pop_count));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push[1] |-> i_push[0]);
`endif

endmodule
