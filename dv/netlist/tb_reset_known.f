// reset test on the synthesized netlist; ${NETLIST_DIR} holds the netlist as
// dv/netlist/prepare.sh writes it, the cell models come from the make target
${RTL_DIR}/pkg/pcp_pkg.sv
${RTL_DIR}/pkg/pcp_reg_pkg.sv
${NETLIST_DIR}/pcp_netlist_build_pkg.sv
-F ${RTL_DIR}/macros/macros.f
${NETLIST_DIR}/pcp_top_gates.v
pcp_top_netlist.sv
../common/pcp_tb_pkg.sv
../common/pcp_tb_clk.sv
tb_reset_known.sv
