module pcp_coinc_delay_best
  import pcp_pkg::*;
  import pcp_coinc_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_valid,
    output logic               o_drain,
    input  entry_t             i_entries    [LANES],
    input  sum_t               i_sums       [LANES][OPEN_MAX],
    input  logic   [LANES-1:0] i_entry_valid,
    input  logic   [LANES-1:0] i_single,
    input  seq_t               i_next,
    input  logic               i_last,
    input  time_t              i_time,
    input  logic               i_room,
    output entry_t             o_entries    [LANES],
    output logic   [LANES-1:0] o_entry_valid,
    output seq_t               o_next,
    output logic               o_last_valid,
    output time_t              o_last_time
);

  // best passing opener of each live single, the earlier one on a tie, as a tree of pairs
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      arrival_t arrival;
      logic [OPEN_MAX-1:0] best_valid;
      sum_t best_sum[OPEN_MAX];
      line_id_t best_id[OPEN_MAX];
      arrival = arrival_t'(i_entries[l].body);
      for (int k = 0; k < OPEN_MAX; k++) begin
        best_valid[k] = arrival.delayed[k] && arrival.delayed_pass[k];
        best_sum[k] = i_sums[l][k];
        best_id[k] = arrival.delayed_id[k];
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
      arrival.live_best_valid = best_valid[0];
      arrival.live_best = best_valid[0] ? best_id[0] : '0;
      o_entries[l] = i_entries[l];
      if (i_single[l]) o_entries[l].body = ENTRY_BODY_W'(arrival);
    end
  end

  // o_next and o_last_time move on with the entries, so the proven time never
  // runs ahead of the partner buffer
  assign o_drain = i_valid && (i_room || i_entry_valid == '0);
  assign o_entry_valid = (i_valid && i_room) ? i_entry_valid : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_next <= '0;
      o_last_valid <= 1'b0;
    end else if (o_drain) begin
      o_next <= i_next;
      if (i_last) o_last_valid <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_drain && i_last) o_last_time <= i_time;
  end

`ifndef SYNTHESIS
  // an entry is written only with room in the partner buffer
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_entry_valid != '0 |-> i_room && i_valid);

  // the proven time never moves back
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_drain && i_last && o_last_valid |-> stamp_at_or_before(
      o_last_time, i_time
  ));
`endif

endmodule
