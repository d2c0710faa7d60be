${RTL_DIR}/pkg/pcp_pkg.sv
${RTL_DIR}/pkg/pcp_reg_pkg.sv
${RTL_DIR}/common/pcp_fifo.sv
-F ${RTL_DIR}/coinc.f
../../common/pcp_tb_pkg.sv
../../common/pcp_tb_clk.sv
pcp_coinc_model_pkg.sv
tb_pcp_coinc.sv
pcp_coinc_pairing_sva.sv
