# ECG unit tests. The detection runs feed pcp_rwave_filter and pcp_rwave_detector below the SPI
# port with 500 synthetic beats per seed, scored against the generator's truth by
# dv/ecg/ecg_score.py.
ECG_DV := dv/ecg

# the Python references against exact calculations, and each one failing on a bad input
TESTS += ecg_ref_selftest
ecg_ref_selftest_FILES := $(ECG_DV)/ref.f
ecg_ref_selftest_TOP := tb_ecg_ref
ecg_ref_selftest_SEED := 1
ecg_ref_selftest_ARGS := +outdir=$(TEST_OUT)/ecg_ref_selftest

# front end and clock fit with the ADC model: SPI frames, arrivals, missing samples, overruns,
# lead-off flags and the fit against the least-squares reference, over 24,600 samples
TESTS += ecg_frontend
ecg_frontend_FILES := $(ECG_DV)/frontend.f
ecg_frontend_TOP := tb_ecg_frontend
ecg_frontend_SEED := 1
ecg_frontend_ARGS := +outdir=$(TEST_OUT)/ecg_frontend +max_cycles=8000000

define ecg_detect_test
$(2) += ecg_detect_$(1)
ecg_detect_$(1)_FILES := $(ECG_DV)/detect.f
ecg_detect_$(1)_TOP := tb_ecg_detect
ecg_detect_$(1)_SEED := $(1)
ecg_detect_$(1)_ARGS := +wave_seed=$(1) +beats=500 +outdir=$(TEST_OUT)/ecg_detect_$(1) +max_cycles=200000000
endef

# seeds 5 to 8 were not run while the detector's constants were tuned
# make ci scores seed 1, and seeds 2 to 8 run in make long
$(eval $(call ecg_detect_test,1,TESTS))
$(foreach seed,2 3 4 5 6 7 8,$(eval $(call ecg_detect_test,$(seed),LONG_RUN)))

# about 110 million clocks per detection seed, 0.8 to 1.4 processor minutes in make test-one
ECG_LONG_TESTS := ecg_frontend $(foreach seed,1 2 3 4 5 6 7 8,ecg_detect_$(seed))
$(foreach t,$(ECG_LONG_TESTS),$(eval run-test-$(t): export TEST_TIMEOUT := 1800))
ifneq ($(filter $(T),$(ECG_LONG_TESTS)),)
test-one: export TEST_TIMEOUT := 1800
endif
