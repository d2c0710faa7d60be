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

# The specification lets a delay-line entry given back by live single x be taken
# again only six places after x (RETURN_PLACES). The coincidence unit still lets
# it go two places after x, so an opener three to five places after a closer
# opens a delayed window that the model refuses, and the delayed pairs and the
# DELAY_FULL count differ wherever the delay line fills.
KNOWN_FAIL += coinc_credit_return coinc_credit_return_second_lane coinc_credit_return_dropped \
              coinc_credit_return_dropped_second_lane coinc_dm02_delay_places \
              coinc_cr05_shared_credits coinc_delay_full coinc_epoch_commit \
              coinc_epoch_commit_close coinc_epoch_commit_longer coinc_sliding_window_250 \
              coinc_time_wrap_long top_directed
# Two of them are in COVER_TESTS, where Verilator stops them at the first failed
# check, before they write their coverage data.
VERILATOR_KNOWN_FAIL += coinc_credit_return_dropped coinc_dm02_delay_places
