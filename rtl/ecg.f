ecg/pcp_ecg_pkg.sv
ecg/pcp_ecg_multiplier.sv
ecg/pcp_ecg_slope_divider.sv
ecg/pcp_ecg_frontend.sv
ecg/pcp_ecg_clockfit.sv
