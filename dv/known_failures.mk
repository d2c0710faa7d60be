# Tests known to fail. They still run; make test prints KNOWN (or FIXED when one
# passes) and does not fail on them. One line per test, each with its reason:
#   KNOWN_FAIL += NAME  # reason, and the issue that tracks it
KNOWN_FAIL +=
