# Top-level ECG tests: pcp_top with the ECG ADC model on the SPI pins. ECG time is compressed
# to a sample every 130 clocks, and the lead-off test must cover 2,048 ms of scanner time, so
# some tests need more than the default wall-clock limit.
TOP_ECG_DV := dv/top_ecg

define top_ecg_test
TESTS += $(1)
$(1)_FILES := $(TOP_ECG_DV)/tb_top_ecg.f
$(1)_TOP := tb_top
$(1)_SEED := 1
$(1)_ARGS := +test=$(1) -GN_SECTORS=4 -GN_CRYSTALS=512 +outdir=$(TEST_OUT)/$(1) +max_cycles=$(2)
$(1)_TIMEOUT := $(3)
endef

$(eval $(call top_ecg_test,top_ecg_frontend,4000000,1200))
$(eval $(call top_ecg_test,top_ecg_clockfit,6000000,1800))
$(eval $(call top_ecg_test,top_ecg_beats,10000000,2400))
$(eval $(call top_ecg_test,top_ecg_refractory,8000000,2400))
$(eval $(call top_ecg_test,top_ecg_leadoff_long,16000000,3000))

# wall-clock limits above the runner's default, for make test and make test-one
TOP_ECG_TESTS := top_ecg_frontend top_ecg_clockfit top_ecg_beats top_ecg_refractory top_ecg_leadoff_long
$(foreach t,$(TOP_ECG_TESTS),$(eval run-test-$(t): export TEST_TIMEOUT := $($(t)_TIMEOUT)))
ifneq ($(filter $(T),$(TOP_ECG_TESTS)),)
test-one: export TEST_TIMEOUT := $($(T)_TIMEOUT)
endif
