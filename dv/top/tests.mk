# Top-level tests of pcp_top against the transaction-level model (dv/model/).
# One stanza per test: NAME_FILES, NAME_TOP, NAME_SEED, NAME_ARGS, NAME_RANDINIT.
TOP_DV := dv/top
TOP_SMALL := -GN_SECTORS=4 -GN_CRYSTALS=512
TOP_FULL := -GN_SECTORS=16 -GN_CRYSTALS=2048

TESTS += top_smoke
top_smoke_FILES := $(TOP_DV)/tb_top.f
top_smoke_TOP := tb_top
top_smoke_SEED := 1
top_smoke_ARGS := +test=top_smoke $(TOP_SMALL) +max_cycles=200000

# make ci runs top_random on seed 1 under Verilator, and the same traffic on
# the four builds of the sweep under the simulator, so the simulator's runs of
# top_random, seeds 1 to 5, are in make long
LONG_RUN += top_random
top_random_FILES := $(TOP_DV)/tb_top.f
top_random_TOP := tb_top
top_random_SEED := 1
top_random_ARGS := +test=top_random $(TOP_SMALL) +max_cycles=400000

LONG_RUN += top_random_2
top_random_2_FILES := $(TOP_DV)/tb_top.f
top_random_2_TOP := tb_top
top_random_2_SEED := 2
top_random_2_ARGS := +test=top_random $(TOP_SMALL) +max_cycles=400000

LONG_RUN += top_random_3
top_random_3_FILES := $(TOP_DV)/tb_top.f
top_random_3_TOP := tb_top
top_random_3_SEED := 3
top_random_3_ARGS := +test=top_random $(TOP_SMALL) +max_cycles=400000

# top_sweep_16s_2048c_g32 runs the same random traffic, longer, on the same
# 16-sector, 2,048-crystal build in make ci
LONG_RUN += top_default_build
top_default_build_FILES := $(TOP_DV)/tb_top.f
top_default_build_TOP := tb_top
top_default_build_SEED := 1
top_default_build_ARGS := +test=top_default_build $(TOP_FULL) +max_cycles=300000

TESTS += top_throughput
top_throughput_FILES := $(TOP_DV)/tb_top.f
top_throughput_TOP := tb_top
top_throughput_SEED := 1
top_throughput_ARGS := +test=top_throughput -GN_SECTORS=16 -GN_CRYSTALS=512 +max_cycles=400000

TESTS += top_stress_8ns
top_stress_8ns_FILES := $(TOP_DV)/tb_top.f
top_stress_8ns_TOP := tb_top
top_stress_8ns_SEED := 1
top_stress_8ns_ARGS := +test=top_stress_8ns -GN_SECTORS=16 -GN_CRYSTALS=512 +max_cycles=400000

TESTS += top_commit_tm
top_commit_tm_FILES := $(TOP_DV)/tb_top.f
top_commit_tm_TOP := tb_top
top_commit_tm_SEED := 1
top_commit_tm_ARGS := +test=top_commit_tm $(TOP_SMALL) +max_cycles=400000

TESTS += top_rclass_commit
top_rclass_commit_FILES := $(TOP_DV)/tb_top.f
top_rclass_commit_TOP := tb_top
top_rclass_commit_SEED := 1
top_rclass_commit_ARGS := +test=top_rclass_commit $(TOP_SMALL) +max_cycles=400000

TESTS += top_same_time
top_same_time_FILES := $(TOP_DV)/tb_top.f
top_same_time_TOP := tb_top
top_same_time_SEED := 1
top_same_time_ARGS := +test=top_same_time $(TOP_SMALL) +max_cycles=400000

TESTS += top_missed_beats
top_missed_beats_FILES := $(TOP_DV)/tb_top.f
top_missed_beats_TOP := tb_top
top_missed_beats_SEED := 1
top_missed_beats_ARGS := +test=top_missed_beats $(TOP_SMALL) +max_cycles=400000

TESTS += top_stale_window
top_stale_window_FILES := $(TOP_DV)/tb_top.f
top_stale_window_TOP := tb_top
top_stale_window_SEED := 1
top_stale_window_ARGS := +test=top_stale_window $(TOP_SMALL) +max_cycles=400000

