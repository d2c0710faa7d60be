module pcp_top
  import pcp_pkg::*;
  import pcp_reg_pkg::*;
#(
    parameter int N_SECTORS    = pcp_netlist_build_pkg::N_SECTORS,
    parameter int N_CRYSTALS   = pcp_netlist_build_pkg::N_CRYSTALS,
    parameter int MAX_GATES    = pcp_netlist_build_pkg::MAX_GATES,
    parameter int SORTER_DEPTH = pcp_netlist_build_pkg::SORTER_DEPTH
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    output logic                              o_irq,
    input  logic [ N_SECTORS-1:0]             i_sector_tvalid,
    output logic [ N_SECTORS-1:0]             o_sector_tready,
    input  logic [ N_SECTORS-1:0][BEAT_W-1:0] i_sector_tdata,
    output logic [  AXI_ID_W-1:0]             o_axi_awid,
    output logic [AXI_ADDR_W-1:0]             o_axi_awaddr,
    output logic [           7:0]             o_axi_awlen,
    output logic [           2:0]             o_axi_awsize,
    output logic [           1:0]             o_axi_awburst,
    output logic                              o_axi_awlock,
    output logic [           3:0]             o_axi_awcache,
    output logic [           2:0]             o_axi_awprot,
    output logic [           3:0]             o_axi_awqos,
    output logic                              o_axi_awvalid,
    input  logic                              i_axi_awready,
    output logic [AXI_DATA_W-1:0]             o_axi_wdata,
    output logic [AXI_STRB_W-1:0]             o_axi_wstrb,
    output logic                              o_axi_wlast,
    output logic                              o_axi_wvalid,
    input  logic                              i_axi_wready,
    input  logic [  AXI_ID_W-1:0]             i_axi_bid,
    input  logic [           1:0]             i_axi_bresp,
    input  logic                              i_axi_bvalid,
    output logic                              o_axi_bready,
    input  logic                              i_apb_psel,
    input  logic                              i_apb_penable,
    input  logic                              i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0]             i_apb_paddr,
    input  logic [APB_DATA_W-1:0]             i_apb_pwdata,
    input  logic [           3:0]             i_apb_pstrb,
    input  logic [           2:0]             i_apb_pprot,
    output logic [APB_DATA_W-1:0]             o_apb_prdata,
    output logic                              o_apb_pready,
    output logic                              o_apb_pslverr,
    output logic                              o_ecg_sclk,
    output logic                              o_ecg_cs_n,
    output logic                              o_ecg_mosi,
    input  logic                              i_ecg_miso,
    input  logic                              i_ecg_drdy_n,
    input  logic                              i_rtrig
);

  pcp_top_gates u_gates (.*);

  // the netlist holds one build
  initial begin
    if (N_SECTORS != pcp_netlist_build_pkg::N_SECTORS || N_CRYSTALS != pcp_netlist_build_pkg::N_CRYSTALS ||
        MAX_GATES != pcp_netlist_build_pkg::MAX_GATES ||
        SORTER_DEPTH != pcp_netlist_build_pkg::SORTER_DEPTH)
      $fatal(
          1,
          "pcp_top: parameters %0d/%0d/%0d/%0d differ from the synthesized build %0d/%0d/%0d/%0d",
          N_SECTORS,
          N_CRYSTALS,
          MAX_GATES,
          SORTER_DEPTH,
          pcp_netlist_build_pkg::N_SECTORS,
          pcp_netlist_build_pkg::N_CRYSTALS,
          pcp_netlist_build_pkg::MAX_GATES,
          pcp_netlist_build_pkg::SORTER_DEPTH
      );
  end

endmodule
