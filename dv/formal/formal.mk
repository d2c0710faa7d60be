# formal proofs of the merge and epoch invariants, each in its own job
FORMAL_OUT := $(BUILD)/formal
FORMAL_LIMIT := 900

.PHONY: formal formal-merge formal-epoch

-include dv/formal/coinc/coinc.mk

formal: formal-merge formal-epoch $(if $(wildcard dv/formal/coinc/coinc.mk),formal-coinc)

formal-merge formal-epoch: formal-%:
	@dv/formal/run_sby.sh dv/formal/$*/$*.sby $(FORMAL_OUT)/$* $(FORMAL_LIMIT)
