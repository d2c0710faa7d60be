output/pcp_dma_pkg.sv
output/pcp_dma_distance.sv
output/pcp_dma_counter.sv
output/pcp_dma_pack.sv
output/pcp_dma_burst.sv
output/pcp_dma_writer.sv