LONG_RUN += top_wrap
top_wrap_FILES := $(TOP_DV)/tb_top.f
top_wrap_TOP := tb_top
top_wrap_SEED := 1
top_wrap_ARGS := +test=top_wrap $(TOP_SMALL) +max_cycles=4500000

TESTS += top_ring_overflow
top_ring_overflow_FILES := $(TOP_DV)/tb_top.f
top_ring_overflow_TOP := tb_top
top_ring_overflow_SEED := 1
top_ring_overflow_ARGS := +test=top_ring_overflow $(TOP_SMALL) +max_cycles=400000

TESTS += top_axi_error
top_axi_error_FILES := $(TOP_DV)/tb_top.f
top_axi_error_TOP := tb_top
top_axi_error_SEED := 1
top_axi_error_ARGS := +test=top_axi_error $(TOP_SMALL) +max_cycles=400000

TESTS += top_reset_mid
top_reset_mid_FILES := $(TOP_DV)/tb_top.f
top_reset_mid_TOP := tb_top
top_reset_mid_SEED := 1
top_reset_mid_ARGS := +test=top_reset_mid $(TOP_SMALL) +max_cycles=400000

TESTS += top_randinit
top_randinit_FILES := $(TOP_DV)/tb_top.f
top_randinit_TOP := tb_top
top_randinit_SEED := 5
top_randinit_ARGS := +test=top_randinit $(TOP_SMALL) +max_cycles=300000
top_randinit_RANDINIT := pcp_top

# W from 8 ns to 1 ns at a time-mark commit, new-epoch singles 42 LSBs apart
# across the last old window
TESTS += top_narrow_w
top_narrow_w_FILES := $(TOP_DV)/tb_top.f
top_narrow_w_TOP := tb_top
top_narrow_w_SEED := 1
top_narrow_w_ARGS := +test=top_narrow_w $(TOP_SMALL) +max_cycles=300000

TESTS += top_narrow_w_best
top_narrow_w_best_FILES := $(TOP_DV)/tb_top.f
top_narrow_w_best_TOP := tb_top
top_narrow_w_best_SEED := 1
top_narrow_w_best_ARGS := +test=top_narrow_w_best $(TOP_SMALL) +max_cycles=300000

# nine new singles 240 LSBs apart in the old single's delayed window
TESTS += top_narrow_w_delayed
top_narrow_w_delayed_FILES := $(TOP_DV)/tb_top.f
top_narrow_w_delayed_TOP := tb_top
top_narrow_w_delayed_SEED := 1
top_narrow_w_delayed_ARGS := +test=top_narrow_w_delayed $(TOP_SMALL) +max_cycles=300000

TESTS += top_model_selftest
top_model_selftest_FILES := dv/model/selftest.f
top_model_selftest_TOP := tb_model_selftest
top_model_selftest_SEED := 1
top_model_selftest_ARGS :=

TESTS += top_directed
top_directed_FILES := $(TOP_DV)/tb_top.f
top_directed_TOP := tb_top
top_directed_SEED := 1
top_directed_ARGS := +test=top_directed $(TOP_SMALL) +max_cycles=300000

TESTS += top_late_commit
top_late_commit_FILES := $(TOP_DV)/tb_top.f
top_late_commit_TOP := tb_top
top_late_commit_SEED := 1
top_late_commit_ARGS := +test=top_late_commit $(TOP_SMALL) +max_cycles=300000

TESTS += top_registers
top_registers_FILES := $(TOP_DV)/tb_top.f
top_registers_TOP := tb_top
top_registers_SEED := 1
top_registers_ARGS := +test=top_registers $(TOP_SMALL) +max_cycles=200000

TESTS += top_tag_settings
top_tag_settings_FILES := $(TOP_DV)/tb_top.f
top_tag_settings_TOP := tb_top
top_tag_settings_SEED := 1
top_tag_settings_ARGS := +test=top_tag_settings $(TOP_SMALL) +max_cycles=200000

TESTS += top_dma_pause
top_dma_pause_FILES := $(TOP_DV)/tb_top.f
top_dma_pause_TOP := tb_top
top_dma_pause_SEED := 1
top_dma_pause_ARGS := +test=top_dma_pause $(TOP_SMALL) +max_cycles=300000

