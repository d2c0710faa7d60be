module pcp_ecg_slope_divider #(
    parameter  int unsigned NUM_W = 94,
    parameter  int unsigned DEN_W = 50,
    parameter  int unsigned QUO_W = 48,
    localparam int unsigned CW    = $clog2(QUO_W + 2)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_start,
    input  logic [NUM_W-1:0] i_num,
    input  logic [DEN_W-1:0] i_den,
    output logic             o_busy,
    output logic             o_done,
    output logic [QUO_W-1:0] o_quotient
);

  localparam int unsigned SUM_W = DEN_W + 2;
  localparam int unsigned LOW_W = SUM_W / 2;
  localparam int unsigned HIGH_W = SUM_W - LOW_W;
  localparam int unsigned HEAD_W = NUM_W - QUO_W - 1;

  logic busy_r;
  logic high_r;
  logic done_r;
  logic [CW-1:0] steps_r;
  logic [QUO_W:0] quo_r;
  logic [DEN_W:0] rem_r;
  logic [DEN_W-1:0] den_r;
  logic [LOW_W-1:0] low_r;
  logic carry_r;

  logic rem_negative;
  logic [SUM_W-1:0] shifted;
  logic [SUM_W-1:0] operand;
  logic [LOW_W:0] low_sum;
  logic [HIGH_W-1:0] high_sum;
  logic [SUM_W-1:0] sum;

  // non-restoring steps of two clocks
  // The add is made in two halves, the low half first with its carry in a register, because
  // the full add does not fit one clock. Only QUO_W + 1 quotient bits are formed, from the
  // numerator bits above them as the first remainder, and a first bit of one saturates.
  assign rem_negative = rem_r[DEN_W];
  assign shifted = {rem_r, quo_r[QUO_W]};
  assign operand = rem_negative ? {2'b00, den_r} : ~{2'b00, den_r};
  assign low_sum = {1'b0, shifted[LOW_W-1:0]} + {1'b0, operand[LOW_W-1:0]} +
      (LOW_W + 1)'(!rem_negative);
  assign high_sum = shifted[SUM_W-1:LOW_W] + operand[SUM_W-1:LOW_W] + HIGH_W'(carry_r);
  assign sum = {high_sum, low_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= 1'b0;
      high_r  <= 1'b0;
      done_r  <= 1'b0;
      steps_r <= '0;
      quo_r   <= '0;
      rem_r   <= '0;
      den_r   <= '0;
      low_r   <= '0;
      carry_r <= 1'b0;
    end else begin
      done_r <= 1'b0;
      if (busy_r && !high_r) begin
        {carry_r, low_r} <= low_sum;
        high_r <= 1'b1;
      end else if (busy_r) begin
        rem_r   <= sum[DEN_W:0];
        quo_r   <= {quo_r[QUO_W-1:0], !sum[SUM_W-1]};
        steps_r <= steps_r - 1'b1;
        high_r  <= 1'b0;
        if (steps_r == CW'(1)) begin
          busy_r <= 1'b0;
          done_r <= 1'b1;
        end
      end else if (i_start) begin
        busy_r  <= 1'b1;
        steps_r <= CW'(QUO_W + 1);
        quo_r   <= i_num[QUO_W:0];
        rem_r   <= (DEN_W + 1)'(i_num[NUM_W-1:QUO_W+1]);
        den_r   <= i_den;
      end
    end
  end

  assign o_busy     = busy_r;
  assign o_done     = done_r;
  assign o_quotient = quo_r[QUO_W] ? '1 : quo_r[QUO_W-1:0];

  // assertions
  if (QUO_W < 1 || NUM_W <= QUO_W + 1 || HEAD_W > DEN_W) begin : g_bad_width
    $error("pcp_ecg_slope_divider: the numerator above the quotient must fit the divisor width");
  end

  a_no_start_when_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy)
  else $error("pcp_ecg_slope_divider: start while busy");

  a_done_one_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done)
  else $error("pcp_ecg_slope_divider: done longer than one clock");

  a_rem_below_den :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done && !quo_r[QUO_W] && !rem_r[DEN_W] |-> rem_r[DEN_W-1:0] < den_r)
  else $error("pcp_ecg_slope_divider: partial remainder not below the divisor");

endmodule
