# Tests known to fail. They still run; make test prints KNOWN (or FIXED when one
# passes) and does not fail on them. One line per test, each with its reason.

# the merge keeps one pending stale and one pending recovery marker per sector;
# this test drives stale and rejoin without waiting for the busy marker, faster
# than STALE_TIMEOUT allows, so a sector that flaps faster than the token walk
# loses markers
KNOWN_FAIL += merge_marker_flood

# The specification lets an entry given back by live single x be taken only by an opener
# two or more places after x. The coincidence unit still lets x take the entry that its own
# close gives back, so where the delay line is full the unit opens a window at x that the
# model refuses, and refuses one at the second single after x that the model opens.
KNOWN_FAIL += coinc_credit_return coinc_credit_return_second_lane coinc_credit_return_dropped
KNOWN_FAIL += coinc_delay_full coinc_sliding_window_250 coinc_time_wrap_long
KNOWN_FAIL += coinc_epoch_commit coinc_epoch_commit_longer coinc_cr05_shared_credits
# the same rule at the top level: the first live single after the 72 openers passes all 64
# windows, and it and the single after it are DELAY_FULL in the model only
KNOWN_FAIL += top_directed

# Cover points of dv/top/tb_top_cover.sv that no run of make ci hits. make coverage
# lists them as KNOWN and does not fail on them. Each is listed in doc/known_issues.rst.

# only top_wrap_window of make long walks the top level to the 48-bit wrap, and
# there it pairs across the wrap but hits neither point
COVER_KNOWN_MISS += c_wrap_open_prompt c_wrap_open_delayed

# tb_top has no ECG; the lead-off verdict is reached by beat_leadoff and by
# top_ecg_leadoff_long of make long
COVER_KNOWN_MISS += c_verdict_lead_off
