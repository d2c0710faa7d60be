// Hand-worked cases of the reference model. Paths relative to this file (-F).
${RTL_DIR}/pkg/pcp_pkg.sv
${RTL_DIR}/pkg/pcp_reg_pkg.sv
pcp_model_pkg.sv
../unit/coinc/pcp_coinc_model_pkg.sv
tb_model_selftest.sv
