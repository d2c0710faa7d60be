// Header check. Paths are relative to this file.
${RTL_DIR}/pkg/pcp_pkg.sv
${RTL_DIR}/pkg/pcp_reg_pkg.sv
../../common/pcp_tb_pkg.sv
tb_pcp_header_check.sv
