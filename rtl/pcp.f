// read with -F
pkg/pcp_pkg.sv
pkg/pcp_reg_pkg.sv
-F common.f
-F ecg.f
-F ingress.f
-F merge.f
-F coinc.f
-F beat.f
-F rwave.f
-F dma.f
-F config.f
top/pcp_top.sv
