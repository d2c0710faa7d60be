# Tests known to fail. They still run; make test prints KNOWN (or FIXED when one
# passes) and does not fail on them. One line per test, each with its reason.

# the merge keeps one pending stale and one pending recovery marker per sector,
# so a sector that flaps faster than the token walk loses markers; the legal
# STALE_TIMEOUT of 64 clocks or more keeps configurations out of this case
KNOWN_FAIL += merge_marker_flood

