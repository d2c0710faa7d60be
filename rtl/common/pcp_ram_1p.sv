module pcp_ram_1p #(
    parameter int unsigned DEPTH = 512,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             i_clk,
    input  logic             i_en,
    input  logic             i_we,
    input  logic [   AW-1:0] i_addr,
    input  logic [WIDTH-1:0] i_wdata,
    input  logic [WIDTH-1:0] i_wmask,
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
      if (i_en) begin
        if (i_we) begin
          mem_q[i_addr] <= (mem_q[i_addr] & ~i_wmask) | (i_wdata & i_wmask);
        end else begin
          rdata_q <= mem_q[i_addr];
        end
      end
    end

    assign o_rdata = rdata_q;

  end else begin : g_macro

    // rtl/macros/ models these macros for simulation with SYNTHESIS defined
    localparam int unsigned MACRO_W = (DEPTH == 4096) ? 16 : 64;
    localparam int unsigned N_SLICES = WIDTH / MACRO_W;
    localparam bit MAPPED = ((DEPTH == 512) || (DEPTH == 1024) || (DEPTH == 2048) ||
                             (DEPTH == 4096)) && (N_SLICES >= 1) && ((WIDTH % MACRO_W) == 0);

    if (!MAPPED) begin : g_no_mapping
      $error("pcp_ram_1p: no SRAM macro mapping for DEPTH=%0d WIDTH=%0d", DEPTH, WIDTH);
    end else begin : g_slices
      for (genvar s = 0; s < N_SLICES; s++) begin : g_slice
        logic [MACRO_W-1:0] dout;
        logic [MACRO_W-1:0] din;
        logic [MACRO_W-1:0] bm;
        assign din = i_wdata[s*MACRO_W+:MACRO_W];
        assign bm  = i_wmask[s*MACRO_W+:MACRO_W];
        if (DEPTH == 512) begin : g_512x64
          RM_IHPSG13_1P_512x64_c2_bm_bist u_sram (
              .A_CLK      (i_clk),
              .A_MEN      (i_en),
              .A_WEN      (i_we),
              .A_REN      (!i_we),
              .A_ADDR     (i_addr),
              .A_DIN      (din),
              .A_DLY      (1'b1),
              .A_DOUT     (dout),
              .A_BM       (bm),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else if (DEPTH == 1024) begin : g_1024x64
          RM_IHPSG13_1P_1024x64_c2_bm_bist u_sram (
              .A_CLK      (i_clk),
              .A_MEN      (i_en),
              .A_WEN      (i_we),
              .A_REN      (!i_we),
              .A_ADDR     (i_addr),
              .A_DIN      (din),
              .A_DLY      (1'b1),
              .A_DOUT     (dout),
              .A_BM       (bm),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else if (DEPTH == 2048) begin : g_2048x64
          RM_IHPSG13_1P_2048x64_c2_bm_bist u_sram (
              .A_CLK      (i_clk),
              .A_MEN      (i_en),
              .A_WEN      (i_we),
              .A_REN      (!i_we),
              .A_ADDR     (i_addr),
              .A_DIN      (din),
              .A_DLY      (1'b1),
              .A_DOUT     (dout),
              .A_BM       (bm),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else begin : g_4096x16
          RM_IHPSG13_1P_4096x16_c3_bm_bist u_sram (
              .A_CLK      (i_clk),
              .A_MEN      (i_en),
              .A_WEN      (i_we),
              .A_REN      (!i_we),
              .A_ADDR     (i_addr),
              .A_DIN      (din),
              .A_DLY      (1'b1),
              .A_DOUT     (dout),
              .A_BM       (bm),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end
        assign o_rdata[s*MACRO_W+:MACRO_W] = dout;
      end
    end

  end

  // assertions
  if (DEPTH < 2) begin : g_bad_depth
    $error("pcp_ram_1p: DEPTH must be at least 2");
  end

  a_addr_in_range :
  assert property (@(posedge i_clk) i_en |-> (int'(i_addr) < DEPTH))
  else $error("pcp_ram_1p: address %0d out of range", i_addr);

  a_ctrl_known :
  assert property (@(posedge i_clk) !$isunknown(i_en) && (!i_en || !$isunknown(i_we)))
  else $error("pcp_ram_1p: unknown enable or write enable");

endmodule
