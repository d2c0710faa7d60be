module pcp_merge_markers
  import pcp_pkg::*;
  import pcp_merge_pkg::*;
#(
    parameter int N_SECTORS = 16
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic  [MAX_SECTORS-1:0] i_stale,
    input  logic  [MAX_SECTORS-1:0] i_rejoin,
    input  time_t [MAX_SECTORS-1:0] i_horizon,
    input  time_t                   i_frontier,
    output logic  [  N_SECTORS-1:0] o_busy,
    output logic                    o_valid,
    output item_t                   o_token,
    input  logic                    i_take
);

  logic [MAX_SECTORS-1:0] stale_prev_r;
  logic [MAX_SECTORS-1:0] stale_pend_r;
  logic [MAX_SECTORS-1:0] recover_pend_r;
  logic [MAX_SECTORS-1:0] recover_first_r;
  logic [MAX_SECTORS-1:0] recover_ahead;
  time_t [MAX_SECTORS-1:0] stale_stamp_r;
  time_t [MAX_SECTORS-1:0] recover_stamp_r;
  logic [MAX_SECTORS-1:0] stale_rise;
  logic marker_pick_valid;
  logic marker_pick_recover;
  sector_t marker_pick;

  // stale and recovery markers, stale first
  assign stale_rise = i_stale & ~stale_prev_r & ~i_rejoin;

  // A sector holds its next stale declaration or rejoin while this is set, so
  // it never has more than one marker in the merge. The event in its first
  // clock counts too, because the pending bit is set a clock later.
  always_comb begin
    for (int s = 0; s < N_SECTORS; s++) begin
      o_busy[s] = stale_pend_r[s] || recover_pend_r[s] || stale_rise[s] || i_rejoin[s];
    end
  end

  // a sector's markers leave in the order they happened
  assign recover_ahead = recover_pend_r & (~stale_pend_r | recover_first_r);

  always_comb begin
    marker_pick_valid = 1'b0;
    marker_pick_recover = 1'b0;
    marker_pick = '0;
    for (int s = MAX_SECTORS - 1; s >= 0; s--) begin
      if (stale_pend_r[s] || recover_pend_r[s]) begin
        marker_pick_valid = 1'b1;
        marker_pick_recover = recover_ahead[s];
        marker_pick = sector_t'(s);
      end
    end
  end

  always_comb begin
    if (marker_pick_recover) begin
      o_token = token_item(ITEM_RECOVER, recover_stamp_r[marker_pick], marker_pick, 4'd0, '0, 1'b0);
    end else begin
      o_token = token_item(ITEM_STALE, stale_stamp_r[marker_pick], marker_pick, 4'd0, '0, 1'b0);
    end
  end

  assign o_valid = marker_pick_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_prev_r <= '0;
      stale_pend_r <= '0;
      recover_pend_r <= '0;
      recover_first_r <= '0;
    end else begin
      stale_prev_r <= i_stale & ~i_rejoin;
      for (int s = 0; s < MAX_SECTORS; s++) begin
        if (stale_rise[s]) begin
          stale_pend_r[s] <= 1'b1;
        end else if (i_take && !marker_pick_recover && marker_pick == sector_t'(s)) begin
          stale_pend_r[s] <= 1'b0;
        end
        if (stale_rise[s]) begin
          recover_first_r[s] <= recover_pend_r[s] &&
              !(i_take && marker_pick_recover && marker_pick == sector_t'(s));
        end else if (i_rejoin[s]) begin
          recover_first_r[s] <= 1'b0;
        end
        if (i_rejoin[s]) begin
          recover_pend_r[s] <= 1'b1;
        end else if (i_take && marker_pick_recover && marker_pick == sector_t'(s)) begin
          recover_pend_r[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < MAX_SECTORS; s++) begin
      // absent sectors hold zero so that no stamp bit is left undriven
      if (s >= N_SECTORS) begin
        stale_stamp_r[s]   <= '0;
        recover_stamp_r[s] <= '0;
      end else begin
        if (stale_rise[s]) begin
          stale_stamp_r[s] <= i_frontier;
        end
        if (i_rejoin[s]) begin
          recover_stamp_r[s] <= i_horizon[s];
        end
      end
    end
  end

  // assertions
`ifndef SYNTHESIS
  a_marker_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (stale_rise & stale_pend_r) == '0 && (i_rejoin & recover_pend_r) == '0)
  else $error("pcp_merge_markers: marker event while the previous one is still pending");

  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> marker_pick_valid)
  else $error("pcp_merge_markers: marker taken while none is pending");
`endif

endmodule
