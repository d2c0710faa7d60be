module pcp_merge_queue
  import pcp_pkg::*;
  import pcp_merge_pkg::*;
#(
    parameter int DEPTH = NODE_DEPTH
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic   [        1:0] i_push_count,
    input  entry_t [        1:0] i_push_data,
    input  logic   [        1:0] i_pop_count,
    output entry_t [        1:0] o_head,
    output logic   [COUNT_W-1:0] o_count
);

  entry_t [  DEPTH-1:0] entry_r;
  entry_t [  DEPTH-1:0] entry_nxt;
  logic   [COUNT_W-1:0] count_r;
  logic   [COUNT_W-1:0] count_nxt;
  logic   [COUNT_W-1:0] kept;

  // shift by the pops, append the pushes behind what is kept
  always_comb begin
    kept = count_r - COUNT_W'(i_pop_count);
    count_nxt = kept + COUNT_W'(i_push_count);
    for (int i = 0; i < DEPTH; i++) begin
      entry_nxt[i] = entry_r[i];
      if (i < 32'(kept)) begin
        if (i + 1 < DEPTH && i_pop_count == 2'd1) begin
          entry_nxt[i] = entry_r[i+1];
        end else if (i + 2 < DEPTH && i_pop_count == 2'd2) begin
          entry_nxt[i] = entry_r[i+2];
        end
      end else if (i == 32'(kept)) begin
        entry_nxt[i] = i_push_data[0];
      end else if (i == 32'(kept) + 1) begin
        entry_nxt[i] = i_push_data[1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
    end
  end

  // payload needs no reset, count_r gates it
  always_ff @(posedge i_clk) begin
    entry_r <= entry_nxt;
  end

  assign o_head[0] = entry_r[0];
  assign o_head[1] = (DEPTH > 1) ? entry_r[1] : entry_r[0];
  assign o_count   = count_r;

`ifndef SYNTHESIS
  a_pop_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) COUNT_W'(i_pop_count) <= count_r)
  else $error("pcp_merge_queue: pop beyond count");

  a_push_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_nxt) <= DEPTH)
  else $error("pcp_merge_queue: push beyond depth");

  a_counts_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push_count != 2'd3 && i_pop_count != 2'd3)
  else $error("pcp_merge_queue: more than two moves");
`endif

endmodule
