module pcp_ingress_sorter
  import pcp_pkg::*;
#(
    parameter int unsigned DEPTH = 32
) (
    input  logic    i_clk,
    input  logic    i_rst_n,
    input  logic    i_insert,
    input  single_t i_entry,
    input  logic    i_pop,
    output single_t o_head,
    output logic    o_head_valid,
    output logic    o_full
);

  single_t             entry_r    [DEPTH];
  single_t             entry_nxt  [DEPTH];
  logic    [DEPTH-1:0] valid_r;
  logic    [DEPTH-1:0] valid_nxt;

  // entries that stay ahead of the new one, equal times included
  logic    [DEPTH-1:0] ahead;

  // state after the pop, before the insert
  single_t             base       [DEPTH];
  logic    [DEPTH-1:0] base_valid;
  logic    [DEPTH-1:0] base_ahead;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      ahead[i] = valid_r[i] && time_at_or_before(entry_r[i].stamp, i_entry.stamp);
    end
  end

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      if (!i_pop) begin
        base[i]       = entry_r[i];
        base_valid[i] = valid_r[i];
        base_ahead[i] = ahead[i];
      end else if (i < DEPTH - 1) begin
        base[i]       = entry_r[i+1];
        base_valid[i] = valid_r[i+1];
        base_ahead[i] = ahead[i+1];
      end else begin
        base[i]       = entry_r[i];
        base_valid[i] = 1'b0;
        base_ahead[i] = 1'b0;
      end
    end
  end

  // insert behind every entry at or before the new one
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      entry_nxt[i] = base[i];
      valid_nxt[i] = base_valid[i];
      if (i_insert && !base_ahead[i]) begin
        if (i == 0) begin
          entry_nxt[i] = i_entry;
          valid_nxt[i] = 1'b1;
        end else if (base_ahead[i-1]) begin
          entry_nxt[i] = i_entry;
          valid_nxt[i] = 1'b1;
        end else begin
          entry_nxt[i] = base[i-1];
          valid_nxt[i] = base_valid[i-1];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      entry_r[i] <= entry_nxt[i];
    end
  end

  assign o_head       = entry_r[0];
  assign o_head_valid = valid_r[0];
  assign o_full       = valid_r[DEPTH-1];

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_insert && o_full |-> i_pop)
  else $error("pcp_ingress_sorter: insert into a full sorter");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_head_valid)
  else $error("pcp_ingress_sorter: pop of an empty sorter");

  a_insert_behind_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_insert && i_pop |-> ahead[0])
  else $error("pcp_ingress_sorter: insert ahead of the entry being popped");

  a_valid_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((valid_r + 1'b1) & valid_r) == '0)
  else $error("pcp_ingress_sorter: entries not packed at the head");
`endif

endmodule
