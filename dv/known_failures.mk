# Tests known to fail. They still run; make test prints KNOWN (or FIXED when one
# passes) and does not fail on them. One line per test, each with its reason.

# the merge keeps one pending stale and one pending recovery marker per sector,
# so a sector that flaps faster than the token walk loses markers; the legal
# STALE_TIMEOUT of 64 clocks or more keeps configurations out of this case
KNOWN_FAIL += merge_marker_flood

# a single inside 8 old-epoch and 8 new-epoch delayed windows after a commit
# that shortens D is paired with the 8 old windows only, and the 8 new windows
# give neither a pair nor a DELAY_FULL count
KNOWN_FAIL += coinc_cr02_two_epoch_windows
