# Units that synthesis leaves out of the whole design, and unit runs known to
# fail. Each line has its reason. make synth lists the units it left out and
# make synth-units prints KNOWN (or FIXED when one passes) for the others.

# pcp_coinc alone misses the clock by 1.55 ns, every failing endpoint in the
# update registers of the prompt match, on paths from its compare registers;
# the delayed match has 2.05 ns to spare. See the known issues.
SYNTH_KNOWN_FAIL += pcp_coinc
