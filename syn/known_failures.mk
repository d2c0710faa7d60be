# Units that synthesis leaves out of the whole design, and unit runs known to
# fail. Each line has its reason. make synth lists the units it left out and
# make synth-units prints KNOWN (or FIXED when one passes) for the others.

# pcp_coinc alone misses the clock by 17.3 ns: its delayed match takes both
# lanes against 20 open windows, ranks and orders the kept ones and finds the
# best opener in one clock, and the prompt match does the same for its list.
# The stages are not yet cut into several clocks; see the known issues.
SYNTH_KNOWN_FAIL += pcp_coinc

# pcp_ingress alone misses the clock on commit_limit_r, the commit time plus
# OFFSET_SPAN, a 48-bit sum that starts at the i_tm_commit_time port after the
# 30 % input budget (by 0.56 ns in the default build). In pcp_top that port is
# driven by a register of the configuration unit and the path meets the clock
# (make synth).
SYNTH_KNOWN_FAIL += pcp_ingress
