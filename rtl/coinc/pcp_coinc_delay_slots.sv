module pcp_coinc_delay_slots
  import pcp_pkg::*;
  import pcp_coinc_pkg::*;
#(
    parameter int unsigned LINE_SLOTS = 80
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    output line_id_t                               o_free_id      [         2],
    output logic        [           1:0]           o_free_found,
    input  logic        [           1:0]           i_alloc,
    input  logic        [           1:0]           i_alloc_tag,
    input  crystal_t                               i_alloc_crystal[         2],
    input  logic        [     TOF_W-1:0]           i_alloc_start  [         2],
    input  logic        [           1:0][LOOK-1:0] i_close,
    input  line_close_t                            i_close_state  [         2][LOOK],
    input  logic        [           1:0]           i_close_all,
    input  seq_t                                   i_release,
    input  seq_t                                   i_done,
    output narrow_t                                o_state        [LINE_SLOTS],
    output crystal_t                               o_crystal      [LINE_SLOTS],
    output logic        [     TOF_W-1:0]           o_start        [LINE_SLOTS],
    output logic        [LINE_SLOTS-1:0]           o_tag
);

  logic [LINE_SLOTS-1:0] busy_r;
  logic [LINE_SLOTS-1:0] tag_r;
  narrow_t state_r[LINE_SLOTS];
  seq_t release_r[LINE_SLOTS];
  crystal_t crystal_r[LINE_SLOTS];
  logic [TOF_W-1:0] start_r[LINE_SLOTS];

  // two free slots for the openers of one clock
  always_comb begin
    logic [LINE_SLOTS-1:0] rest;
    rest = ~busy_r;
    for (int k = 0; k < 2; k++) begin
      o_free_found[k] = 1'b0;
      o_free_id[k] = '0;
      for (int s = LINE_SLOTS - 1; s >= 0; s--) begin
        if (rest[s]) begin
          o_free_found[k] = 1'b1;
          o_free_id[k] = line_id_t'(s);
        end
      end
      if (o_free_found[k]) rest[o_free_id[k]] = 1'b0;
    end
  end

  // Taken by an opener, final when its window closes, free once every anchor up
  // to the single after the close is decided. The closes arrive a clock after the
  // match, so a slot named by a close is never free or taken in the same clock.
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < LINE_SLOTS; s++) begin
      if (!i_rst_n) begin
        busy_r[s] <= 1'b0;
      end else begin
        if (busy_r[s] && state_r[s].final_bit && seq_at_or_before(release_r[s], i_done))
          busy_r[s] <= 1'b0;
        for (int k = 0; k < 2; k++) begin
          if (i_alloc[k] && o_free_id[k] == line_id_t'(s)) begin
            busy_r[s] <= 1'b1;
            tag_r[s] <= i_alloc_tag[k];
            crystal_r[s] <= i_alloc_crystal[k];
            start_r[s] <= i_alloc_start[k];
            state_r[s] <= '0;
          end
        end
        for (int t = 0; t < 2; t++) begin
          if (i_close_all[t] && busy_r[s] && tag_r[s] == t[0] && !state_r[s].final_bit) begin
            state_r[s].final_bit <= 1'b1;
            release_r[s] <= i_release;
          end
        end
        for (int t = 0; t < 2; t++) begin
          for (int i = 0; i < LOOK; i++) begin
            if (i_close[t][i] && i_close_state[t][i].id == line_id_t'(s)) begin
              state_r[s].final_bit <= 1'b1;
              state_r[s].mult <= i_close_state[t][i].mult;
              state_r[s].best_valid <= i_close_state[t][i].best_valid;
              state_r[s].best <= i_close_state[t][i].best;
              release_r[s] <= i_release;
            end
          end
        end
      end
    end
  end

  assign o_state = state_r;
  assign o_crystal = crystal_r;
  assign o_start = start_r;
  assign o_tag = tag_r;

`ifndef SYNTHESIS
  initial begin
    assert (LINE_SLOTS <= (1 << LINE_ID_W))
    else $fatal(1, "pcp_coinc_delay_slots: LINE_SLOTS %0d", LINE_SLOTS);
  end

  // a slot is taken only while free
  for (genvar k = 0; k < 2; k++) begin : g_alloc_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_alloc[k] |-> o_free_found[k] && !busy_r[o_free_id[k]]);
  end

  // a close names a taken slot that is not yet final
  for (genvar t = 0; t < 2; t++) begin : g_close_check
    for (genvar i = 0; i < LOOK; i++) begin : g_position
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_close[t][i] |-> busy_r[i_close_state[t][i].id] &&
          !state_r[i_close_state[t][i].id].final_bit);
    end
  end
`endif

endmodule
