# Units that synthesis leaves out of the whole design, and unit runs known to
# fail. Each line has its reason. make synth lists the units it left out and
# make synth-units prints KNOWN (or FIXED when one passes) for the others.

# pcp_coinc holds register arrays above the 4,096-bit limit (the epoch hold of
# pcp_coinc_order, the delay lines and the token queue), so its synthesis
# stops. Its paths to and from the neighbouring units are timed only in the
# unit runs, against the port budgets.
SYNTH_BOXED += pcp_coinc
SYNTH_KNOWN_FAIL += pcp_coinc
