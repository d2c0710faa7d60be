module pcp_coinc_delay_best
  import pcp_pkg::*;
  import pcp_coinc_pkg::*;
(
    input  arrival_t i_arrival,
    input  sum_t     i_sums   [OPEN_MAX],
    output arrival_t o_arrival
);

  // best passing opener, the earlier one on a tie, as a tree of pairs
  always_comb begin
    logic [OPEN_MAX-1:0] best_valid;
    sum_t best_sum[OPEN_MAX];
    line_id_t best_id[OPEN_MAX];
    for (int k = 0; k < OPEN_MAX; k++) begin
      best_valid[k] = i_arrival.delayed[k] && i_arrival.delayed_pass[k];
      best_sum[k] = i_sums[k];
      best_id[k] = i_arrival.delayed_id[k];
    end
    for (int width = OPEN_MAX / 2; width >= 1; width = width / 2) begin
      for (int k = 0; k < width; k++) begin
        if (best_valid[2*k+1] && (!best_valid[2*k] || above(
                16'(best_sum[2*k+1]), 16'(best_sum[2*k])
            ))) begin
          best_sum[k] = best_sum[2*k+1];
          best_id[k]  = best_id[2*k+1];
        end else begin
          best_sum[k] = best_sum[2*k];
          best_id[k]  = best_id[2*k];
        end
        best_valid[k] = best_valid[2*k] || best_valid[2*k+1];
      end
    end
    o_arrival = i_arrival;
    o_arrival.live_best_valid = best_valid[0];
    o_arrival.live_best = best_valid[0] ? best_id[0] : '0;
  end

endmodule
