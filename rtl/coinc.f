coinc/pcp_coinc_pkg.sv
coinc/pcp_coinc_fifo2.sv
coinc/pcp_coinc_prompt.sv
coinc/pcp_coinc_ring.sv
coinc/pcp_coinc_delay_line.sv
coinc/pcp_coinc_delay_admit.sv
coinc/pcp_coinc_delay_compare.sv
coinc/pcp_coinc_delay_resolve.sv
coinc/pcp_coinc_delay_slots.sv
coinc/pcp_coinc_delay_rank.sv
coinc/pcp_coinc_delay_best.sv
coinc/pcp_coinc_delay.sv
coinc/pcp_coinc_enum.sv
coinc/pcp_coinc_decide.sv
coinc/pcp_coinc_order.sv
coinc/pcp_coinc.sv
