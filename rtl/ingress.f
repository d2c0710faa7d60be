ingress/pcp_ingress_pkg.sv
ingress/pcp_ingress_sorter.sv
ingress/pcp_ingress.sv
ingress/pcp_crystal_table.sv
