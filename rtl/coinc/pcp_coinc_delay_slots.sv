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
    input  logic        [           1:0][     1:0] i_line_close,
    input  line_id_t                               i_line_close_id[         2][   2],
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

  // Two free slots are offered to the match from registers. The next offer is
  // the lowest and the highest free slot of the registered busy mask without
  // the slots on offer, each found by a tree, and the allocations of the clock
  // only choose which of them are kept.
  localparam int SEARCH_W = 1 << LINE_ID_W;

  line_id_t offer_id_r[2];
  logic [1:0] offer_r;
  line_id_t found_id[2];
  logic [1:0] found;

  // An allocation is written into its slot a clock later, off the admission's
  // paths, and its slot stays out of the search until then.
  logic [1:0] alloc_r;
  line_id_t alloc_id_r[2];
  logic [1:0] alloc_tag_r;
  crystal_t alloc_crystal_r[2];
  logic [TOF_W-1:0] alloc_start_r[2];

  always_comb begin
    logic [SEARCH_W-1:0] rest;
    logic [SEARCH_W-1:0] low_valid;
    logic [SEARCH_W-1:0] high_valid;
    line_id_t low_id[SEARCH_W];
    line_id_t high_id[SEARCH_W];
    rest = '0;
    rest[LINE_SLOTS-1:0] = ~busy_r;
    for (int k = 0; k < 2; k++) begin
      if (offer_r[k]) rest[offer_id_r[k]] = 1'b0;
      if (alloc_r[k]) rest[alloc_id_r[k]] = 1'b0;
    end
    low_valid  = rest;
    high_valid = rest;
    for (int s = 0; s < SEARCH_W; s++) begin
      low_id[s]  = '0;
      high_id[s] = '0;
    end
    for (int level = 0; level < LINE_ID_W; level++) begin
      for (int s = 0; s < (SEARCH_W >> (level + 1)); s++) begin
        if (low_valid[2*s]) begin
          low_id[s] = low_id[2*s];
        end else begin
          low_id[s] = low_id[2*s+1];
          low_id[s][level] = 1'b1;
        end
        if (high_valid[2*s+1]) begin
          high_id[s] = high_id[2*s+1];
          high_id[s][level] = 1'b1;
        end else begin
          high_id[s] = high_id[2*s];
        end
        low_valid[s]  = low_valid[2*s] || low_valid[2*s+1];
        high_valid[s] = high_valid[2*s] || high_valid[2*s+1];
      end
    end
    found_id[0] = low_id[0];
    found_id[1] = high_id[0];
    found[0] = low_valid[0];
    found[1] = low_valid[0] && low_id[0] != high_id[0];
  end

  // offers left over first, then the new ones
  line_id_t offer_id_nxt[2];
  logic [1:0] offer_nxt;

  always_comb begin
    line_id_t pick_id[4];
    logic [3:0] pick;
    logic [1:0] filled;
    pick_id = '{offer_id_r[0], offer_id_r[1], found_id[0], found_id[1]};
    pick = {found, offer_r & ~i_alloc};
    filled = '0;
    offer_id_nxt = offer_id_r;
    offer_nxt = '0;
    for (int c = 0; c < 4; c++) begin
      if (pick[c] && filled != 2'd2) begin
        offer_id_nxt[filled[0]] = pick_id[c];
        offer_nxt[filled[0]] = 1'b1;
        filled = filled + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_r <= '0;
      alloc_r <= '0;
    end else begin
      offer_r <= offer_nxt;
      alloc_r <= i_alloc;
    end
  end

  always_ff @(posedge i_clk) begin
    offer_id_r <= offer_id_nxt;
    alloc_id_r <= offer_id_r;
    alloc_tag_r <= i_alloc_tag;
    alloc_crystal_r <= i_alloc_crystal;
    alloc_start_r <= i_alloc_start;
  end

  assign o_free_id = offer_id_r;
  assign o_free_found = offer_r;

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
          if (alloc_r[k] && alloc_id_r[k] == line_id_t'(s)) begin
            busy_r[s] <= 1'b1;
            tag_r[s] <= alloc_tag_r[k];
            crystal_r[s] <= alloc_crystal_r[k];
            start_r[s] <= alloc_start_r[k];
            state_r[s] <= '0;
          end
        end
        for (int t = 0; t < 2; t++) begin
          if (i_close_all[t] && busy_r[s] && tag_r[s] == t[0] && !state_r[s].final_bit) begin
            state_r[s].final_bit <= 1'b1;
            release_r[s] <= i_release;
          end
        end
        // a window closed in its line was never matched
        for (int t = 0; t < 2; t++) begin
          for (int h = 0; h < 2; h++) begin
            if (i_line_close[t][h] && i_line_close_id[t][h] == line_id_t'(s)) begin
              state_r[s].final_bit <= 1'b1;
              release_r[s] <= i_release;
            end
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

  // a slot is taken only while free and on offer, and the two offers differ
  for (genvar k = 0; k < 2; k++) begin : g_alloc_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_alloc[k] |-> offer_r[k] && !busy_r[offer_id_r[k]]);
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        offer_r[k] |-> !busy_r[offer_id_r[k]] && offer_id_r[k] < line_id_t'(LINE_SLOTS));
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      offer_r[1] |-> offer_r[0] && offer_id_r[0] != offer_id_r[1]);

  // a close names a taken slot that is not yet final
  for (genvar t = 0; t < 2; t++) begin : g_line_close_check
    for (genvar h = 0; h < 2; h++) begin : g_head
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_line_close[t][h] |-> busy_r[i_line_close_id[t][h]] &&
          !state_r[i_line_close_id[t][h]].final_bit);
    end
  end

  for (genvar t = 0; t < 2; t++) begin : g_close_check
    for (genvar i = 0; i < LOOK; i++) begin : g_position
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_close[t][i] |-> busy_r[i_close_state[t][i].id] &&
          !state_r[i_close_state[t][i].id].final_bit);
    end
  end
`endif

endmodule
