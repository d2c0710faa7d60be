module pcp_trigger
  import pcp_pkg::*;
(
    input  logic    i_clk,
    input  logic    i_rst_n,
    input  logic    i_rtrig,
    input  time_t   i_local_time,
    input  coarse_t i_trigger_latency,
    output logic    o_rwave_valid,
    output time_t   o_rwave_time
);

  localparam int ARM_STEPS = 3;

  logic rtrig_sync;
  logic rtrig_prev_r;
  logic [ARM_STEPS-1:0] arm_r;
  logic rise;
  logic rwave_valid_r;
  time_t rwave_time_r;
  time_t latency_span;

  pcp_sync #(
      .WIDTH(1)
  ) u_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (i_rtrig),
      .o_data (rtrig_sync)
  );

  // the first samples after reset have no earlier sample to compare with
  assign rise = rtrig_sync && !rtrig_prev_r && arm_r[ARM_STEPS-1];
  assign latency_span = time_t'(i_trigger_latency) << COARSE_SHIFT;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rtrig_prev_r  <= 1'b0;
      arm_r         <= '0;
      rwave_valid_r <= 1'b0;
      rwave_time_r  <= '0;
    end else begin
      rtrig_prev_r  <= rtrig_sync;
      arm_r         <= {arm_r[ARM_STEPS-2:0], 1'b1};
      rwave_valid_r <= rise;
      if (rise) begin
        rwave_time_r <= i_local_time - latency_span;
      end
    end
  end

  assign o_rwave_valid = rwave_valid_r;
  assign o_rwave_time  = rwave_time_r;

`ifndef SYNTHESIS
  a_single_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rwave_valid |=> !o_rwave_valid)
  else $error("pcp_trigger: r-wave pulse longer than one clock");
`endif

endmodule
