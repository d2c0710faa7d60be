module pcp_merge_markers
  import pcp_pkg::*;
  import pcp_merge_pkg::*;
#(
    parameter int N_SECTORS = 16
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic  [N_SECTORS-1:0] i_stale,
    input  logic  [N_SECTORS-1:0] i_rejoin,
    input  time_t [N_SECTORS-1:0] i_horizon,
    input  time_t                 i_frontier,
    output logic  [N_SECTORS-1:0] o_busy,
    output logic                  o_valid,
    output item_t                 o_token,
    input  logic                  i_take
);

  logic [N_SECTORS-1:0] stale_prev_r;
  logic [N_SECTORS-1:0] stale_rise;
  logic [N_SECTORS-1:0] place;
  logic [N_SECTORS-1:0] pend_r;
  logic [N_SECTORS-1:0] recover_r;
  time_t [N_SECTORS-1:0] stamp_r;
  logic [N_SECTORS-1:0][N_SECTORS-1:0] ahead_r;
  logic [N_SECTORS-1:0] pick;
  logic pick_recover;
  time_t pick_stamp;
  sector_t pick_sector;

  // placement
  assign stale_rise = i_stale & ~stale_prev_r & ~i_rejoin;
  assign place = stale_rise | i_rejoin;

  // A sector holds its next stale declaration or rejoin while this is set, so
  // it never has more than one marker in the merge. The event in its first
  // clock counts too, because the pending bit is set a clock later.
  assign o_busy = pend_r | place;

  // ahead_r[i][j] (i < j only) is set when sector i's marker was placed before
  // sector j's; markers placed in the same clock go in sector order
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N_SECTORS; i++) begin
      for (int j = 0; j < N_SECTORS; j++) begin
        if (i >= j) begin
          ahead_r[i][j] <= 1'b0;
        end else if (place[j]) begin
          ahead_r[i][j] <= 1'b1;
        end else if (place[i]) begin
          ahead_r[i][j] <= 1'b0;
        end
      end
    end
  end

  // oldest pending marker
  always_comb begin
    for (int s = 0; s < N_SECTORS; s++) begin
      pick[s] = pend_r[s];
      for (int j = 0; j < N_SECTORS; j++) begin
        if (j < s && pend_r[j] && ahead_r[j][s]) begin
          pick[s] = 1'b0;
        end
        if (j > s && pend_r[j] && !ahead_r[s][j]) begin
          pick[s] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    pick_recover = 1'b0;
    pick_stamp = '0;
    pick_sector = '0;
    for (int s = 0; s < N_SECTORS; s++) begin
      if (pick[s]) begin
        pick_recover = pick_recover | recover_r[s];
        pick_stamp = pick_stamp | stamp_r[s];
        pick_sector = pick_sector | sector_t'(s);
      end
    end
  end

  assign o_valid = pend_r != '0;
  assign o_token = token_item(pick_recover ? ITEM_RECOVER : ITEM_STALE, pick_stamp, pick_sector,
                              4'd0, '0, 1'b0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_prev_r <= '0;
      pend_r <= '0;
    end else begin
      stale_prev_r <= i_stale & ~i_rejoin;
      for (int s = 0; s < N_SECTORS; s++) begin
        if (place[s]) begin
          pend_r[s] <= 1'b1;
        end else if (i_take && pick[s]) begin
          pend_r[s] <= 1'b0;
        end
      end
    end
  end

  // a stale marker takes the frontier of its clock, a recovery marker the
  // rejoin time
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < N_SECTORS; s++) begin
      if (place[s]) begin
        recover_r[s] <= i_rejoin[s];
        stamp_r[s] <= i_rejoin[s] ? i_horizon[s] : i_frontier;
      end
    end
  end

  // assertions
`ifndef SYNTHESIS
  a_marker_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (place & pend_r & ~({N_SECTORS{i_take}} & pick)) == '0)
  else $error("pcp_merge_markers: marker event while the previous one is still pending");

  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_valid)
  else $error("pcp_merge_markers: marker taken while none is pending");

  a_one_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $onehot(pick))
  else $error("pcp_merge_markers: no single oldest marker among %b", $sampled(pend_r));
`endif

endmodule
