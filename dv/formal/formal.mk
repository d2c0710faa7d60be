# formal proofs of the merge, epoch and pairing invariants, each in its own job
FORMAL_OUT := $(BUILD)/formal
FORMAL_LIMIT := 1500
PROGRESS_TASKS := progress stale invariant order

.PHONY: formal formal-merge formal-epoch formal-progress $(addprefix formal-progress-,$(PROGRESS_TASKS))

-include dv/formal/coinc/coinc.mk

formal: formal-merge formal-epoch formal-coinc formal-progress

formal-merge formal-epoch: formal-%:
	@dv/formal/run_sby.sh dv/formal/$*/$*.sby $(FORMAL_OUT)/$* $(FORMAL_LIMIT)

# the tasks of the progress check run side by side under -j
formal-progress: $(addprefix formal-progress-,$(PROGRESS_TASKS))

$(addprefix formal-progress-,$(PROGRESS_TASKS)): formal-progress-%:
	@dv/formal/run_sby.sh dv/formal/merge/progress.sby $(FORMAL_OUT)/progress-$* $(FORMAL_LIMIT) $*
