module pcp_merge_node
  import pcp_pkg::*;
  import pcp_merge_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  time_t                i_floor,
    input  entry_t [        1:0] i_a_head,
    input  logic   [COUNT_W-1:0] i_a_count,
    input  bound_t               i_a_bound,
    output logic   [        1:0] o_a_pop,
    input  entry_t [        1:0] i_b_head,
    input  logic   [COUNT_W-1:0] i_b_count,
    input  bound_t               i_b_bound,
    output logic   [        1:0] o_b_pop,
    input  logic   [        1:0] i_pop_count,
    output entry_t [        1:0] o_head,
    output logic   [COUNT_W-1:0] o_count,
    output bound_t               o_bound
);

  logic a_has0;
  logic a_has1;
  logic b_has0;
  logic b_has1;
  logic free1;
  logic free2;

  logic a0_before_b0;
  logic a1_before_b0;
  logic a0_before_b1;
  logic a0_clears_b;
  logic a1_clears_b;
  logic b0_clears_a;
  logic b1_clears_a;

  logic first_ok;
  logic first_a;
  logic second_ok;
  logic second_a;
  logic take1;
  logic take2;
  entry_t [1:0] push_data;
  logic [1:0] push_count;

  bound_t side_a;
  bound_t side_b;
  logic a_first_in_bound;
  logic head_first_bound;
  logic bound_first_head;
  logic bound_first_bound;
  bound_t bound_r;
  bound_t bound_nxt;

  logic [COUNT_W-1:0] count;

  assign a_has0 = i_a_count != '0;
  assign a_has1 = i_a_count > COUNT_W'(1);
  assign b_has0 = i_b_count != '0;
  assign b_has1 = i_b_count > COUNT_W'(1);
  assign free1 = 32'(count) < NODE_DEPTH;
  assign free2 = 32'(count) < NODE_DEPTH - 1;

  // every comparison on registered inputs, in parallel
  assign a0_before_b0 = key_before(
      i_a_head[0].single.stamp, i_a_head[0].sector, i_b_head[0].single.stamp, i_b_head[0].sector
  );
  assign a1_before_b0 = key_before(
      i_a_head[1].single.stamp, i_a_head[1].sector, i_b_head[0].single.stamp, i_b_head[0].sector
  );
  assign a0_before_b1 = key_before(
      i_a_head[0].single.stamp, i_a_head[0].sector, i_b_head[1].single.stamp, i_b_head[1].sector
  );
  assign a0_clears_b = clears_bound(i_a_head[0], i_b_bound, i_floor);
  assign a1_clears_b = clears_bound(i_a_head[1], i_b_bound, i_floor);
  assign b0_clears_a = clears_bound(i_b_head[0], i_a_bound, i_floor);
  assign b1_clears_a = clears_bound(i_b_head[1], i_a_bound, i_floor);

  // first pick
  always_comb begin
    first_ok = 1'b0;
    first_a  = 1'b1;
    if (a_has0 && b_has0) begin
      first_ok = 1'b1;
      first_a  = a0_before_b0;
    end else if (a_has0) begin
      first_ok = a0_clears_b;
      first_a  = 1'b1;
    end else if (b_has0) begin
      first_ok = b0_clears_a;
      first_a  = 1'b0;
    end
  end

  // second pick, from what the first leaves
  always_comb begin
    second_ok = 1'b0;
    second_a  = 1'b1;
    if (first_a) begin
      if (a_has1 && b_has0) begin
        second_ok = 1'b1;
        second_a  = a1_before_b0;
      end else if (a_has1) begin
        second_ok = a1_clears_b;
        second_a  = 1'b1;
      end else if (b_has0) begin
        second_ok = b0_clears_a;
        second_a  = 1'b0;
      end
    end else begin
      if (b_has1 && a_has0) begin
        second_ok = 1'b1;
        second_a  = a0_before_b1;
      end else if (b_has1) begin
        second_ok = b1_clears_a;
        second_a  = 1'b0;
      end else if (a_has0) begin
        second_ok = a0_clears_b;
        second_a  = 1'b1;
      end
    end
  end

  assign take1 = first_ok && free1;
  assign take2 = take1 && second_ok && free2;
  assign push_count = {take2, take1 && !take2};

  always_comb begin
    push_data[0] = first_a ? i_a_head[0] : i_b_head[0];
    if (first_a) begin
      push_data[1] = second_a ? i_a_head[1] : i_b_head[0];
    end else begin
      push_data[1] = second_a ? i_a_head[0] : i_b_head[1];
    end
  end

  always_comb begin
    o_a_pop = 2'd0;
    o_b_pop = 2'd0;
    if (take1) begin
      if (first_a) begin
        o_a_pop = 2'd1;
      end else begin
        o_b_pop = 2'd1;
      end
    end
    if (take2) begin
      if (second_a) begin
        o_a_pop = o_a_pop + 2'd1;
      end else begin
        o_b_pop = o_b_pop + 2'd1;
      end
    end
  end

  pcp_merge_queue #(
      .DEPTH(NODE_DEPTH)
  ) u_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_count(push_count),
      .i_push_data (push_data),
      .i_pop_count (i_pop_count),
      .o_head      (o_head),
      .o_count     (count)
  );

  // own bound from the state before this clock's moves; all four pairings are
  // compared on the registers so that the queue counts only steer the result
  always_comb begin
    side_a = i_a_bound;
    side_b = i_b_bound;
    if (a_has0) begin
      side_a.valid  = 1'b1;
      side_a.incl   = 1'b1;
      side_a.stamp  = i_a_head[0].single.stamp;
      side_a.sector = i_a_head[0].sector;
    end
    if (b_has0) begin
      side_b.valid  = 1'b1;
      side_b.incl   = 1'b1;
      side_b.stamp  = i_b_head[0].single.stamp;
      side_b.sector = i_b_head[0].sector;
    end
  end

  assign head_first_bound = first_in_bound(
      i_a_head[0].single.stamp, i_a_head[0].sector, 1'b1, i_b_bound.stamp, i_b_bound.sector
  );
  assign bound_first_head = first_in_bound(
      i_a_bound.stamp,
      i_a_bound.sector,
      i_a_bound.incl,
      i_b_head[0].single.stamp,
      i_b_head[0].sector
  );
  assign bound_first_bound = first_in_bound(
      i_a_bound.stamp, i_a_bound.sector, i_a_bound.incl, i_b_bound.stamp, i_b_bound.sector
  );

  always_comb begin
    case ({
      a_has0, b_has0
    })
      2'b11:   a_first_in_bound = a0_before_b0;
      2'b10:   a_first_in_bound = head_first_bound;
      2'b01:   a_first_in_bound = bound_first_head;
      default: a_first_in_bound = bound_first_bound;
    endcase
  end

  always_comb begin
    if (side_a.valid && side_b.valid) begin
      bound_nxt = a_first_in_bound ? side_a : side_b;
    end else if (side_a.valid) begin
      bound_nxt = side_a;
    end else begin
      bound_nxt = side_b;
    end
    bound_nxt.stale = i_a_bound.stale || i_b_bound.stale;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bound_r <= '0;
    end else begin
      bound_r <= bound_nxt;
    end
  end

  assign o_count = count;
  assign o_bound = bound_r;

