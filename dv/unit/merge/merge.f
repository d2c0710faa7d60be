// Unit tests of the time merge. Paths relative to this file (-F);
// ${RTL_DIR} is the absolute RTL folder that make exports.
${RTL_DIR}/pkg/pcp_pkg.sv
-F ${RTL_DIR}/merge.f
../../common/pcp_tb_pkg.sv
../../common/pcp_tb_clk.sv
tb_pcp_merge.sv
pcp_merge_props_sva.sv
pcp_merge_order_sva.sv
