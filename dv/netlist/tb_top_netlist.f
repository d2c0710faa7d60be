// top-level testbench on the synthesized netlist, with the RTL beside it for
// the testbench's reads inside the design; ${NETLIST_DIR} is written by
// dv/netlist/prepare.sh, and the cell models come from the make target
-F ${NETLIST_DIR}/reference.f
${NETLIST_DIR}/pcp_netlist_build_pkg.sv
-F ${RTL_DIR}/macros/macros.f
${NETLIST_DIR}/pcp_top_gates.v
pcp_top_probed.sv
../common/pcp_tb_pkg.sv
../common/pcp_tb_clk.sv
../model/pcp_model_pkg.sv
+incdir+../top
../top/tb_top_pkg.sv
../top/tb_sector_links.sv
../top/tb_axi_mem.sv
../top/tb_apb_master.sv
../top/tb_top_cover.sv
../top/tb_top.sv
../unit/merge/pcp_merge_props_sva.sv