# make ci has top_commit_tm on seed 1
LONG_RUN += top_commit_tm_2
top_commit_tm_2_FILES := $(TOP_DV)/tb_top.f
top_commit_tm_2_TOP := tb_top
top_commit_tm_2_SEED := 2
top_commit_tm_2_ARGS := +test=top_commit_tm $(TOP_SMALL) +max_cycles=400000

LONG_RUN += top_random_4
top_random_4_FILES := $(TOP_DV)/tb_top.f
top_random_4_TOP := tb_top
top_random_4_SEED := 4
top_random_4_ARGS := +test=top_random $(TOP_SMALL) +max_cycles=400000

LONG_RUN += top_random_5
top_random_5_FILES := $(TOP_DV)/tb_top.f
top_random_5_TOP := tb_top
top_random_5_SEED := 5
top_random_5_ARGS := +test=top_random -GN_SECTORS=6 -GN_CRYSTALS=1024 +max_cycles=400000

TESTS += top_beat_source
top_beat_source_FILES := $(TOP_DV)/tb_top.f
top_beat_source_TOP := tb_top
top_beat_source_SEED := 1
top_beat_source_ARGS := +test=top_beat_source $(TOP_SMALL) +max_cycles=300000

# make ci has the 16-sector commits of top_reconfig_load, so the full-size
# commit run goes to make long
LONG_RUN += top_commit_tm_full
top_commit_tm_full_FILES := $(TOP_DV)/tb_top.f
top_commit_tm_full_TOP := tb_top
top_commit_tm_full_SEED := 3
top_commit_tm_full_ARGS := +test=top_commit_tm $(TOP_FULL) +max_cycles=600000

TESTS += top_table_access
top_table_access_FILES := $(TOP_DV)/tb_top.f
top_table_access_TOP := tb_top
top_table_access_SEED := 1
top_table_access_ARGS := +test=top_table_access $(TOP_SMALL) +max_cycles=300000

TESTS += top_epoch_order
top_epoch_order_FILES := $(TOP_DV)/tb_top.f
top_epoch_order_TOP := tb_top
top_epoch_order_SEED := 1
top_epoch_order_ARGS := +test=top_epoch_order $(TOP_SMALL) +max_cycles=200000

TESTS += top_stale_commit
top_stale_commit_FILES := $(TOP_DV)/tb_top.f
top_stale_commit_TOP := tb_top
top_stale_commit_SEED := 1
top_stale_commit_ARGS := +test=top_stale_commit $(TOP_SMALL) +max_cycles=400000

# reconfiguration under load, corner cases and the build sweep
# Commits of both classes at random times under full load. The CI run asserts at least 8
# applied commits of each class, and the longer runs at least 32 and every gate count.
# Measured by their .cpu files on a loaded machine, the CI run took 8.6 processor minutes
# and the long runs 8.9 to 10.4 each.
TESTS += top_reconfig_load
top_reconfig_load_FILES := $(TOP_DV)/tb_top.f
top_reconfig_load_TOP := tb_top
top_reconfig_load_SEED := 1
top_reconfig_load_ARGS := +test=top_reconfig_load -GN_SECTORS=16 -GN_CRYSTALS=512 +max_cycles=400000 \
                          +traffic_clocks=40000 +min_commits=8
top_reconfig_load_TIMEOUT := 1200
run-test-top_reconfig_load: export TEST_TIMEOUT := $(top_reconfig_load_TIMEOUT)

define top_reconfig_long
LONG_RUN += top_reconfig_load_$(1)
top_reconfig_load_$(1)_FILES := $(TOP_DV)/tb_top.f
top_reconfig_load_$(1)_TOP := tb_top
top_reconfig_load_$(1)_SEED := $(1)
top_reconfig_load_$(1)_ARGS := +test=top_reconfig_load -GN_SECTORS=16 -GN_CRYSTALS=512 +max_cycles=700000 \
                               +traffic_clocks=180000 +min_commits=32 +all_gate_counts
top_reconfig_load_$(1)_TIMEOUT := 7200
run-test-top_reconfig_load_$(1): export TEST_TIMEOUT := 7200
endef
$(foreach seed,2 3 4,$(eval $(call top_reconfig_long,$(seed))))

