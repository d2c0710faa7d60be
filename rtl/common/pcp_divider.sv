module pcp_divider #(
    parameter int unsigned NUM_W = 16,
    parameter int unsigned DEN_W = 16,
    localparam int unsigned CW = $clog2(NUM_W + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_start,
    input  logic [NUM_W-1:0] i_num,
    input  logic [DEN_W-1:0] i_den,
    output logic             o_busy,
    output logic             o_done,
    output logic [NUM_W-1:0] o_quotient,
    output logic [DEN_W-1:0] o_remainder,
    output logic             o_div_zero
);

  logic busy_q, busy_nxt;
  logic done_q, done_nxt;
  logic div_zero_q, div_zero_nxt;
  logic [CW-1:0] steps_q, steps_nxt;
  logic [NUM_W-1:0] quo_q, quo_nxt;  // numerator bits shift out, quotient bits in
  logic [DEN_W-1:0] rem_q, rem_nxt;
  logic [DEN_W-1:0] den_q, den_nxt;
  localparam int unsigned DIFF_W = DEN_W + 2;
  localparam int unsigned LOW_W = DIFF_W / 2;
  localparam int unsigned HIGH_W = DIFF_W - LOW_W;

  logic [DEN_W:0] trial;
  logic [DIFF_W-1:0] trial_ext;
  logic [DIFF_W-1:0] den_ext;
  logic [LOW_W:0] diff_low;
  logic [HIGH_W-1:0] diff_high_nb;
  logic [HIGH_W-1:0] diff_high_b;
  // bit DEN_W of a difference that fits is always clear
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DIFF_W-1:0] diff;
  /* verilator lint_on UNUSEDSIGNAL */
  logic fits;

  // the borrow of the one subtraction decides the step, so no compare chain
  // runs beside it
  assign trial        = {rem_q, quo_q[NUM_W-1]};
  assign trial_ext    = {1'b0, trial};
  assign den_ext      = {2'b00, den_q};

  // carry select on the upper half, so the borrow chain is about half the
  // divisor width before the select of every remainder bit
  assign diff_low     = {1'b0, trial_ext[LOW_W-1:0]} - {1'b0, den_ext[LOW_W-1:0]};
  assign diff_high_nb = trial_ext[DIFF_W-1:LOW_W] - den_ext[DIFF_W-1:LOW_W];
  assign diff_high_b  = trial_ext[DIFF_W-1:LOW_W] - den_ext[DIFF_W-1:LOW_W] - HIGH_W'(1);
  assign diff         = {diff_low[LOW_W] ? diff_high_b : diff_high_nb, diff_low[LOW_W-1:0]};
  assign fits         = !diff[DIFF_W-1];

  always_comb begin
    busy_nxt     = busy_q;
    done_nxt     = 1'b0;
    div_zero_nxt = div_zero_q;
    steps_nxt    = steps_q;
    quo_nxt      = quo_q;
    rem_nxt      = rem_q;
    den_nxt      = den_q;
    if (busy_q) begin
      rem_nxt   = fits ? diff[DEN_W-1:0] : trial[DEN_W-1:0];
      quo_nxt   = {quo_q[NUM_W-2:0], fits};
      steps_nxt = steps_q - 1'b1;
      if (steps_q == CW'(1)) begin
        busy_nxt = 1'b0;
        done_nxt = 1'b1;
      end
    end else if (i_start) begin
      // a zero divisor gives an all-ones quotient and i_num cut to DEN_W bits as remainder
      busy_nxt     = 1'b1;
      div_zero_nxt = (i_den == '0);
      steps_nxt    = CW'(NUM_W);
      quo_nxt      = i_num;
      rem_nxt      = '0;
      den_nxt      = i_den;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_q     <= 1'b0;
      done_q     <= 1'b0;
      div_zero_q <= 1'b0;
      steps_q    <= '0;
      quo_q      <= '0;
      rem_q      <= '0;
      den_q      <= '0;
    end else begin
      busy_q     <= busy_nxt;
      done_q     <= done_nxt;
      div_zero_q <= div_zero_nxt;
      steps_q    <= steps_nxt;
      quo_q      <= quo_nxt;
      rem_q      <= rem_nxt;
      den_q      <= den_nxt;
    end
  end

  assign o_busy      = busy_q;
  assign o_done      = done_q;
  assign o_quotient  = quo_q;
  assign o_remainder = rem_q;
  assign o_div_zero  = div_zero_q;

  // assertions
  if (NUM_W < 2 || DEN_W < 1) begin : g_bad_width
    $error("pcp_divider: NUM_W must be at least 2 and DEN_W at least 1");
  end

  a_no_start_when_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy)
  else $error("pcp_divider: start while busy");

  a_done_one_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done)
  else $error("pcp_divider: done longer than one clock");

  a_rem_below_den :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done && !o_div_zero |->
                   (o_remainder < den_q))
  else $error("pcp_divider: remainder not below the divisor");

endmodule
