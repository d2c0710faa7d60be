// Unit tests of the sector ingress. Paths relative to this file (-F);
// ${RTL_DIR} is the absolute RTL folder that make exports.
${RTL_DIR}/pkg/pcp_pkg.sv
${RTL_DIR}/pkg/pcp_reg_pkg.sv
-F ${RTL_DIR}/common.f
-F ${RTL_DIR}/ingress.f
../../common/pcp_tb_pkg.sv
+incdir+.
tb_pcp_ingress.sv
