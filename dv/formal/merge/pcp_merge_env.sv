// Sector inputs of the merge as four ingress units would drive them, with
// every time held in a window of 33 LSBs around the first time mark.
module pcp_merge_env
  import pcp_pkg::*;
#(
    parameter int N_SECTORS = 4,
    parameter int OFFSET_W = 6,
    parameter int SEQ_W = 5
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  single_t [N_SECTORS-1:0]            i_single,
    input  logic    [N_SECTORS-1:0]            i_single_valid,
    input  logic    [N_SECTORS-1:0]            i_single_ready,
    input  time_t   [N_SECTORS-1:0]            i_horizon,
    input  logic    [N_SECTORS-1:0]            i_stale,
    input  logic    [N_SECTORS-1:0]            i_rejoin,
    input  time_t                              i_frontier,
    input  time_t                              i_local_time,
    output logic    [N_SECTORS-1:0][SEQ_W-1:0] o_accepted
);

  // window base, one LSB before the first stamp a single may carry
  localparam time_t BASE = TIME_MARK_PERIOD - time_t'(17);
  localparam time_t SPAN = time_t'(33);
  localparam time_t DISORDER = time_t'(DISORDER_BOUND);
  localparam int SETTLE = 6;

  typedef logic [OFFSET_W:0] order_t;

  // 0 for a horizon of all ones, else the offset in the window plus one
  function automatic order_t order_of(time_t t);
    time_t offset;
    offset = t - BASE;
    return (t == '1) ? '0 : order_t'(offset) + order_t'(1);
  endfunction

  function automatic logic in_window(time_t t);
    return (t - BASE) < SPAN;
  endfunction

  logic [N_SECTORS-1:0] valid_prev_r;
  logic [N_SECTORS-1:0] ready_prev_r;
  logic [N_SECTORS-1:0] stale_prev_r;
  single_t [N_SECTORS-1:0] single_prev_r;
  order_t [N_SECTORS-1:0] horizon_prev_r;
  order_t [N_SECTORS-1:0] promise_r;
  order_t [N_SECTORS-1:0] taken_r;
  logic [N_SECTORS-1:0][SEQ_W-1:0] accepted_r;
  time_t frontier_prev_r;
  time_t local_prev_r;
  logic [2:0] settle_r;
  logic [N_SECTORS-1:0][2:0] quiet_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_prev_r   <= '0;
      ready_prev_r   <= '0;
      stale_prev_r   <= '0;
      horizon_prev_r <= '0;
      promise_r      <= '0;
      taken_r        <= '0;
      accepted_r     <= '0;
      local_prev_r   <= BASE + DISORDER;
      settle_r       <= 3'(SETTLE);
      quiet_r        <= '0;
    end else begin
      if (settle_r != '0) begin
        settle_r <= settle_r - 1'b1;
      end
      valid_prev_r <= i_single_valid;
      ready_prev_r <= i_single_ready;
      stale_prev_r <= i_stale;
      local_prev_r <= i_local_time;
      for (int s = 0; s < N_SECTORS; s++) begin
        horizon_prev_r[s] <= order_of(i_horizon[s]);
        if (i_rejoin[s]) begin
          quiet_r[s] <= 3'(SETTLE);
        end else if (quiet_r[s] != '0) begin
          quiet_r[s] <= quiet_r[s] - 1'b1;
        end
        if (!i_stale[s] && !i_single_valid[s]) begin
          promise_r[s] <= order_of(i_horizon[s]);
        end
        if (i_single_valid[s] && i_single_ready[s]) begin
          taken_r[s]    <= order_of(i_single[s].stamp);
          accepted_r[s] <= accepted_r[s] + 1'b1;
        end
      end
    end
    single_prev_r   <= i_single;
    frontier_prev_r <= i_frontier;
  end

  assign o_accepted = accepted_r;

  // local time
  always_comb begin
    assume (in_window(i_local_time - DISORDER));
    if (i_rst_n) begin
      assume (order_of(i_local_time - DISORDER) >= order_of(local_prev_r - DISORDER));
    end
  end

  // each sector
  always_comb begin
    for (int s = 0; s < N_SECTORS; s++) begin
      assume (i_horizon[s] == '1 || in_window(i_horizon[s]));
      if (i_single_valid[s]) begin
        assume (in_window(i_single[s].stamp) && i_single[s].stamp != BASE);
        assume (i_single[s].crystal[LOCAL_ID_W-1:0] == LOCAL_ID_W'(accepted_r[s]));
      end
      if (i_rst_n) begin
        // link state
        if (i_rejoin[s]) begin
          assume (stale_prev_r[s] && !i_stale[s] && !valid_prev_r[s] && !i_single_valid[s]);
          assume (i_horizon[s] == frontier_prev_r);
        end else begin
          assume (!(stale_prev_r[s] && !i_stale[s]));
          assume (order_of(i_horizon[s]) >= horizon_prev_r[s]);
        end

        // The root sees a single's bound four clocks after its leaf does. No
        // sector goes stale within six clocks of reset, and none offers a
        // single or goes stale within six clocks of its rejoin, because the
        // ingress pipeline holds the first beat longer.
        if (settle_r != '0 || quiet_r[s] != '0) begin
          assume (!i_stale[s]);
        end
        if (quiet_r[s] != '0) begin
          assume (!i_single_valid[s]);
        end

        // a drained sector stays quiet until it rejoins
        if (i_stale[s] && stale_prev_r[s] && !valid_prev_r[s]) begin
          assume (!i_single_valid[s]);
        end

        // offers
        if (valid_prev_r[s] && !ready_prev_r[s]) begin
          assume (i_single_valid[s] && i_single[s] == single_prev_r[s]);
        end
        if (i_single_valid[s]) begin
          assume (order_of(i_single[s].stamp) > promise_r[s]);
          assume (order_of(i_single[s].stamp) >= taken_r[s]);
          if (!i_stale[s]) begin
            assume (order_of(i_single[s].stamp) <= order_of(i_horizon[s]));
          end
        end
      end
    end
  end

endmodule
