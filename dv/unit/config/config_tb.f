// Unit testbench of the configuration unit. Paths are relative to this file;
// ${RTL_DIR} is the absolute RTL folder that make exports.
${RTL_DIR}/pkg/pcp_pkg.sv
${RTL_DIR}/pkg/pcp_reg_pkg.sv
-F ${RTL_DIR}/config.f
../../common/pcp_tb_pkg.sv
../../common/pcp_tb_clk.sv
pcp_config_model_pkg.sv
pcp_apb_master.sv
tb_pcp_config.sv
