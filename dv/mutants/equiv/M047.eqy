# gold is the design, gate the mutated copy; run.sh runs this from the mutant's folder
# The six stages are the same files on both sides, so they stay black boxes and
# the proof covers the glue logic of pcp_coinc, which holds the mutated loop.
[gold]
read_slang -D SYNTHESIS --unroll-limit 1000000 --blackboxed-module pcp_coinc_match --blackboxed-module pcp_coinc_delay --blackboxed-module pcp_coinc_score --blackboxed-module pcp_coinc_window --blackboxed-module pcp_coinc_emit --blackboxed-module pcp_coinc_order gold/pkg/pcp_pkg.sv gold/pkg/pcp_reg_pkg.sv -F gold/coinc.f --top pcp_coinc
prep -top pcp_coinc

[gate]
read_slang -D SYNTHESIS --unroll-limit 1000000 --blackboxed-module pcp_coinc_match --blackboxed-module pcp_coinc_delay --blackboxed-module pcp_coinc_score --blackboxed-module pcp_coinc_window --blackboxed-module pcp_coinc_emit --blackboxed-module pcp_coinc_order gate/pkg/pcp_pkg.sv gate/pkg/pcp_reg_pkg.sv -F gate/coinc.f --top pcp_coinc
prep -top pcp_coinc

# one partition, since a few hundred small ones cost more in start-up than in proof
[collect *]
group *

[strategy sat]
use sat
depth 2
