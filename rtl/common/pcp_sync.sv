module pcp_sync #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_data,
    output logic [WIDTH-1:0] o_data
);

  logic [WIDTH-1:0] meta_q;
  logic [WIDTH-1:0] sync_q;

  // bits are synchronized independently, so never pass a multi-bit value that changes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_q <= RESET_VALUE;
      sync_q <= RESET_VALUE;
    end else begin
      meta_q <= i_data;
      sync_q <= meta_q;
    end
  end

  assign o_data = sync_q;

  // assertions
  if (WIDTH < 1) begin : g_bad_width
    $error("pcp_sync: WIDTH must be at least 1");
  end

endmodule
