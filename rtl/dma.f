output/pcp_dma_pkg.sv
output/pcp_dma_writer.sv
