# formal proofs of the merge, epoch and pairing invariants, each in its own job
FORMAL_OUT := $(BUILD)/formal
FORMAL_LIMIT := 1500

.PHONY: formal formal-merge formal-epoch formal-progress

-include dv/formal/coinc/coinc.mk

formal: formal-merge formal-epoch formal-coinc

formal-merge formal-epoch: formal-%:
	@dv/formal/run_sby.sh dv/formal/$*/$*.sby $(FORMAL_OUT)/$* $(FORMAL_LIMIT)

# The progress check starts from a constrained free state, whose constraints
# the invariant task checks from reset. It stays out of make formal because it
# does not finish in the time that make ci has (see the known issues).
formal-progress:
	@dv/formal/run_sby.sh dv/formal/merge/progress.sby $(FORMAL_OUT)/invariant $(FORMAL_LIMIT) invariant
	@dv/formal/run_sby.sh dv/formal/merge/progress.sby $(FORMAL_OUT)/progress $(FORMAL_LIMIT) progress
