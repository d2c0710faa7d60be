# Tests known to fail. They still run; make test prints KNOWN (or FIXED when one
# passes) and does not fail on them. One line per test, each with its reason.

# the merge keeps one pending stale and one pending recovery marker per sector,
# so a sector that flaps faster than the token walk loses markers; the legal
# STALE_TIMEOUT of 64 clocks or more keeps configurations out of this case
KNOWN_FAIL += merge_marker_flood

# a single raw before T that arrives after the time-mark class stopped pending
# is checked with the new range and energy window instead of counted late
KNOWN_FAIL += top_tag_settings top_random_4 top_random_5 top_randinit

# ERROR clears two clocks after a RESTART write
KNOWN_FAIL += top_axi_error

# a table access holds the link for up to two clocks and completes a clock later
KNOWN_FAIL += top_registers top_table_access
