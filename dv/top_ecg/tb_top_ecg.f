// paths relative to this file (-F); ${RTL_DIR} is the RTL folder that make exports
-F ${RTL_DIR}/pcp.f
../common/pcp_tb_pkg.sv
../common/pcp_tb_clk.sv
../model/pcp_model_pkg.sv
+incdir+.
../top/tb_top_pkg.sv
../top/tb_sector_links.sv
../top/tb_axi_mem.sv
../top/tb_apb_master.sv
../top/tb_top_cover.sv
../ecg/tb_ecg_adc.sv
tb_top_ecg.sv
