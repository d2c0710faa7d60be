coinc/pcp_coinc_pkg.sv
coinc/pcp_coinc_fifo2.sv
coinc/pcp_coinc_match.sv
coinc/pcp_coinc_rank.sv
coinc/pcp_coinc_delay.sv
coinc/pcp_coinc_score.sv
coinc/pcp_coinc_window.sv
coinc/pcp_coinc_emit.sv
coinc/pcp_coinc_order.sv
coinc/pcp_coinc.sv
