rtl/pkg/pcp_pkg.sv
rtl/pkg/pcp_reg_pkg.sv
rtl/common/pcp_fifo.sv
-F rtl/coinc.f
pcp_coinc_pairing_formal.sv
