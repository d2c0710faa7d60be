module pcp_coinc_delay_rank
  import pcp_pkg::*;
  import pcp_coinc_pkg::*;
(
    input  pairing_t                  i_settings[2],
    input  partner_t                  i_windows [2][LOOK],
    input  logic     [1:0][LOOK-1:0] i_kept,
    input  sector_t                   i_sector,
    input  energy_t                   i_energy,
    input  arrival_t                  i_arrival,
    output arrival_t                  o_arrival
);

  logic [1:0][LOOK-1:0][4:0] rank;
  logic [1:0][LOOK-1:0] pass;
  sum_t sum[2][LOOK];
  sum_t ranked_sum[OPEN_MAX];
  arrival_t ordered;

  // opener order: a tag's windows are in order, the other tag's by sequence number
  always_comb begin
    for (int t = 0; t < 2; t++) begin
      for (int i = 0; i < LOOK; i++) begin
        logic [LOOK-1:0] own_before;
        logic [LOOK-1:0] other_before;
        for (int j = 0; j < LOOK; j++) begin
          own_before[j] = (j < i) && i_kept[t][j];
          other_before[j] = i_kept[1-t][j] && seq_before(
              i_windows[1-t][j].seq, i_windows[t][i].seq
          );
        end
        rank[t][i] = ones(16'(own_before)) + ones(16'(other_before));
        pass[t][i] = pass_bit(i_settings[t].fov_mask, i_windows[t][i].sector, i_sector);
        sum[t][i] = energy_sum(i_windows[t][i].energy, i_energy);
      end
    end
  end

  // the kept windows in opener order
  always_comb begin
    ordered = i_arrival;
    ordered.delayed = '0;
    ordered.delayed_pass = '0;
    ordered.delayed_id = '0;
    for (int k = 0; k < OPEN_MAX; k++) ranked_sum[k] = '0;
    for (int t = 0; t < 2; t++) begin
      for (int i = 0; i < LOOK; i++) begin
        for (int k = 0; k < OPEN_MAX; k++) begin
          if (i_kept[t][i] && rank[t][i] == 5'(k)) begin
            ordered.delayed[k] = 1'b1;
            ordered.delayed_pass[k] = pass[t][i];
            ordered.delayed_id[k] = i_windows[t][i].id;
            ranked_sum[k] = sum[t][i];
          end
        end
      end
    end
  end

  // best passing opener, the earlier one on a tie, as a tree of pairs
  always_comb begin
    logic [OPEN_MAX-1:0] best_valid;
    sum_t best_sum[OPEN_MAX];
    line_id_t best_id[OPEN_MAX];
    logic [4:0] kept_count;
    for (int k = 0; k < OPEN_MAX; k++) begin
      best_valid[k] = ordered.delayed[k] && ordered.delayed_pass[k];
      best_sum[k] = ranked_sum[k];
      best_id[k] = ordered.delayed_id[k];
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
    o_arrival = ordered;
    o_arrival.live_best_valid = best_valid[0];
    o_arrival.live_best = best_valid[0] ? best_id[0] : '0;
    kept_count = ones(16'(i_kept[0])) + ones(16'(i_kept[1]));
    o_arrival.live_mult = (kept_count > 5'd3) ? '1 : MULT_W'(kept_count);
  end

endmodule
