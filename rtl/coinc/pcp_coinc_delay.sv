module pcp_coinc_delay
  import pcp_pkg::*;
  import pcp_coinc_pkg::*;
#(
    parameter int unsigned LINE_SLOTS = 80,
    parameter int unsigned DELAY_CREDITS = 64
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  pairing_t                  i_settings    [         2],
    input  match_t                    i_lanes       [     LANES],
    input  logic     [           2:0] i_lane_count,
    output logic     [           1:0] o_pop,
    input  logic                      i_room,
    input  logic                      i_idle,
    input  time_t                     i_horizon,
    input  seq_t                      i_done,
    input  logic     [           1:0] i_close_all,
    output entry_t                    o_entries     [     LANES],
    output logic     [     LANES-1:0] o_entry_valid,
    output narrow_t                   o_line_state  [LINE_SLOTS],
    output crystal_t                  o_line_crystal[LINE_SLOTS],
    output logic     [     TOF_W-1:0] o_line_start  [LINE_SLOTS],
    output logic     [LINE_SLOTS-1:0] o_line_tag,
    output logic     [           1:0] o_line_empty,
    output seq_t                      o_next,
    output logic                      o_last_valid,
    output time_t                     o_last_time,
    output logic     [           3:0] o_delay_full,
    output logic     [  CREDIT_W-1:0] o_closed_count
);

  // match to slots
  line_id_t free_id[2];
  logic [1:0] free_found;
  logic [1:0] alloc;
  logic [1:0] alloc_tag;
  crystal_t alloc_crystal[2];
  logic [TOF_W-1:0] alloc_start[2];
  logic [1:0][LOOK-1:0] close;
  line_close_t close_state[2][LOOK];
  logic [1:0] close_all;
  seq_t release_seq;

  // match to rank
  logic match_valid;
  logic rank_ready;
  entry_t match_entries[LANES];
  logic [LANES-1:0] match_single;
  logic [LANES-1:0] match_token;
  logic [LANES-1:0][FULL_W-1:0] match_window_full;
  logic [LANES-1:0][3:0] match_delay_full;
  logic [1:0][LOOK-1:0] match_kept[LANES];
  sector_t match_sector[LANES];
  energy_t match_energy[LANES];
  partner_t match_windows[2][LOOK];
  seq_t match_next;
  logic match_last;
  time_t match_time;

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

  pcp_coinc_delay_match #(
      .DELAY_CREDITS(DELAY_CREDITS)
  ) u_match (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_settings     (i_settings),
      .i_lanes        (i_lanes),
      .i_lane_count   (i_lane_count),
      .o_pop          (o_pop),
      .i_idle         (i_idle),
      .i_horizon      (i_horizon),
      .i_close_all    (i_close_all),
      .i_advance      (rank_ready),
      .i_free_id      (free_id),
      .i_free_found   (free_found),
      .o_alloc        (alloc),
      .o_alloc_tag    (alloc_tag),
      .o_alloc_crystal(alloc_crystal),
      .o_alloc_start  (alloc_start),
      .o_close        (close),
      .o_close_state  (close_state),
      .o_close_all    (close_all),
      .o_release      (release_seq),
      .o_valid        (match_valid),
      .o_entries      (match_entries),
      .o_single       (match_single),
      .o_token        (match_token),
      .o_window_full  (match_window_full),
      .o_delay_full   (match_delay_full),
      .o_kept         (match_kept),
      .o_sector       (match_sector),
      .o_energy       (match_energy),
      .o_windows      (match_windows),
      .o_next         (match_next),
      .o_last         (match_last),
      .o_time         (match_time),
      .o_line_empty   (o_line_empty),
      .o_closed_count (o_closed_count)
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
      .i_valid      (match_valid),
      .o_ready      (rank_ready),
      .i_entries    (match_entries),
      .i_single     (match_single),
      .i_token      (match_token),
      .i_window_full(match_window_full),
      .i_delay_full (match_delay_full),
      .i_kept       (match_kept),
      .i_sector     (match_sector),
      .i_energy     (match_energy),
      .i_windows    (match_windows),
      .i_next       (match_next),
      .i_last       (match_last),
      .i_time       (match_time),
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

`ifndef SYNTHESIS
  initial begin
    assert (LINE_SLOTS >= DELAY_CREDITS + 2 && LINE_SLOTS <= (1 << LINE_ID_W))
    else $fatal(1, "pcp_coinc_delay: LINE_SLOTS %0d", LINE_SLOTS);
  end

  // the stage registers move only forward
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pop != '0 |-> rank_ready);
`endif

endmodule
