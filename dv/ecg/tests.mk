# ECG detection runs: pcp_rwave_filter and pcp_rwave_detector fed below the SPI port with
# 500 synthetic beats per seed, scored against the generator's truth by dv/ecg/ecg_score.py
ECG_DV := dv/ecg

# the Python references against exact calculations, and each one failing on a bad input
TESTS += ecg_ref_selftest
ecg_ref_selftest_FILES := $(ECG_DV)/ref.f
ecg_ref_selftest_TOP := tb_ecg_ref
ecg_ref_selftest_SEED := 1
ecg_ref_selftest_ARGS := +outdir=$(TEST_OUT)/ecg_ref_selftest

define ecg_detect_test
TESTS += ecg_detect_$(1)
ecg_detect_$(1)_FILES := $(ECG_DV)/detect.f
ecg_detect_$(1)_TOP := tb_ecg_detect
ecg_detect_$(1)_SEED := $(1)
ecg_detect_$(1)_ARGS := +wave_seed=$(1) +beats=500 +outdir=$(TEST_OUT)/ecg_detect_$(1) +max_cycles=200000000
endef

$(foreach seed,1 2 3 4,$(eval $(call ecg_detect_test,$(seed))))

# about 110 million clocks per seed
$(foreach seed,1 2 3 4,$(eval run-test-ecg_detect_$(seed): export TEST_TIMEOUT := 1800))
ifneq ($(filter $(T),ecg_detect_1 ecg_detect_2 ecg_detect_3 ecg_detect_4),)
test-one: export TEST_TIMEOUT := 1800
endif
