pkg/pcp_pkg.sv
pkg/pcp_reg_pkg.sv
-F common.f
-F coinc.f
