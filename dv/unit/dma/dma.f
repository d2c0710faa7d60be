${RTL_DIR}/pkg/pcp_pkg.sv
-F ${RTL_DIR}/common.f
-F ${RTL_DIR}/dma.f
../../common/pcp_tb_pkg.sv
../../common/pcp_tb_clk.sv
pcp_axi_mem.sv
tb_pcp_dma_writer.sv
