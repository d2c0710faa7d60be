rwave/pcp_rwave_pkg.sv
rwave/pcp_rwave_coef_pkg.sv
rwave/pcp_rwave_filter.sv
rwave/pcp_rwave_ncc.sv
rwave/pcp_rwave_metric.sv
rwave/pcp_rwave_refine.sv
rwave/pcp_rwave_detector.sv
