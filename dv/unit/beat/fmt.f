${RTL_DIR}/pkg/pcp_pkg.sv
${RTL_DIR}/common/pcp_fifo.sv
${RTL_DIR}/output/pcp_listmode_fmt.sv
../../common/pcp_tb_pkg.sv
../../common/pcp_tb_clk.sv
tb_pcp_listmode_fmt.sv
