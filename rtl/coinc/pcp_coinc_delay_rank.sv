module pcp_coinc_delay_rank
  import pcp_pkg::*;
  import pcp_coinc_pkg::*;
(
    input  pairing_t                 i_settings[       2],
    input  partner_t                 i_windows [       2][LOOK],
    input  logic     [1:0][LOOK-1:0] i_kept,
    input  sector_t                  i_sector,
    input  energy_t                  i_energy,
    input  arrival_t                 i_arrival,
    output arrival_t                 o_arrival,
    output sum_t                     o_sums    [OPEN_MAX]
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
          other_before[j] = i_kept[1-t][j] &&
              seq_before(i_windows[1-t][j].seq, i_windows[t][i].seq);
        end
        rank[t][i] = ones(16'(own_before)) + ones(16'(other_before));
        pass[t][i] = pass_bit(i_settings[t].fov_mask, i_windows[t][i].sector, i_sector);
        sum[t][i]  = energy_sum(i_windows[t][i].energy, i_energy);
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

  always_comb begin
    logic [4:0] kept_count;
    kept_count = ones(16'(i_kept[0])) + ones(16'(i_kept[1]));
    o_arrival = ordered;
    o_arrival.live_mult = (kept_count > 5'd3) ? '1 : MULT_W'(kept_count);
    o_sums = ranked_sum;
  end

endmodule
