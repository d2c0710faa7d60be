# Units that synthesis leaves out of the whole design, and unit runs known to
# fail. Each line has its reason. make synth lists the units it left out and
# make synth-units prints KNOWN (or FIXED when one passes) for the others.

# pcp_coinc holds register arrays above the 4,096-bit limit (the epoch hold of
# pcp_coinc_order, the delay lines and the token queue), so its synthesis
# stops. Its paths to and from the neighbouring units are timed only in the
# unit runs, against the port budgets.
SYNTH_BOXED += pcp_coinc
SYNTH_KNOWN_FAIL += pcp_coinc

# pcp_ingress alone misses the clock on commit_limit_r, the commit time plus
# OFFSET_SPAN, a 48-bit sum that starts at the i_tm_commit_time port after the
# 30 % input budget (by 0.56 ns in the default build). In pcp_top that port is
# driven by a register of the configuration unit and the path meets the clock
# (make synth).
SYNTH_KNOWN_FAIL += pcp_ingress
