# Tests known to fail. They still run; make test prints KNOWN (or FIXED when one
# passes) and does not fail on them. One line per test, each with its reason.

# the merge keeps one pending stale and one pending recovery marker per sector,
# so a sector that flaps faster than the token walk loses markers; the legal
# STALE_TIMEOUT of 64 clocks or more keeps configurations out of this case
KNOWN_FAIL += merge_marker_flood

# the lead must stay off for more than 2,048 ms of scanner time, at least 7.8 million
# clocks at the largest TIME_STEP, and the run is about 11 million clocks (about 90
# processor minutes), so it reaches the 1,200 s wall-clock limit before it ends
KNOWN_FAIL += top_ecg_leadoff_long
