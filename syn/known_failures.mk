# Units that synthesis leaves out of the whole design, and unit runs known to
# fail. Each line has its reason. make synth lists the units it left out and
# make synth-units prints KNOWN (or FIXED when one passes) for the others.

# pcp_coinc alone misses the clock by 17.3 ns: its delayed match takes both
# lanes against 20 open windows, ranks and orders the kept ones and finds the
# best opener in one clock, and the prompt match does the same for its list.
# The stages are not yet cut into several clocks; see the known issues.
SYNTH_KNOWN_FAIL += pcp_coinc
