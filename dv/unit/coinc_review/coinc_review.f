// Directed tests of the coincidence unit's review cases. Paths relative to
// this file (-F); ${RTL_DIR} is the absolute RTL folder that make exports.
${RTL_DIR}/pkg/pcp_pkg.sv
${RTL_DIR}/pkg/pcp_reg_pkg.sv
${RTL_DIR}/common/pcp_fifo.sv
-F ${RTL_DIR}/coinc.f
../../common/pcp_tb_pkg.sv
../../common/pcp_tb_clk.sv
../coinc/pcp_coinc_model_pkg.sv
tb_pcp_coinc_review.sv
../coinc/pcp_coinc_pairing_sva.sv