LONG_RUN += top_wrap_window
top_wrap_window_FILES := $(TOP_DV)/tb_top.f
top_wrap_window_TOP := tb_top
top_wrap_window_SEED := 1
top_wrap_window_ARGS := +test=top_wrap_window $(TOP_SMALL) +max_cycles=4500000 \
                        +cover_required=c_wrap_open_prompt,c_wrap_open_delayed

TESTS += top_commit_mark_rwave
top_commit_mark_rwave_FILES := $(TOP_DV)/tb_top.f
top_commit_mark_rwave_TOP := tb_top
top_commit_mark_rwave_SEED := 1
top_commit_mark_rwave_ARGS := +test=top_commit_mark_rwave $(TOP_SMALL) +max_cycles=400000

TESTS += top_stale_open_window
top_stale_open_window_FILES := $(TOP_DV)/tb_top.f
top_stale_open_window_TOP := tb_top
top_stale_open_window_SEED := 1
top_stale_open_window_ARGS := +test=top_stale_open_window $(TOP_SMALL) +max_cycles=400000

TESTS += top_refractory_trigger
top_refractory_trigger_FILES := $(TOP_DV)/tb_top.f
top_refractory_trigger_TOP := tb_top
top_refractory_trigger_SEED := 1
top_refractory_trigger_ARGS := +test=top_refractory_trigger $(TOP_SMALL) +max_cycles=400000 +beat_counters

# In make ci, top_reconfig_load has verdicts of the adaptive band checked against
# the model and beat_adaptive_band and beat_adaptive_band_2 test the band in the
# classifier. This run took 8.9 processor minutes in make long.
LONG_RUN += top_adaptive_band
top_adaptive_band_FILES := $(TOP_DV)/tb_top.f
top_adaptive_band_TOP := tb_top
top_adaptive_band_SEED := 1
top_adaptive_band_ARGS := +test=top_adaptive_band $(TOP_SMALL) +max_cycles=2000000 +beat_counters

TESTS += top_sweep_4s_2048c_g1
top_sweep_4s_2048c_g1_FILES := $(TOP_DV)/tb_top.f
top_sweep_4s_2048c_g1_TOP := tb_top
top_sweep_4s_2048c_g1_SEED := 11
top_sweep_4s_2048c_g1_ARGS := +test=top_sweep -GN_SECTORS=4 -GN_CRYSTALS=2048 +gate_count=1 +max_cycles=300000

TESTS += top_sweep_6s_512c_g2
top_sweep_6s_512c_g2_FILES := $(TOP_DV)/tb_top.f
top_sweep_6s_512c_g2_TOP := tb_top
top_sweep_6s_512c_g2_SEED := 12
top_sweep_6s_512c_g2_ARGS := +test=top_sweep -GN_SECTORS=6 -GN_CRYSTALS=512 +gate_count=2 +max_cycles=300000

TESTS += top_sweep_8s_1024c_g31
top_sweep_8s_1024c_g31_FILES := $(TOP_DV)/tb_top.f
top_sweep_8s_1024c_g31_TOP := tb_top
top_sweep_8s_1024c_g31_SEED := 13
top_sweep_8s_1024c_g31_ARGS := +test=top_sweep -GN_SECTORS=8 -GN_CRYSTALS=1024 +gate_count=31 +max_cycles=300000

TESTS += top_sweep_16s_2048c_g32
top_sweep_16s_2048c_g32_FILES := $(TOP_DV)/tb_top.f
top_sweep_16s_2048c_g32_TOP := tb_top
top_sweep_16s_2048c_g32_SEED := 14
top_sweep_16s_2048c_g32_ARGS := +test=top_sweep -GN_SECTORS=16 -GN_CRYSTALS=2048 +gate_count=32 +max_cycles=300000

# top_wrap and top_wrap_window reach the wrap through all 1,125,899 time marks
# before 2^48, three clocks each. They took 14.9 and 14.8 processor minutes in
# make long, where their watchdog of 4.5 million clocks ends them and the
# wall-clock limit is only a guard.
top_wrap_TIMEOUT := 7200
top_wrap_window_TIMEOUT := 7200
run-test-top_wrap: export TEST_TIMEOUT := $(top_wrap_TIMEOUT)
run-test-top_wrap_window: export TEST_TIMEOUT := $(top_wrap_window_TIMEOUT)

