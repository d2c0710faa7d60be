module pcp_coinc_pairing_formal
  import pcp_pkg::*;
#(
    parameter int SINGLES = 4,
    parameter int WINDOW = 250,
    parameter int DELAY = 8000,
    parameter int SPAN_W = 14,
    parameter logic [TIME_W-1:0] BASE = 48'd1_000_000,
    parameter int RESET_CYCLES = 2,
    parameter int STOP = 5,
    // steps of the bounded check; the last one checks that every pair is out
    parameter int DEPTH = 18,
    // Off, two singles are offered on every clock from reset, the output is
    // always ready and the horizon lies just before the next single.
    parameter bit FREE_TIMING = 1'b0
) (
    input logic            i_clk,
    input logic [     1:0] i_offer,
    input logic [SPAN_W:0] i_horizon,
    input logic            i_ready
);

  localparam int CHECK = DEPTH - 1;
  localparam int INDEX_W = $clog2(SINGLES + 1);
  localparam int CYCLE_W = $clog2(CHECK + 2);
  localparam logic [SPAN_W:0] HORIZON_FINAL = '1;
  localparam int PAIRS_W = $clog2(SINGLES * SINGLES + 1);

  // times on both sides of each window edge
  localparam logic [SPAN_W-1:0] OFFSETS[8] = '{
      SPAN_W'(0),
      SPAN_W'(WINDOW / 2),
      SPAN_W'(WINDOW),
      SPAN_W'(WINDOW + 1),
      SPAN_W'(DELAY),
      SPAN_W'(DELAY + WINDOW / 2),
      SPAN_W'(DELAY + WINDOW),
      SPAN_W'(DELAY + WINDOW + 1)
  };

  // free choices fixed for the whole trace
  logic [        2:0] choice_r [SINGLES];
  logic [        1:0] sector_r [SINGLES];
  logic [INDEX_W-1:0] first_r;
  logic [INDEX_W-1:0] second_r;

  always_ff @(posedge i_clk) begin
    choice_r <= choice_r;
    sector_r <= sector_r;
    first_r  <= first_r;
    second_r <= second_r;
  end

  // reset and cycle count
  logic [CYCLE_W-1:0] cycle_r = '0;
  logic               rst_n;

  assign rst_n = cycle_r >= CYCLE_W'(RESET_CYCLES);

  always_ff @(posedge i_clk) begin
    if (cycle_r != '1) cycle_r <= cycle_r + 1'b1;
  end

  // unit under test
  item_t                          in_items  [LANES];
  logic         [LANES-1:0]       in_valid;
  logic                           in_ready;
  time_t                          horizon;
  tm_settings_t                   settings  [    2];
  item_t                          out_items [LANES];
  logic         [LANES-1:0]       out_valid;
  logic                           out_ready;
  logic                           retire;
  logic         [      4:0][31:0] counts;

  // sizes of a reduced unit, such as -DCOINC_PARAMS=.SLOT_DEPTH(8)
`ifndef COINC_PARAMS
  `define COINC_PARAMS
`endif

  pcp_coinc #(`COINC_PARAMS) dut (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_items       (in_items),
      .i_valid       (in_valid),
      .o_ready       (in_ready),
      .i_horizon     (horizon),
      .i_tm_settings (settings),
      .i_tm_cur_tag  (1'b0),
      .i_tm_pending  (1'b0),
      .o_items       (out_items),
      .o_valid       (out_valid),
      .i_ready       (out_ready),
      .o_epoch_retire(retire),
      .o_counts      (counts)
  );

  // settings: ALL, every sector pair passing
  always_comb begin
    settings[0] = '0;
    settings[0].window = WINDOW_W'(WINDOW);
    settings[0].delay = DELAY_W'(DELAY);
    settings[0].policy = POLICY_ALL;
    settings[0].fov_mask = '1;
    settings[1] = settings[0];
  end

  function automatic logic [SPAN_W-1:0] offset_of(int index);
    return OFFSETS[choice_r[index]];
  endfunction

  function automatic time_t stamp_of(int index);
    return BASE + time_t'(offset_of(index));
  endfunction

  // every single on its own crystal
  function automatic crystal_t crystal_of(int index);
    return crystal_t'({2'b00, sector_r[index], 9'd0, 2'(index)});
  endfunction

  function automatic item_t single_of(int index);
    item_t item;
    item = '0;
    item.kind = ITEM_SINGLE;
    item.stamp = stamp_of(index);
    item.sector = sector_t'(sector_r[index]);
    item.crystal_a = crystal_of(index);
    item.energy = energy_t'(1000);
    return item;
  endfunction

  // input lanes
  logic [INDEX_W-1:0] taken_r;
  logic [INDEX_W-1:0] taken_nxt;
  logic [SPAN_W:0] horizon_r;
  logic [1:0] offer;
  logic [SPAN_W:0] horizon_offset;
  logic ready;

  always_comb begin
    offer = i_offer;
    horizon_offset = i_horizon;
    ready = i_ready;
    if (!FREE_TIMING) begin
      offer = 2'b11;
      horizon_offset = HORIZON_FINAL;
      for (int i = SINGLES - 1; i >= 0; i--) begin
        if (INDEX_W'(i) >= taken_r) horizon_offset = (SPAN_W + 1)'(offset_of(i));
      end
      ready = 1'b1;
    end
  end

  always_comb begin
    in_valid = '0;
    in_items[0] = '0;
    in_items[1] = '0;
    for (int i = 0; i < SINGLES; i++) begin
      if (INDEX_W'(i) == taken_r) in_items[0] = single_of(i);
      if (INDEX_W'(i) == taken_r + 1'b1) in_items[1] = single_of(i);
    end
    if (rst_n && offer[0] && taken_r < INDEX_W'(SINGLES)) in_valid[0] = 1'b1;
    if (in_valid[0] && offer[1] && taken_r + 1'b1 < INDEX_W'(SINGLES)) in_valid[1] = 1'b1;
    taken_nxt = taken_r;
    if (in_ready) taken_nxt = taken_r + INDEX_W'(in_valid[0]) + INDEX_W'(in_valid[1]);
  end

  assign horizon   = BASE - 1'b1 + time_t'(horizon_offset);
  assign out_ready = ready;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      taken_r   <= '0;
      horizon_r <= '0;
    end else begin
      taken_r   <= taken_nxt;
      horizon_r <= horizon_offset;
    end
  end

  // expected pairs
  function automatic logic prompt_due(int a, int b);
    return offset_of(b) - offset_of(a) <= (SPAN_W + 1)'(WINDOW);
  endfunction

  function automatic logic delayed_due(int a, int c);
    logic [SPAN_W+1:0] start;
    start = (SPAN_W + 2)'(offset_of(a)) + (SPAN_W + 2)'(DELAY);
    return (SPAN_W + 2)'(offset_of(
        c
    )) >= start && (SPAN_W + 2)'(offset_of(
        c
    )) <= start + (SPAN_W + 2)'(WINDOW);
  endfunction

  logic               watched_prompt;
  logic               watched_delayed;
  logic [PAIRS_W-1:0] pairs_due;

  always_comb begin
    watched_prompt  = 1'b0;
    watched_delayed = 1'b0;
    pairs_due       = '0;
    for (int a = 0; a < SINGLES; a++) begin
      for (int b = a + 1; b < SINGLES; b++) begin
        pairs_due = pairs_due + PAIRS_W'(prompt_due(a, b)) + PAIRS_W'(delayed_due(a, b));
        if (INDEX_W'(a) == first_r && INDEX_W'(b) == second_r) begin
          watched_prompt  = prompt_due(a, b);
          watched_delayed = delayed_due(a, b);
        end
      end
    end
  end

  // pairs that leave
  crystal_t watched_low;
  crystal_t watched_high;
  time_t    watched_key;

  always_comb begin
    watched_low  = '0;
    watched_high = '0;
    watched_key  = '0;
    for (int i = 0; i < SINGLES; i++) begin
      if (INDEX_W'(i) == first_r) watched_low = crystal_of(i);
      if (INDEX_W'(i) == second_r) begin
        watched_high = crystal_of(i);
        watched_key  = stamp_of(i);
      end
    end
    if (watched_high < watched_low) {watched_low, watched_high} = {watched_high, watched_low};
  end

  logic [        1:0] prompts_out;
  logic [        1:0] delayeds_out;
  logic [PAIRS_W-1:0] pairs_out;
  logic [        1:0] prompts_out_r;
  logic [        1:0] delayeds_out_r;
  logic [PAIRS_W-1:0] pairs_out_r;

  logic               watched;

  always_comb begin
    prompts_out  = prompts_out_r;
    delayeds_out = delayeds_out_r;
    pairs_out    = pairs_out_r;
    for (int lane = 0; lane < LANES; lane++) begin
      watched = 1'b0;
      if (out_valid[lane] && out_ready && rst_n) begin
        watched = out_items[lane].crystal_a == watched_low
            && out_items[lane].crystal_b == watched_high && out_items[lane].stamp == watched_key;
        if (out_items[lane].kind == ITEM_PROMPT || out_items[lane].kind == ITEM_DELAYED) begin
          pairs_out = pairs_out + 1'b1;
        end
        if (watched && out_items[lane].kind == ITEM_PROMPT) prompts_out = prompts_out + 1'b1;
        if (watched && out_items[lane].kind == ITEM_DELAYED) delayeds_out = delayeds_out + 1'b1;
      end
    end
  end

  logic complete_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      prompts_out_r  <= '0;
      delayeds_out_r <= '0;
      pairs_out_r    <= '0;
      complete_r     <= 1'b0;
    end else begin
      prompts_out_r  <= prompts_out;
      delayeds_out_r <= delayeds_out;
      pairs_out_r    <= pairs_out;
      if (cycle_r == CYCLE_W'(STOP) && taken_r == INDEX_W'(SINGLES)) complete_r <= 1'b1;
    end
  end

  // environment
  always_comb begin
    for (int i = 0; i + 1 < SINGLES; i++) assume (choice_r[i] <= choice_r[i+1]);
    assume (first_r < second_r && second_r < INDEX_W'(SINGLES));
    if (FREE_TIMING && rst_n) begin
      assume (i_horizon >= horizon_r);
      for (int i = 0; i < SINGLES; i++) begin
        if (INDEX_W'(i) >= taken_r) assume (i_horizon <= (SPAN_W + 1)'(offset_of(i)));
      end
    end
    if (FREE_TIMING && cycle_r >= CYCLE_W'(STOP)) begin
      assume (i_ready);
      if (taken_r == INDEX_W'(SINGLES)) assume (i_horizon == HORIZON_FINAL);
    end
  end

  // pairing
  always_comb begin
    if (rst_n) begin
      assert (prompts_out <= 2'(watched_prompt));
      assert (delayeds_out <= 2'(watched_delayed));
      assert (pairs_out <= pairs_due);
      assert (counts[pcp_reg_pkg::COINC_COUNT_WINDOW_FULL] == '0);
      assert (counts[pcp_reg_pkg::COINC_COUNT_DELAY_FULL] == '0);
    end
    // keeps the check at the last step from passing vacuously
    if (!FREE_TIMING && cycle_r == CYCLE_W'(STOP)) assert (taken_r == INDEX_W'(SINGLES));
    if (cycle_r == CYCLE_W'(CHECK) && complete_r) begin
      assert (prompts_out_r == 2'(watched_prompt));
      assert (delayeds_out_r == 2'(watched_delayed));
      assert (pairs_out_r == pairs_due);
    end
  end

endmodule
