common/pcp_sync.sv
common/pcp_fifo.sv
common/pcp_ram_1p.sv
common/pcp_ram_2p.sv
common/pcp_divider.sv
