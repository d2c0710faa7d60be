module pcp_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CW = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_full,
    input  logic             i_pop,
    output logic [WIDTH-1:0] o_data,
    output logic             o_empty,
    output logic [   CW-1:0] o_count
);

  localparam logic [AW-1:0] LAST = AW'(DEPTH - 1);
  localparam logic [CW-1:0] FULL_COUNT = CW'(DEPTH);

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [AW-1:0] wr_ptr_q, wr_ptr_nxt;
  logic [AW-1:0] rd_ptr_q, rd_ptr_nxt;
  logic [CW-1:0] count_q, count_nxt;
  logic do_push;
  logic do_pop;

  assign o_full  = (count_q == FULL_COUNT);
  assign o_empty = (count_q == '0);
  assign do_push = i_push && !o_full;
  assign do_pop  = i_pop && !o_empty;

  always_comb begin
    wr_ptr_nxt = wr_ptr_q;
    rd_ptr_nxt = rd_ptr_q;
    count_nxt  = count_q;
    if (do_push) begin
      wr_ptr_nxt = (wr_ptr_q == LAST) ? '0 : wr_ptr_q + 1'b1;
    end
    if (do_pop) begin
      rd_ptr_nxt = (rd_ptr_q == LAST) ? '0 : rd_ptr_q + 1'b1;
    end
    if (do_push && !do_pop) begin
      count_nxt = count_q + 1'b1;
    end else if (do_pop && !do_push) begin
      count_nxt = count_q - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_nxt;
      rd_ptr_q <= rd_ptr_nxt;
      count_q  <= count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (do_push) begin
      mem_q[wr_ptr_q] <= i_data;
    end
  end

  // show-ahead output, valid while o_empty is low
  assign o_data  = mem_q[rd_ptr_q];
  assign o_count = count_q;

  // assertions
  if (DEPTH < 1) begin : g_bad_depth
    $error("pcp_fifo: DEPTH must be at least 1");
  end

  a_no_push_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full)
  else $error("pcp_fifo: push while full");

  a_no_pop_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty)
  else $error("pcp_fifo: pop while empty");

  a_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_q <= FULL_COUNT)
  else $error("pcp_fifo: count out of range");

endmodule
