module pcp_coinc_delay
  import pcp_pkg::*;
  import pcp_coinc_pkg::*;
#(
    parameter int unsigned LINE_SLOTS = 80,
    parameter int unsigned DELAY_CREDITS = 64
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  pairing_t                     i_settings    [         2],
    input  match_t                       i_lanes       [     LANES],
    input  hand_extra_t                  i_extra       [     LANES],
    input  logic        [           2:0] i_lane_count,
    output logic        [           1:0] o_pop,
    input  logic                         i_room,
    input  logic                         i_idle,
    input  time_t                        i_horizon,
    input  seq_t                         i_done,
    input  logic        [           1:0] i_close_all,
    output entry_t                       o_entries     [     LANES],
    output logic        [     LANES-1:0] o_entry_valid,
    output narrow_t                      o_line_state  [LINE_SLOTS],
    output crystal_t                     o_line_crystal[LINE_SLOTS],
    output logic        [     TOF_W-1:0] o_line_start  [LINE_SLOTS],
    output logic        [LINE_SLOTS-1:0] o_line_tag,
    output logic        [           1:0] o_line_empty,
    output logic                         o_busy,
    output seq_t                         o_next,
    output logic                         o_last_valid,
    output time_t                        o_last_time,
    output logic        [           3:0] o_delay_full,
    output logic        [  CREDIT_W-1:0] o_closed_count
);

  localparam int unsigned LINE_DEPTH = 1 << $clog2(DELAY_CREDITS);
  localparam int unsigned LINE_CW = $clog2(LINE_DEPTH + 1);
  localparam int OPENER_W = $bits(opener_t);

  logic advance;

  // lines
  logic [1:0][1:0] line_push;
  opener_t line_in[2][2];
  logic [1:0][1:0] line_pop;
  opener_t line_head[2][2];
  opener_t line_third[2];
  logic [1:0] third_valid;
  logic [1:0][1:0] line_ready;
  logic [LINE_CW-1:0] line_count[2];
  logic [1:0] load_count[2];
  logic [1:0] load_first;
  logic [1:0] free_count[2];
  logic [1:0][1:0] sweep;

  // admission
  logic [TIME_W-1:START_W-2] base;
  logic [HIGH_PART_W-1:0] base_up;
  line_id_t free_id[2];
  logic [1:0] free_found;
  logic [1:0] alloc;
  logic [1:0] alloc_tag;
  crystal_t alloc_crystal[2];
  logic [TOF_W-1:0] alloc_start[2];
  logic [1:0][1:0] line_close;
  line_id_t line_close_id[2][2];
  logic [CREDIT_W-1:0] pool;
  logic [CREDIT_W-1:0] held;
  delay_lane_t admitted[LANES];
  delay_group_t admitted_group;
  seq_t admit_next;

  // compare
  logic [1:0][LOOK-1:0] load;
  partner_t window[2][LOOK];
  logic [1:0][LOOK-1:0][LOOK-1:0] older;
  logic [1:0][LOOK-1:0][LOOK-1:0] cross_order;
  delay_lane_t compared[LANES];
  delay_group_t compared_group;
  logic [LANES-1:0][1:0][LOOK-1:0] covered;
  logic [LANES-1:0][1:0][LOOK-1:0] passed;
  logic [LANES-1:0][1:0][LOOK-1:0] pass;
  sum_t sum[LANES][2][LOOK];

  // resolve
  logic [1:0][LOOK-1:0] open;
  logic [CREDIT_W-1:0] returned_closed[2];
  logic [CREDIT_W-1:0] returned_extra[2];
  logic [CREDIT_W-1:0] hold_pending;
  logic [PLACE_W-1:0] return_place[2];
  logic [CREDIT_W-1:0] hold_return;
  logic [CREDIT_W-1:0] orphan;
  logic [1:0][LOOK-1:0] close;
  line_close_t close_state[2][LOOK];
  logic [1:0] close_all;
  seq_t release_seq;
  logic resolved_valid;
  logic rank_ready;
  entry_t resolved_entries[LANES];
  logic [LANES-1:0] resolved_single;
  logic [LANES-1:0] resolved_token;
  logic [LANES-1:0][FULL_W-1:0] resolved_window_full;
  logic [LANES-1:0][3:0] resolved_delay_full;
  logic [1:0][LOOK-1:0] resolved_kept[LANES];
  sector_t resolved_sector[LANES];
  energy_t resolved_energy[LANES];
  partner_t resolved_windows[2][LOOK];
  seq_t resolved_next;
  logic resolved_last;
  time_t resolved_time;

  // rank to output
  logic out_valid;
  logic out_drain;
  entry_t out_entries[LANES];
  sum_t out_sums[LANES][OPEN_MAX];
  logic [LANES-1:0] out_entry_valid;
  logic [LANES-1:0] out_single;
  seq_t out_next;
  logic out_last;
  time_t out_time;

  // the three stages move together while the rank stage takes their result
  assign advance = !resolved_valid || rank_ready;

  for (genvar t = 0; t < 2; t++) begin : g_line
    logic [OPENER_W-1:0] data_in[2];
    logic [OPENER_W-1:0] data_out[3];
    logic [2:0] ready;
    assign data_in[0]  = line_in[t][0];
    assign data_in[1]  = line_in[t][1];
    assign line_pop[t] = load_count[t] + {1'b0, sweep[t][0]} + {1'b0, sweep[t][1]};
    pcp_coinc_delay_line #(
        .WIDTH(OPENER_W),
        .DEPTH(LINE_DEPTH)
    ) u_line (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_flush    (i_close_all[t]),
        .i_push     (line_push[t]),
        .i_data     (data_in),
        .i_pop_count(line_pop[t]),
        .o_data     (data_out),
        .o_valid    (ready),
        .o_count    (line_count[t])
    );
    assign line_head[t][0] = opener_t'(data_out[0]);
    assign line_head[t][1] = opener_t'(data_out[1]);
    assign line_third[t]   = opener_t'(data_out[2]);
    assign line_ready[t]   = ready[1:0];
    assign third_valid[t]  = ready[2];
  end

  pcp_coinc_delay_admit #(
      .DELAY_CREDITS(DELAY_CREDITS)
  ) u_admit (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_lanes        (i_lanes),
      .i_extra        (i_extra),
      .i_lane_count   (i_lane_count),
      .o_pop          (o_pop),
      .i_idle         (i_idle),
      .i_horizon      (i_horizon),
      .i_close_all    (i_close_all),
      .i_advance      (advance),
      .i_head         (line_head),
      .i_head_valid   (line_ready),
      .i_third        (line_third),
      .i_third_valid  (third_valid),
      .i_line_count   (line_count),
      .i_free_count   (free_count),
      .o_load_count   (load_count),
      .o_load_first   (load_first),
      .o_sweep        (sweep),
      .o_push         (line_push),
      .o_push_data    (line_in),
      .o_base         (base),
      .o_base_up      (base_up),
      .i_list_open    ({open[1] != '0, open[0] != '0}),
      .i_free_id      (free_id),
      .i_free_found   (free_found),
      .o_alloc        (alloc),
      .o_alloc_tag    (alloc_tag),
      .o_alloc_crystal(alloc_crystal),
      .o_alloc_start  (alloc_start),
      .o_line_close   (line_close),
      .o_line_close_id(line_close_id),
      .i_return_closed(returned_closed),
      .i_return_extra (returned_extra),
      .i_return_place (return_place),
      .i_hold_return  (hold_return),
      .o_pool         (pool),
      .o_held         (held),
      .o_lanes        (admitted),
      .o_group        (admitted_group),
      .o_next         (admit_next)
  );

  pcp_coinc_delay_compare u_compare (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_settings  (i_settings),
      .i_advance   (advance),
      .i_lanes     (admitted),
      .i_group     (admitted_group),
      .i_head      (line_head),
      .i_head_valid(line_ready),
      .i_base      (base),
      .i_base_up   (base_up),
      .i_open      (open),
      .o_free_count(free_count),
      .i_load_count(load_count),
      .i_load_first(load_first),
      .o_load      (load),
      .o_window    (window),
      .o_older     (older),
      .o_cross     (cross_order),
      .o_lanes     (compared),
      .o_group     (compared_group),
      .o_covered   (covered),
      .o_passed    (passed),
      .o_pass      (pass),
      .o_sum       (sum)
  );

  pcp_coinc_delay_resolve #(
      .LINE_CW(LINE_CW)
  ) u_resolve (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_advance      (advance),
      .i_close_all    (i_close_all),
      .i_lanes        (compared),
      .i_group        (compared_group),
      .i_covered      (covered),
      .i_passed       (passed),
      .i_pass         (pass),
      .i_sum          (sum),
      .i_window       (window),
      .i_older        (older),
      .i_cross        (cross_order),
      .i_load         (load),
      .i_line_count   (line_count),
      .i_release      (admit_next),
      .o_open         (open),
      .o_return_closed(returned_closed),
      .o_return_extra (returned_extra),
      .o_return_place (return_place),
      .o_hold_return  (hold_return),
      .o_hold_pending (hold_pending),
      .o_orphan       (orphan),
      .o_close        (close),
      .o_close_state  (close_state),
      .o_close_all    (close_all),
      .o_release      (release_seq),
      .o_closed_count (o_closed_count),
      .o_valid        (resolved_valid),
      .o_entries      (resolved_entries),
      .o_single       (resolved_single),
      .o_token        (resolved_token),
      .o_window_full  (resolved_window_full),
      .o_delay_full   (resolved_delay_full),
      .o_kept         (resolved_kept),
      .o_sector       (resolved_sector),
      .o_energy       (resolved_energy),
      .o_windows      (resolved_windows),
      .o_next         (resolved_next),
      .o_last         (resolved_last),
      .o_time         (resolved_time)
  );

  pcp_coinc_delay_slots #(
      .LINE_SLOTS(LINE_SLOTS)
  ) u_slots (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_free_id      (free_id),
      .o_free_found   (free_found),
      .i_alloc        (alloc),
      .i_alloc_tag    (alloc_tag),
      .i_alloc_crystal(alloc_crystal),
      .i_alloc_start  (alloc_start),
      .i_close        (close),
      .i_close_state  (close_state),
      .i_close_all    (close_all),
      .i_line_close   (line_close),
      .i_line_close_id(line_close_id),
      .i_release      (release_seq),
      .i_done         (i_done),
      .o_state        (o_line_state),
      .o_crystal      (o_line_crystal),
      .o_start        (o_line_start),
      .o_tag          (o_line_tag)
  );

  pcp_coinc_delay_rank u_rank (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_settings   (i_settings),
      .i_valid      (resolved_valid),
      .o_ready      (rank_ready),
      .i_entries    (resolved_entries),
      .i_single     (resolved_single),
      .i_token      (resolved_token),
      .i_window_full(resolved_window_full),
      .i_delay_full (resolved_delay_full),
      .i_kept       (resolved_kept),
      .i_sector     (resolved_sector),
      .i_energy     (resolved_energy),
      .i_windows    (resolved_windows),
      .i_next       (resolved_next),
      .i_last       (resolved_last),
      .i_time       (resolved_time),
      .i_drain      (out_drain),
      .o_valid      (out_valid),
      .o_entries    (out_entries),
      .o_sums       (out_sums),
      .o_entry_valid(out_entry_valid),
      .o_single     (out_single),
      .o_next       (out_next),
      .o_last       (out_last),
      .o_time       (out_time),
      .o_delay_full (o_delay_full)
  );

  pcp_coinc_delay_best u_best (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (out_valid),
      .o_drain      (out_drain),
      .i_entries    (out_entries),
      .i_sums       (out_sums),
      .i_entry_valid(out_entry_valid),
      .i_single     (out_single),
      .i_next       (out_next),
      .i_last       (out_last),
      .i_time       (out_time),
      .i_room       (i_room),
      .o_entries    (o_entries),
      .o_entry_valid(o_entry_valid),
      .o_next       (o_next),
      .o_last_valid (o_last_valid),
      .o_last_time  (o_last_time)
  );

  // a window is open while it has a slot or waits in its line
  assign o_line_empty[0] = open[0] == '0 && line_count[0] == '0;
  assign o_line_empty[1] = open[1] == '0 && line_count[1] == '0;

  // singles that the admission took or compares and that have not resolved
  always_comb begin
    o_busy = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      if (admitted[l].kind inside {LANE_LIVE, LANE_DROPPED, LANE_TOKEN, LANE_PROBE} ||
          compared[l].kind inside {LANE_LIVE, LANE_DROPPED, LANE_TOKEN, LANE_PROBE})
        o_busy = 1'b1;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (LINE_SLOTS >= DELAY_CREDITS + 2 && LINE_SLOTS <= (1 << LINE_ID_W))
    else $fatal(1, "pcp_coinc_delay: LINE_SLOTS %0d", LINE_SLOTS);
  end

  // Every credit is held by a window in a slot or a line, by a window closed
  // in its line whose credit is on its way to the resolve stage, by the pool,
  // held back to a place, waiting for the next live single, or on its way
  // from the hold to the pool.
  logic [CREDIT_W-1:0] in_flight;
  logic [CREDIT_W-1:0] open_count;

  always_comb begin
    in_flight = '0;
    for (int l = 0; l < LANES; l++) begin
      in_flight = in_flight + CREDIT_W'(admitted[l].swept) + CREDIT_W'(compared[l].swept);
    end
    open_count = CREDIT_W'(ones(16'(open[0]))) + CREDIT_W'(ones(16'(open[1]))) +
        CREDIT_W'(line_count[0]) + CREDIT_W'(line_count[1]);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      open_count + in_flight + pool + held + orphan + hold_return + hold_pending ==
      CREDIT_W'(DELAY_CREDITS));

  // the stages move only while the rank stage takes their result
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pop != '0 |-> advance);
`endif

endmodule