TESTS += top_missed_close_mark
top_missed_close_mark_FILES := $(TOP_DV)/tb_top.f
top_missed_close_mark_TOP := tb_top
top_missed_close_mark_SEED := 1
top_missed_close_mark_ARGS := +test=top_missed_close_mark $(TOP_SMALL) +max_cycles=200000

TESTS += top_hold_closed
top_hold_closed_FILES := $(TOP_DV)/tb_top.f
top_hold_closed_TOP := tb_top
top_hold_closed_SEED := 1
top_hold_closed_ARGS := +test=top_hold_closed $(TOP_SMALL) +max_cycles=200000

# stale and recovery markers behind dense loss reports, and beat records placed
# ahead of coincidences keyed before their start
TESTS += top_stale_order
top_stale_order_FILES := $(TOP_DV)/tb_top.f
top_stale_order_TOP := tb_top
top_stale_order_SEED := 1
top_stale_order_ARGS := +test=top_stale_order $(TOP_FULL) +max_cycles=100000 +traffic_clocks=4300

TESTS += top_records_ahead
top_records_ahead_FILES := $(TOP_DV)/tb_top.f
top_records_ahead_TOP := tb_top
top_records_ahead_SEED := 1
top_records_ahead_ARGS := +test=top_records_ahead $(TOP_SMALL) +max_cycles=100000 +beat_counters

TESTS += top_records_ahead_three
top_records_ahead_three_FILES := $(TOP_DV)/tb_top.f
top_records_ahead_three_TOP := tb_top
top_records_ahead_three_SEED := 1
top_records_ahead_three_ARGS := +test=top_records_ahead_three $(TOP_SMALL) +max_cycles=100000 +beat_counters

TESTS += top_records_rejoins
top_records_rejoins_FILES := $(TOP_DV)/tb_top.f
top_records_rejoins_TOP := tb_top
top_records_rejoins_SEED := 1
top_records_rejoins_ARGS := +test=top_records_rejoins $(TOP_SMALL) +max_cycles=100000 +beat_counters

# top_records_rejoins on the default build, 30 processor seconds
TESTS += top_records_rejoins_full
top_records_rejoins_full_FILES := $(TOP_DV)/tb_top.f
top_records_rejoins_full_TOP := tb_top
top_records_rejoins_full_SEED := 1
top_records_rejoins_full_ARGS := +test=top_records_rejoins $(TOP_FULL) +max_cycles=100000 +beat_counters

TESTS += top_records_dropped
top_records_dropped_FILES := $(TOP_DV)/tb_top.f
top_records_dropped_TOP := tb_top
top_records_dropped_SEED := 1
top_records_dropped_ARGS := +test=top_records_dropped $(TOP_SMALL) +max_cycles=100000 +beat_counters

TESTS += top_records_rejoin_late
top_records_rejoin_late_FILES := $(TOP_DV)/tb_top.f
top_records_rejoin_late_TOP := tb_top
top_records_rejoin_late_SEED := 1
top_records_rejoin_late_ARGS := +test=top_records_rejoin_late $(TOP_SMALL) +max_cycles=100000 +beat_counters

# DMA loss markers against write errors and block ends, ring registers while
# disabled, and a reset of one clock
TESTS += top_dma_marker_lost
top_dma_marker_lost_FILES := $(TOP_DV)/tb_top.f
top_dma_marker_lost_TOP := tb_top
top_dma_marker_lost_SEED := 1
top_dma_marker_lost_ARGS := +test=top_dma_marker_lost $(TOP_SMALL) +max_cycles=200000

TESTS += top_dma_marker_split
top_dma_marker_split_FILES := $(TOP_DV)/tb_top.f
top_dma_marker_split_TOP := tb_top
top_dma_marker_split_SEED := 1
top_dma_marker_split_ARGS := +test=top_dma_marker_split $(TOP_SMALL) +max_cycles=200000

TESTS += top_ring_pointer_writes
top_ring_pointer_writes_FILES := $(TOP_DV)/tb_top.f
top_ring_pointer_writes_TOP := tb_top
top_ring_pointer_writes_SEED := 1
top_ring_pointer_writes_ARGS := +test=top_ring_pointer_writes $(TOP_SMALL) +max_cycles=100000

