# Unit tests of the R-wave filter and detector. The stimulus, the true R peaks and
# SciPy's filter outputs are written by dv/rwave/make_vectors.py from the cases
# of dv/tests/cases/rwave_cases.json before the first of these tests runs.
UR := dv/unit/rwave
RWAVE_VECTORS := $(BUILD)/rwave/vectors.done
RWAVE_TESTS :=

$(RWAVE_VECTORS): $(wildcard dv/rwave/*.py) dv/tests/cases/rwave_cases.json
	@mkdir -p $(dir $@)
	cd dv/rwave && python3 make_vectors.py $(dir $@)
	@touch $@

# filter outputs against scipy.signal on the same input, spikes and rails included
RWAVE_TESTS += rwave_filter_scipy
rwave_filter_scipy_FILES := $(UR)/rwave.f
rwave_filter_scipy_TOP := tb_pcp_rwave
rwave_filter_scipy_SEED := 1
rwave_filter_scipy_ARGS := +vectors=$(BUILD)/rwave/filter -G CHECK_FILTER=1 -G CHECK_DETECT=0
rwave_filter_scipy_RANDINIT :=

# correlation sums and metric decisions against the testbench's own arithmetic,
# R times against the true peaks
RWAVE_TESTS += rwave_ncc_basic
rwave_ncc_basic_FILES := $(UR)/rwave.f
rwave_ncc_basic_TOP := tb_pcp_rwave
rwave_ncc_basic_SEED := 1
rwave_ncc_basic_ARGS := +vectors=$(BUILD)/rwave/basic +min_rwaves=20 +min_above=20
rwave_ncc_basic_RANDINIT :=

# a pacing spike and a tall T-wave in every refractory period
RWAVE_TESTS += rwave_refractory
rwave_refractory_FILES := $(UR)/rwave.f
rwave_refractory_TOP := tb_pcp_rwave
rwave_refractory_SEED := 1
rwave_refractory_ARGS := +vectors=$(BUILD)/rwave/refractory +min_rwaves=20
rwave_refractory_RANDINIT :=

# a run of ectopic beats after the template is learned
RWAVE_TESTS += rwave_ectopic_run
rwave_ectopic_run_FILES := $(UR)/rwave.f
rwave_ectopic_run_TOP := tb_pcp_rwave
rwave_ectopic_run_SEED := 1
rwave_ectopic_run_ARGS := +vectors=$(BUILD)/rwave/ectopic +min_rwaves=20
rwave_ectopic_run_RANDINIT :=

# amplitude down by ten in mid-run
RWAVE_TESTS += rwave_gain_step
rwave_gain_step_FILES := $(UR)/rwave.f
rwave_gain_step_TOP := tb_pcp_rwave
rwave_gain_step_SEED := 1
rwave_gain_step_ARGS := +vectors=$(BUILD)/rwave/gain +min_rwaves=25
rwave_gain_step_RANDINIT :=

# lead-off for one second, its report, silence and recovery with the template kept
RWAVE_TESTS += rwave_leadoff
rwave_leadoff_FILES := $(UR)/rwave.f
rwave_leadoff_TOP := tb_pcp_rwave
rwave_leadoff_SEED := 1
rwave_leadoff_ARGS := +vectors=$(BUILD)/rwave/leadoff +min_rwaves=25 +min_leadoff=1 +relearn=1
rwave_leadoff_RANDINIT :=

# the same with random start values in the detector's flops
RWAVE_TESTS += rwave_leadoff_randinit
rwave_leadoff_randinit_FILES := $(UR)/rwave.f
rwave_leadoff_randinit_TOP := tb_pcp_rwave
rwave_leadoff_randinit_SEED := 2
rwave_leadoff_randinit_ARGS := +vectors=$(BUILD)/rwave/leadoff +min_rwaves=25 +min_leadoff=1 +relearn=1
rwave_leadoff_randinit_RANDINIT := pcp_rwave_detector

# lead-offs 55 ms and 150 ms after a beat, whose R-waves must be reported
RWAVE_TESTS += rwave_leadoff_beat
rwave_leadoff_beat_FILES := $(UR)/rwave.f
rwave_leadoff_beat_TOP := tb_pcp_rwave
rwave_leadoff_beat_SEED := 1
rwave_leadoff_beat_ARGS := +vectors=$(BUILD)/rwave/leadoff_beat +min_rwaves=30 +min_leadoff=2 +relearn=2
rwave_leadoff_beat_RANDINIT :=

TESTS += $(RWAVE_TESTS)
$(addprefix run-test-,$(RWAVE_TESTS)): $(RWAVE_VECTORS)
ifneq ($(filter $(T),$(RWAVE_TESTS)),)
test-one: $(RWAVE_VECTORS)
endif

