module pcp_ingress_sorter
  import pcp_pkg::*;
  import pcp_ingress_pkg::*;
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

  single_t             entry_r   [DEPTH];
  single_t             entry_nxt [DEPTH];
  logic    [DEPTH-1:0] valid_r;
  logic    [DEPTH-1:0] valid_nxt;

  // entries that stay ahead of the new one, equal times included
  logic    [DEPTH-1:0] ahead;

  // source of each entry's next value, one of four
  logic    [DEPTH-1:0] pick_new;
  logic    [DEPTH-1:0] pick_prev;
  logic    [DEPTH-1:0] pick_same;
  logic    [DEPTH-1:0] pick_next;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      ahead[i] = valid_r[i] && earlier_or_equal(entry_r[i].stamp, i_entry.stamp);
    end
  end

  // insert behind every entry at or before the new one, after the pop
  // Each entry takes its own choice of source, so the pop and the insert do not
  // steer the whole array through two levels of selection.
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      logic landing_ahead;
      logic front_ahead;
      logic move_in;
      landing_ahead = i_pop ? ((i < DEPTH - 1) ? ahead[(i+1)%DEPTH] : 1'b0) : ahead[i];
      front_ahead = (i == 0) ? 1'b1 : (i_pop ? ahead[i] : ahead[(i+DEPTH-1)%DEPTH]);
      move_in = i_insert && !landing_ahead;
      pick_new[i] = move_in && front_ahead;
      pick_prev[i] = move_in && !front_ahead && !i_pop;
      pick_same[i] = i_pop ? (move_in && !front_ahead) : !move_in;
      pick_next[i] = i_pop && !move_in;
    end
  end

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      single_t prev_entry;
      single_t next_entry;
      logic prev_valid;
      logic next_valid;
      prev_entry = entry_r[(i+DEPTH-1)%DEPTH];
      prev_valid = (i > 0) && valid_r[(i+DEPTH-1)%DEPTH];
      next_entry = entry_r[(i+1)%DEPTH];
      next_valid = (i < DEPTH - 1) && valid_r[(i+1)%DEPTH];
      entry_nxt[i] = ({$bits(single_t) {pick_new[i]}} & i_entry) |
          ({$bits(single_t) {pick_prev[i]}} & prev_entry) |
          ({$bits(single_t) {pick_same[i]}} & entry_r[i]) |
          ({$bits(single_t) {pick_next[i]}} & next_entry);
      valid_nxt[i] = pick_new[i] || (pick_prev[i] && prev_valid) || (pick_same[i] && valid_r[i]) ||
          (pick_next[i] && next_valid);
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
