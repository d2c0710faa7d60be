# Tests known to fail. They still run; make test prints KNOWN (or FIXED when one
# passes) and does not fail on them. One line per test, each with its reason.

# the merge keeps one pending stale and one pending recovery marker per sector;
# this test drives stale and rejoin without waiting for the busy marker, faster
# than STALE_TIMEOUT allows, so a sector that flaps faster than the token walk
# loses markers
KNOWN_FAIL += merge_marker_flood

# the ectopic beats of this test are wide with a deep, late S wave; the hum sums that
# the peak refinement works on move their refined peak by 1.0 to 1.1 ms, so two of
# 31 r-waves miss the 1 ms target, and the first ectopic beat (band value 0.66 of A,
# no correlation) meets neither the metric nor the tall-beat condition and is lost
KNOWN_FAIL += rwave_ectopic_run

# after the amplitude falls tenfold, the energy reference takes one quiet second to
# halve, so one beat is lost, and the 0.12 mV r-waves that follow are moved by up to
# 1.25 ms by the slope of 0.5 mV of baseline wander (two of 36 over 1 ms)
KNOWN_FAIL += rwave_gain_step

# the lead must stay off for more than 2,048 ms of scanner time, at least 7.8 million
# clocks at the largest TIME_STEP, and the run is about 11 million clocks (about 90
# processor minutes), so it reaches the 1,200 s wall-clock limit before it ends
KNOWN_FAIL += top_ecg_leadoff_long
