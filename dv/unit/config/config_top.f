// The register port of the whole block. Paths are relative to this file.
-F ${RTL_DIR}/macros/macros.f
-F ${RTL_DIR}/pcp.f
../../common/pcp_tb_pkg.sv
../../common/pcp_tb_clk.sv
pcp_apb_master.sv
tb_pcp_top_config.sv
