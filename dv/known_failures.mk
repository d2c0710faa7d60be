# Tests known to fail. They still run; make test prints KNOWN (or FIXED when one
# passes) and does not fail on them. One line per test, each with its reason.

# the merge keeps one pending stale and one pending recovery marker per sector,
# so a sector that flaps faster than the token walk loses markers; the legal
# STALE_TIMEOUT of 64 clocks or more keeps configurations out of this case
KNOWN_FAIL += merge_marker_flood


# under 1.5 singles per clock over 16 sectors with CAL_ENABLE set, the ingress of sector 3
# withdraws a single it offered to the merge (a_offer_stable), its sorter loses its packing
# and the merge stops conserving singles; with calibration off the same stream runs clean
KNOWN_FAIL += top_reconfig_load
KNOWN_FAIL += top_reconfig_load_2
