// paths are relative to this file, so read it with -F
-F ${RTL_DIR}/common.f
../../common/pcp_tb_pkg.sv
../../common/pcp_tb_clk.sv
tb_pcp_fifo.sv
tb_pcp_divider.sv
tb_pcp_ram.sv
tb_pcp_sync.sv
