// paths relative to this file (-F); ${RTL_DIR} is the RTL folder that make exports
-F ${RTL_DIR}/pcp.f
../common/pcp_tb_pkg.sv
../common/pcp_tb_clk.sv
tb_ecg_detect.sv
