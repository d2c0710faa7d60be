${RTL_DIR}/pkg/pcp_pkg.sv
${RTL_DIR}/common/pcp_ram_1p.sv
${RTL_DIR}/common/pcp_divider.sv
${RTL_DIR}/rwave/pcp_rwave_pkg.sv
${RTL_DIR}/rwave/pcp_rwave_coef_pkg.sv
${RTL_DIR}/rwave/pcp_rwave_filter.sv
${RTL_DIR}/rwave/pcp_rwave_ncc.sv
${RTL_DIR}/rwave/pcp_rwave_metric.sv
${RTL_DIR}/rwave/pcp_rwave_refine.sv
${RTL_DIR}/rwave/pcp_rwave_detector.sv
../../common/pcp_tb_pkg.sv
../../common/pcp_tb_clk.sv
tb_pcp_rwave.sv
