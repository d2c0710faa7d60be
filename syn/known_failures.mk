# Units that synthesis leaves out of the whole design, and unit runs known to
# fail. Each line has its reason. make synth lists the units it left out and
# make synth-units prints KNOWN (or FIXED when one passes) for the others.

# pcp_coinc alone misses the clock by 2.01 ns, from the valid bits of the open
# delayed windows to the credit count of the delayed match, and the delayed
# match alone misses by 1.20 ns on its free-slot search; see the known issues.
SYNTH_KNOWN_FAIL += pcp_coinc
