# Tests known to fail. They still run; make test prints KNOWN (or FIXED when one
# passes) and does not fail on them. One line per test, each with its reason.

# the merge keeps one pending marker per sector; this test drives stale and
# rejoin without waiting for the busy marker, faster
# than STALE_TIMEOUT allows, so a sector that flaps faster than the token walk
# loses markers
KNOWN_FAIL += merge_marker_flood

# Cover points of dv/top/tb_top_cover.sv that no run hits, as COVER_KNOWN_MISS += NAME,
# each with its reason here and in doc/known_issues.rst. make coverage lists them as KNOWN
# and does not fail on them. Every point is hit at present.
