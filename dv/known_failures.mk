# Tests known to fail. They still run; make test prints KNOWN (or FIXED when one
# passes) and does not fail on them. One line per test, each with its reason.

# the coincidence unit takes one single per clock, short of the two required
KNOWN_FAIL += coinc_rate
