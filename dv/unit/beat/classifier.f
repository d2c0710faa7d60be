${RTL_DIR}/pkg/pcp_pkg.sv
${RTL_DIR}/common/pcp_divider.sv
${RTL_DIR}/beat/pcp_beat_pkg.sv
${RTL_DIR}/beat/pcp_beat_arrival.sv
${RTL_DIR}/beat/pcp_beat_history.sv
${RTL_DIR}/beat/pcp_beat_band.sv
${RTL_DIR}/beat/pcp_beat_mark_search.sv
${RTL_DIR}/beat/pcp_beat_classifier.sv
../../common/pcp_tb_pkg.sv
../../common/pcp_tb_clk.sv
tb_pcp_beat_classifier.sv
