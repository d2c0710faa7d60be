# Tests known to fail. They still run; make test prints KNOWN (or FIXED when one
# passes) and does not fail on them. One line per test, each with its reason.

# the merge keeps one pending stale and one pending recovery marker per sector;
# this test drives stale and rejoin without waiting for the busy marker, faster
# than STALE_TIMEOUT allows, so a sector that flaps faster than the token walk
# loses markers
KNOWN_FAIL += merge_marker_flood

# Cover points of dv/top/tb_top_cover.sv that no run of make ci hits. make coverage
# lists them as KNOWN and does not fail on them. Each is listed in doc/known_issues.rst.

# only top_wrap_window of make long walks the top level to the 48-bit wrap, and
# there it pairs across the wrap but hits neither point
COVER_KNOWN_MISS += c_wrap_open_prompt c_wrap_open_delayed

# tb_top has no ECG; the lead-off verdict is reached by beat_leadoff and by
# top_ecg_leadoff_long of make long
COVER_KNOWN_MISS += c_verdict_lead_off