`ifndef SYNTHESIS
  entry_t last_r;
  logic   last_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_valid_r <= 1'b0;
    end else if (take1) begin
      last_valid_r <= 1'b1;
      last_r <= take2 ? push_data[1] : push_data[0];
    end else if (!bound_r.valid && count == '0) begin
      last_valid_r <= 1'b0;
    end
  end

  a_pair_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take2 |-> key_at_or_before(
      push_data[0].single.stamp, push_data[0].sector, push_data[1].single.stamp, push_data[1].sector
  ))
  else
    $error(
        "pcp_merge_node: pair %0h/%0d then %0h/%0d",
        $sampled(
            push_data[0].single.stamp
        ),
        $sampled(
            push_data[0].sector
        ),
        $sampled(
            push_data[1].single.stamp
        ),
        $sampled(
            push_data[1].sector
        )
    );

  a_push_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take1 && last_valid_r |-> key_at_or_before(
      last_r.single.stamp, last_r.sector, push_data[0].single.stamp, push_data[0].sector
  ))
  else
    $error(
        "pcp_merge_node: push %0h/%0d before an earlier push %0h/%0d",
        $sampled(
            push_data[0].single.stamp
        ),
        $sampled(
            push_data[0].sector
        ),
        $sampled(
            last_r.single.stamp
        ),
        $sampled(
            last_r.sector
        )
    );
`endif

endmodule
