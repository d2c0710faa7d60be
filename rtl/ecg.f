ecg/pcp_ecg_pkg.sv
ecg/pcp_ecg_multiplier.sv
ecg/pcp_ecg_slope_divider.sv
ecg/pcp_ecg_spi.sv
ecg/pcp_ecg_frontend.sv
ecg/pcp_ecg_fit_window.sv
ecg/pcp_ecg_fit_moments.sv
ecg/pcp_ecg_fit_slope.sv
ecg/pcp_ecg_fit_intercept.sv
ecg/pcp_ecg_clockfit.sv
