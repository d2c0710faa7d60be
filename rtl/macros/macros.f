// macro models, for simulations of the synthesis branch only
pcp_sram_1p_model.sv
RM_IHPSG13_1P_512x64_c2_bm_bist.sv
RM_IHPSG13_1P_1024x64_c2_bm_bist.sv
RM_IHPSG13_1P_2048x64_c2_bm_bist.sv
RM_IHPSG13_1P_4096x16_c3_bm_bist.sv
