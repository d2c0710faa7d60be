# gold is the design, gate the mutated copy; run.sh runs this from the mutant's folder
[gold]
read_slang -D SYNTHESIS gold/pkg/pcp_pkg.sv gold/pkg/pcp_reg_pkg.sv gold/ingress/pcp_ingress_pkg.sv gold/ingress/pcp_ingress_sorter.sv gold/ingress/pcp_ingress.sv --top pcp_ingress
prep -top pcp_ingress

[gate]
read_slang -D SYNTHESIS gate/pkg/pcp_pkg.sv gate/pkg/pcp_reg_pkg.sv gate/ingress/pcp_ingress_pkg.sv gate/ingress/pcp_ingress_sorter.sv gate/ingress/pcp_ingress.sv --top pcp_ingress
prep -top pcp_ingress

[strategy sat]
use sat
depth 2
