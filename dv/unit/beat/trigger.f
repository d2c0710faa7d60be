${RTL_DIR}/pkg/pcp_pkg.sv
${RTL_DIR}/common/pcp_sync.sv
${RTL_DIR}/beat/pcp_trigger.sv
../../common/pcp_tb_pkg.sv
../../common/pcp_tb_clk.sv
tb_pcp_trigger.sv
