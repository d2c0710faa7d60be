# ECG front end and clock fit. One stanza per test.
UECG := dv/unit/ecg

TESTS += ecg_frames
ecg_frames_FILES := $(UECG)/ecg.f
ecg_frames_TOP := tb_pcp_ecg
ecg_frames_SEED := 1
ecg_frames_ARGS := +test=frames +samples=40 +div=3

TESTS += ecg_frames_slow
ecg_frames_slow_FILES := $(UECG)/ecg.f
ecg_frames_slow_TOP := tb_pcp_ecg
ecg_frames_slow_SEED := 2
ecg_frames_slow_ARGS := +test=frames +samples=12 +div=255

TESTS += ecg_fit
ecg_fit_FILES := $(UECG)/ecg.f
ecg_fit_TOP := tb_pcp_ecg
ecg_fit_SEED := 1
ecg_fit_ARGS := +test=fit +samples=12000 +origin=281474000000000

TESTS += ecg_leadoff
ecg_leadoff_FILES := $(UECG)/ecg.f
ecg_leadoff_TOP := tb_pcp_ecg
ecg_leadoff_SEED := 1
ecg_leadoff_ARGS := +test=leadoff +samples=120

TESTS += ecg_reset
ecg_reset_FILES := $(UECG)/ecg.f
ecg_reset_TOP := tb_pcp_ecg
ecg_reset_SEED := 1
ecg_reset_ARGS := +test=reset +samples=20 +div=2

TESTS += ecg_reset_short
ecg_reset_short_FILES := $(UECG)/ecg.f
ecg_reset_short_TOP := tb_pcp_ecg
ecg_reset_short_SEED := 2
ecg_reset_short_ARGS := +test=reset +samples=20 +div=1 +reset_clocks=1

TESTS += ecg_gap
ecg_gap_FILES := $(UECG)/ecg.f
ecg_gap_TOP := tb_pcp_ecg
ecg_gap_SEED := 1
ecg_gap_ARGS := +test=gap +samples=8550 +max_cycles=3000000

TESTS += ecg_rate
ecg_rate_FILES := $(UECG)/ecg.f
ecg_rate_TOP := tb_pcp_ecg
ecg_rate_SEED := 1
ecg_rate_ARGS := +test=rate +samples=9000 +div=1

TESTS += ecg_boundary
ecg_boundary_FILES := $(UECG)/ecg.f
ecg_boundary_TOP := tb_pcp_ecg
ecg_boundary_SEED := 1
ecg_boundary_ARGS := +test=boundary +samples=200 +div=2

TESTS += ecg_reenable
ecg_reenable_FILES := $(UECG)/ecg.f
ecg_reenable_TOP := tb_pcp_ecg
ecg_reenable_SEED := 3
ecg_reenable_ARGS := +test=reenable +samples=60 +div=3

TESTS += ecg_sparse
ecg_sparse_FILES := $(UECG)/ecg.f
ecg_sparse_TOP := tb_pcp_ecg
ecg_sparse_SEED := 2
ecg_sparse_ARGS := +test=sparse +samples=14000

TESTS += ecg_slope_divider
ecg_slope_divider_FILES := $(UECG)/slope_divider.f
ecg_slope_divider_TOP := tb_pcp_ecg_slope_divider
ecg_slope_divider_SEED := 1
ecg_slope_divider_ARGS :=

TESTS += ecg_line_race
ecg_line_race_FILES := $(UECG)/ecg.f
ecg_line_race_TOP := tb_pcp_ecg
ecg_line_race_SEED := 1
ecg_line_race_ARGS := +test=line_race +samples=40 +div=3 +step=7A120000

TESTS += ecg_line_stop
ecg_line_stop_FILES := $(UECG)/ecg.f
ecg_line_stop_TOP := tb_pcp_ecg
ecg_line_stop_SEED := 1
ecg_line_stop_ARGS := +test=line_stop +samples=40 +div=3 +step=7A120000
