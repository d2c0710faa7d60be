${RTL_DIR}/pkg/pcp_pkg.sv
${RTL_DIR}/pkg/pcp_reg_pkg.sv
${RTL_DIR}/common/pcp_fifo.sv
${RTL_DIR}/beat/pcp_beat_pkg.sv
${RTL_DIR}/beat/pcp_gate_counts.sv
${RTL_DIR}/beat/pcp_gate_tagger.sv
../../common/pcp_tb_pkg.sv
../../common/pcp_tb_clk.sv
tb_pcp_gate_tagger.sv
