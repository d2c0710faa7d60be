${RTL_DIR}/pkg/pcp_pkg.sv
${RTL_DIR}/beat/pcp_beat_pkg.sv
${RTL_DIR}/beat/pcp_beat_history.sv
../../common/pcp_tb_pkg.sv
../../common/pcp_tb_clk.sv
tb_pcp_beat_history.sv
