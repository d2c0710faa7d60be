module pcp_ram_2p #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             i_clk,
    input  logic             i_we,
    input  logic [   AW-1:0] i_waddr,
    input  logic [WIDTH-1:0] i_wdata,
    input  logic [WIDTH-1:0] i_wmask,
    input  logic             i_re,
    input  logic [   AW-1:0] i_raddr,
    output logic [WIDTH-1:0] o_rdata
);

`ifdef SYNTHESIS
  localparam int unsigned SMALL_BITS = 4096;
  localparam bit USE_MACRO = (DEPTH * WIDTH) > SMALL_BITS;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (!USE_MACRO) begin : g_array

    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem_q[i_waddr] <= (mem_q[i_waddr] & ~i_wmask) | (i_wdata & i_wmask);
      end
    end

    // a read of the address written in the same clock returns the old word
    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rdata_q <= mem_q[i_raddr];
      end
    end

    assign o_rdata = rdata_q;

  end else begin : g_no_mapping

    $error("pcp_ram_2p: no SRAM macro mapping for DEPTH=%0d WIDTH=%0d", DEPTH, WIDTH);

  end

  // assertions
  if (DEPTH < 2) begin : g_bad_depth
    $error("pcp_ram_2p: DEPTH must be at least 2");
  end

  a_waddr_in_range :
  assert property (@(posedge i_clk) i_we |-> (int'(i_waddr) < DEPTH))
  else $error("pcp_ram_2p: write address %0d out of range", i_waddr);

  a_raddr_in_range :
  assert property (@(posedge i_clk) i_re |-> (int'(i_raddr) < DEPTH))
  else $error("pcp_ram_2p: read address %0d out of range", i_raddr);

  a_ctrl_known :
  assert property (@(posedge i_clk) !$isunknown(i_we) && !$isunknown(i_re))
  else $error("pcp_ram_2p: unknown write or read enable");

endmodule
