# Top-level ECG tests: pcp_top with the ECG ADC model on the SPI pins, a sample every 130
# clocks. The simulator takes 8,000 to 9,000 clocks a processor second on pcp_top, so a
# second of ECG time costs about half a processor minute. The arguments are the watchdog in clocks
# and the wall-clock limit in seconds, which TOP_ECG_TIMEOUT overrides for a single run,
# and the list the test joins. The watchdog ends a run that goes on too long, so the
# limits of make long lie far above the runs' times and only guard against a hang.
# Only top_ecg_beats_1 and top_ecg_frame_start run in make ci, the rest in make long.
TOP_ECG_DV := dv/top_ecg

# A fourth argument of LONG_RUN registers the test for the release run instead of make test.
define top_ecg_test
$(or $(4),TESTS) += $(1)
$(1)_FILES := $(TOP_ECG_DV)/tb_top_ecg.f
$(1)_TOP := tb_top
$(1)_SEED := 1
$(1)_ARGS := +test=$(1) -GN_SECTORS=4 -GN_CRYSTALS=512 +outdir=$(TEST_OUT)/$(1) +max_cycles=$(2)
$(1)_TIMEOUT := $(or $(TOP_ECG_TIMEOUT),$(3))
TOP_ECG_TESTS += $(1)
endef

TOP_ECG_TESTS :=
$(eval $(call top_ecg_test,top_ecg_beats_1,2000000,2400,TESTS))
# the lead goes off after the last beat, the cheapest lead-off verdict in the list-mode
top_ecg_beats_1_ARGS += +end_leadoff
# data-ready every 174 clocks at SPI_DIV 3 for 320 samples
$(eval $(call top_ecg_test,top_ecg_frame_start,200000,3600,TESTS))
$(eval $(call top_ecg_test,top_ecg_frontend,1000000,7200,LONG_RUN))
$(eval $(call top_ecg_test,top_ecg_clockfit,1300000,7200,LONG_RUN))
$(foreach seed,2 3 4,$(eval $(call top_ecg_test,top_ecg_beats_$(seed),2000000,7200,LONG_RUN)))
$(eval $(call top_ecg_test,top_ecg_refractory,2600000,7200,LONG_RUN))
# The lead-off alone must last 7.8 million clocks, so the run is 11.0 million clocks and took
# 12.2 processor minutes in make long, too long for make test.
$(eval $(call top_ecg_test,top_ecg_leadoff_long,12000000,14400,LONG_RUN))

$(foreach t,$(TOP_ECG_TESTS),$(eval run-test-$(t): export TEST_TIMEOUT := $($(t)_TIMEOUT)))
ifneq ($(filter $(T),$(TOP_ECG_TESTS)),)
test-one: export TEST_TIMEOUT := $($(T)_TIMEOUT)
endif

# beat-source switches between the trigger and the ECG detector under commits of both
# classes, 26 beats at 160 a minute
LONG_RUN += top_ecg_reconfig
top_ecg_reconfig_FILES := $(TOP_ECG_DV)/tb_top_ecg.f
top_ecg_reconfig_TOP := tb_top
top_ecg_reconfig_SEED := 1
top_ecg_reconfig_ARGS := +test=top_ecg_reconfig -GN_SECTORS=4 -GN_CRYSTALS=512 +outdir=$(TEST_OUT)/top_ecg_reconfig +max_cycles=4000000
top_ecg_reconfig_TIMEOUT := 7200
run-test-top_ecg_reconfig: export TEST_TIMEOUT := $(top_ecg_reconfig_TIMEOUT)

# the same with each trigger pulse 5 ms ahead of its R peak; the two took 5.7 and 5.9
# processor minutes in make long
LONG_RUN += top_ecg_reconfig_lead
top_ecg_reconfig_lead_FILES := $(TOP_ECG_DV)/tb_top_ecg.f
top_ecg_reconfig_lead_TOP := tb_top
top_ecg_reconfig_lead_SEED := 1
top_ecg_reconfig_lead_ARGS := +test=top_ecg_reconfig_lead -GN_SECTORS=4 -GN_CRYSTALS=512 +outdir=$(TEST_OUT)/top_ecg_reconfig_lead +max_cycles=4000000
top_ecg_reconfig_lead_TIMEOUT := 7200
run-test-top_ecg_reconfig_lead: export TEST_TIMEOUT := $(top_ecg_reconfig_lead_TIMEOUT)
