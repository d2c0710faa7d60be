# bounded proof of the pairing rule of the coincidence unit
# A failed, undecided or timed-out proof fails the target. FORMAL_COINC_DEPTH
# is the number of steps; the harness checks at its last step that every pair
# is out, so it must cover the unit's latency from the last single to the
# last pair, plus a margin.
FORMAL_COINC_OUT = $(BUILD)/formal/coinc
FORMAL_COINC_TASK ?= small
FORMAL_COINC_DEPTH ?= 24
FORMAL_COINC_TIMEOUT ?= 3600

.PHONY: formal-coinc
formal-coinc:
	@mkdir -p $(BUILD)/formal; rm -f $(FORMAL_COINC_OUT).log
	@echo "formal-coinc: task $(FORMAL_COINC_TASK) of dv/formal/coinc/coinc.sby, depth $(FORMAL_COINC_DEPTH) (log build/formal/coinc.log)"
	@cd dv/formal/coinc && FORMAL_COINC_DEPTH=$(FORMAL_COINC_DEPTH) timeout --kill-after=30 $(FORMAL_COINC_TIMEOUT) \
	  sby -f -d $(FORMAL_COINC_OUT) coinc.sby $(FORMAL_COINC_TASK) > $(FORMAL_COINC_OUT).log 2>&1; \
	rc=$$?; status=$$(head -n 1 $(FORMAL_COINC_OUT)/status 2>/dev/null); \
	grep -E 'summary|DONE|bmc3|asserted in frame' $(FORMAL_COINC_OUT).log | tail -n 8; \
	if [[ $$rc -ne 0 || $$status != PASS* ]]; then \
	  echo "formal-coinc: FAILED (exit $$rc, status '$$status')" >&2; exit 1; \
	fi; \
	echo "formal-coinc: PASS ($$status), holds to depth $(FORMAL_COINC_DEPTH)"
