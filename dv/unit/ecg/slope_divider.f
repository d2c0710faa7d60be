// paths are relative to this file, so read it with -F
${RTL_DIR}/ecg/pcp_ecg_slope_divider.sv
../../common/pcp_tb_pkg.sv
../../common/pcp_tb_clk.sv
tb_pcp_ecg_slope_divider.sv
