// paths are relative to this file, so read it with -F
${RTL_DIR}/pkg/pcp_pkg.sv
${RTL_DIR}/pkg/pcp_reg_pkg.sv
-F ${RTL_DIR}/common.f
-F ${RTL_DIR}/ecg.f
../../common/pcp_tb_pkg.sv
tb_pcp_ecg.sv
