# Units that synthesis leaves out of the whole design, and unit runs known to
# fail. Each line has its reason. make synth lists the units it left out and
# make synth-units prints KNOWN (or FIXED when one passes) for the others.
