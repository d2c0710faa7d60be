// rtl/macros/macros.f: simulation models of the IHP SG13G2 SRAM macros used by
// pcp_ram_1p's SYNTHESIS branch. Paths relative to this file: read it with -F.
// Add it only to simulations run with +define+SYNTHESIS; synthesis reads the
// macros' Liberty and LEF views instead, and the elab check treats them as black boxes.
pcp_sram_1p_model.sv
RM_IHPSG13_1P_512x64_c2_bm_bist.sv
RM_IHPSG13_1P_1024x64_c2_bm_bist.sv
RM_IHPSG13_1P_2048x64_c2_bm_bist.sv
RM_IHPSG13_1P_4096x16_c3_bm_bist.sv