TESTS += top_reset_one_clock
top_reset_one_clock_FILES := $(TOP_DV)/tb_top.f
top_reset_one_clock_TOP := tb_top
top_reset_one_clock_SEED := 1
top_reset_one_clock_ARGS := +test=top_reset_one_clock $(TOP_SMALL) +max_cycles=100000

TESTS += top_reset_one_clock_full
top_reset_one_clock_full_FILES := $(TOP_DV)/tb_top.f
top_reset_one_clock_full_TOP := tb_top
top_reset_one_clock_full_SEED := 1
top_reset_one_clock_full_ARGS := +test=top_reset_one_clock_full $(TOP_FULL) +max_cycles=100000

# beat records next to a flagged time mark, an R-wave class commit at a mark while a
# RECOVER word leaves first, and an R-wave in time behind a RECOVER word
TESTS += top_flagged_bound
top_flagged_bound_FILES := $(TOP_DV)/tb_top.f
top_flagged_bound_TOP := tb_top
top_flagged_bound_SEED := 1
top_flagged_bound_ARGS := +test=top_flagged_bound $(TOP_SMALL) +max_cycles=200000 +beat_counters

TESTS += top_mark_commit_recover
top_mark_commit_recover_FILES := $(TOP_DV)/tb_top.f
top_mark_commit_recover_TOP := tb_top
top_mark_commit_recover_SEED := 1
top_mark_commit_recover_ARGS := +test=top_mark_commit_recover $(TOP_SMALL) +max_cycles=200000

TESTS += top_recover_late_flag
top_recover_late_flag_FILES := $(TOP_DV)/tb_top.f
top_recover_late_flag_TOP := tb_top
top_recover_late_flag_SEED := 1
top_recover_late_flag_ARGS := +test=top_recover_late_flag $(TOP_SMALL) +max_cycles=200000 +beat_counters

# ten beats next to a flagged mark whose records wait for it, with 16 gates
TESTS += top_records_crowded
top_records_crowded_FILES := $(TOP_DV)/tb_top.f
top_records_crowded_TOP := tb_top
top_records_crowded_SEED := 1
top_records_crowded_ARGS := +test=top_records_crowded $(TOP_SMALL) +gate_count=16 +max_cycles=200000 +beat_counters

# top_records_crowded on the default build
TESTS += top_records_crowded_full
top_records_crowded_full_FILES := $(TOP_DV)/tb_top.f
top_records_crowded_full_TOP := tb_top
top_records_crowded_full_SEED := 1
top_records_crowded_full_ARGS := +test=top_records_crowded $(TOP_FULL) +gate_count=16 +max_cycles=200000 +beat_counters

# top_records_crowded with 2 and then 32 gates, a reset between them
TESTS += top_records_crowded_gates
top_records_crowded_gates_FILES := $(TOP_DV)/tb_top.f
top_records_crowded_gates_TOP := tb_top
top_records_crowded_gates_SEED := 1
top_records_crowded_gates_ARGS := +test=top_records_crowded_gates $(TOP_SMALL) +max_cycles=400000 +beat_counters

# old-epoch pairs in four held beats with alternating verdicts, and the per-gate totals
TESTS += top_records_held_totals
top_records_held_totals_FILES := $(TOP_DV)/tb_top.f
top_records_held_totals_TOP := tb_top
top_records_held_totals_SEED := 1
top_records_held_totals_ARGS := +test=top_records_held_totals $(TOP_SMALL) +gate_count=16 +max_cycles=200000 +beat_counters

# a beat that starts at the flagged mark with an R-wave class commit, old pairs keyed after it
TESTS += top_records_same_time
top_records_same_time_FILES := $(TOP_DV)/tb_top.f
top_records_same_time_TOP := tb_top
top_records_same_time_SEED := 1
top_records_same_time_ARGS := +test=top_records_same_time $(TOP_SMALL) +gate_count=16 +max_cycles=200000 +beat_counters

# old-epoch pairs keyed past M + D + W + 2047 from sectors that set LATE_COMMIT
TESTS += top_records_late_commit
top_records_late_commit_FILES := $(TOP_DV)/tb_top.f
top_records_late_commit_TOP := tb_top
top_records_late_commit_SEED := 1
top_records_late_commit_ARGS := +test=top_records_late_commit $(TOP_SMALL) +gate_count=16 +max_cycles=200000 +beat_counters
