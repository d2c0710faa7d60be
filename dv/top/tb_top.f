// Top-level testbench. Paths relative to this file (-F); ${RTL_DIR} is the
// absolute RTL folder that make exports.
-F ${RTL_DIR}/pcp.f
../common/pcp_tb_pkg.sv
../common/pcp_tb_clk.sv
../model/pcp_model_pkg.sv
+incdir+.
tb_top_pkg.sv
tb_sector_links.sv
tb_axi_mem.sv
tb_apb_master.sv
tb_top_cover.sv
tb_top.sv
../unit/merge/pcp_merge_props_sva.sv
