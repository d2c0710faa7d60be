module pcp_merge_leaf
  import pcp_pkg::*;
  import pcp_merge_pkg::*;
#(
    parameter int   SECTOR  = 0,
    parameter logic PRESENT = 1'b1
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  single_t               i_single,
    input  logic                  i_single_valid,
    output logic                  o_single_ready,
    input  time_t                 i_horizon,
    input  logic                  i_stale,
    input  logic                  i_rejoin,
    input  time_t                 i_lead,
    input  logic    [        1:0] i_pop_count,
    output entry_t  [        1:0] o_head,
    output logic    [COUNT_W-1:0] o_count,
    output bound_t                o_bound,
    output logic                  o_newest_valid,
    output time_t                 o_newest
);

  localparam sector_t SECTOR_ID = sector_t'(SECTOR);
  localparam sector_t LAST_SECTOR = sector_t'(MAX_SECTORS - 1);

  logic [COUNT_W-1:0] count;
  logic accept;
  logic stale;
  entry_t entry;
  bound_t bound_r;
  bound_t bound_nxt;
  logic newest_valid_r;
  time_t newest_r;

  assign stale = i_stale && !i_rejoin;
  // a stale sector drains only up to the rejoin time it would be given, so a
  // rejoin can never slip in under a single already taken
  assign o_single_ready = PRESENT && (32'(count) < LEAF_DEPTH) && (!stale || stamp_at_or_before(
      i_single.stamp, i_lead
  ));
  assign accept = o_single_ready && i_single_valid;
  assign entry = '{single: i_single, sector: SECTOR_ID};

  pcp_merge_queue #(
      .DEPTH(LEAF_DEPTH)
  ) u_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_count({1'b0, accept}),
      .i_push_data ({entry, entry}),
      .i_pop_count (i_pop_count),
      .o_head      (o_head),
      .o_count     (count)
  );

  // bound on every single offered from the next clock on
  always_comb begin
    bound_nxt = '0;
    if (!PRESENT) begin
      bound_nxt = '0;
    end else if (i_single_valid) begin
      bound_nxt.valid  = 1'b1;
      bound_nxt.incl   = 1'b1;
      bound_nxt.stale  = stale;
      bound_nxt.stamp  = i_single.stamp;
      bound_nxt.sector = SECTOR_ID;
    end else if (stale) begin
      bound_nxt.stale = 1'b1;
    end else begin
      bound_nxt.valid  = 1'b1;
      bound_nxt.stamp  = i_horizon;
      bound_nxt.sector = LAST_SECTOR;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bound_r        <= '0;
      newest_valid_r <= 1'b0;
    end else begin
      bound_r        <= bound_nxt;
      newest_valid_r <= PRESENT && (!stale || i_single_valid);
    end
  end

  // latest time this sector may have let others pass: its horizon while live,
  // else the single it offers
  always_ff @(posedge i_clk) begin
    newest_r <= stale ? i_single.stamp : i_horizon;
  end

  assign o_count        = count;
  assign o_bound        = bound_r;
  assign o_newest_valid = newest_valid_r;
  assign o_newest       = newest_r;

`ifndef SYNTHESIS
  if (PRESENT) begin : g_present
    // an offered single stays until taken, but a rejoin may hold back what a
    // stale sector offered past its new horizon
    a_offer_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && i_single_valid && !o_single_ready |=> i_rejoin || (i_single_valid && $stable(
        i_single
    )))
    else $error("pcp_merge_leaf: offered single withdrawn");

    a_offer_within_horizon :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_single_valid && !i_stale |-> time_at_or_before(
        i_single.stamp, i_horizon
    ))
    else $error("pcp_merge_leaf: single offered beyond the horizon");
  end else begin : g_absent
    a_absent_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count == '0)
    else $error("pcp_merge_leaf: absent sector holds a single");
  end
`endif

endmodule
