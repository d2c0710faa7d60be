module pcp_beat_mark_search
  import pcp_pkg::*;
  import pcp_beat_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  time_t        i_local_time,
    input  time_t        i_commit_time,
    input  time_t        i_request_time,
    input  logic  [31:0] i_commit_guard,
    output time_t        o_mark,
    output time_t        o_next_commit_time,
    output logic         o_guard_met
);

  localparam half_t MARK_PERIOD_LOW = TIME_MARK_PERIOD[HALF_W-1:0];
  localparam half_t MARK_PERIOD_HIGH = TIME_MARK_PERIOD[TIME_W-1:HALF_W];

  // next time mark
  time_t mark_r;
  logic [1:0] mark_moved_r;
  logic mark_move;
  logic [HALF_W:0] mark_step_low_r;
  time_t mark_step_r;

  // the guard and the following mark, a half of each sum per clock
  half_t gap_low_r;
  logic gap_borrow_r;
  half_t gap_high_r;
  half_t step_low_r;
  logic step_carry_r;
  half_t step_high_r;
  time_t guard_gap;

  // The sum takes two clocks, a half in each, so the mark moves at most every
  // third clock. Local time moves far less than a mark period in that time.
  assign mark_move = (mark_moved_r == '0) && earlier(mark_r, i_local_time);

  // The halves are summed every clock. The classifier holds the commit and
  // request times for the two clocks of a search step and reads the results
  // in the third.
  assign guard_gap = {gap_high_r, gap_low_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_r <= TIME_MARK_PERIOD;
      mark_moved_r <= '1;
      mark_step_low_r <= '0;
      mark_step_r <= '0;
      gap_low_r <= '0;
      gap_borrow_r <= 1'b0;
      gap_high_r <= '0;
      step_low_r <= '0;
      step_carry_r <= 1'b0;
      step_high_r <= '0;
    end else begin
      if (mark_move) begin
        mark_r <= mark_step_r;
      end
      mark_moved_r <= {mark_moved_r[0], mark_move};
      mark_step_low_r <= {1'b0, mark_r[HALF_W-1:0]} + {1'b0, MARK_PERIOD_LOW};
      mark_step_r <= {
        mark_r[TIME_W-1:HALF_W] + MARK_PERIOD_HIGH + half_t'(mark_step_low_r[HALF_W]),
        mark_step_low_r[HALF_W-1:0]
      };

      {gap_borrow_r, gap_low_r} <= {1'b0, i_commit_time[HALF_W-1:0]} -
          {1'b0, i_request_time[HALF_W-1:0]};
      {step_carry_r, step_low_r} <= {1'b0, i_commit_time[HALF_W-1:0]} + {1'b0, MARK_PERIOD_LOW};
      gap_high_r <= i_commit_time[TIME_W-1:HALF_W] - i_request_time[TIME_W-1:HALF_W] -
          half_t'(gap_borrow_r);
      step_high_r <= i_commit_time[TIME_W-1:HALF_W] + MARK_PERIOD_HIGH + half_t'(step_carry_r);
    end
  end

  assign o_mark = mark_r;
  assign o_next_commit_time = {step_high_r, step_low_r};
  assign o_guard_met = at_least(TREE_W'(guard_gap), TREE_W'(i_commit_guard));

`ifndef SYNTHESIS
  a_mark_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   mark_moved_r == '0 |-> mark_step_r == mark_r + TIME_MARK_PERIOD)
  else $error("pcp_beat_mark_search: next mark differs from the mark plus a period");
`endif

endmodule
