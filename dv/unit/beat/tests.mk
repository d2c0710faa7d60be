# Unit tests of the beat source, gate tagger and list-mode formatter. File lists
# are read with -F, paths relative to each list.
UB := dv/unit/beat

# trigger timing against local time kept by the testbench
TESTS += beat_trigger
beat_trigger_FILES := $(UB)/trigger.f
beat_trigger_TOP := tb_pcp_trigger
beat_trigger_SEED := 1
beat_trigger_ARGS :=
beat_trigger_RANDINIT :=

TESTS += beat_trigger_latency
beat_trigger_latency_FILES := $(UB)/trigger.f
beat_trigger_latency_TOP := tb_pcp_trigger
beat_trigger_latency_SEED := 2
beat_trigger_latency_ARGS := -G TIME_STEP=305419896 -G LATENCY=1000
beat_trigger_latency_RANDINIT :=

# latency larger than local time, so t_R wraps below zero
TESTS += beat_trigger_wrap
beat_trigger_wrap_FILES := $(UB)/trigger.f
beat_trigger_wrap_TOP := tb_pcp_trigger
beat_trigger_wrap_SEED := 3
beat_trigger_wrap_ARGS := -G TIME_STEP=4294967295 -G LATENCY=16777215
beat_trigger_wrap_RANDINIT :=

# classifier
TESTS += beat_missed
beat_missed_FILES := $(UB)/classifier.f
beat_missed_TOP := tb_pcp_beat_classifier
beat_missed_SEED := 1
beat_missed_ARGS := +scenario=0
beat_missed_RANDINIT :=

TESTS += beat_rclass_commit
beat_rclass_commit_FILES := $(UB)/classifier.f
beat_rclass_commit_TOP := tb_pcp_beat_classifier
beat_rclass_commit_SEED := 1
beat_rclass_commit_ARGS := +scenario=1
beat_rclass_commit_RANDINIT :=

TESTS += beat_gate_delay_shorten
beat_gate_delay_shorten_FILES := $(UB)/classifier.f
beat_gate_delay_shorten_TOP := tb_pcp_beat_classifier
beat_gate_delay_shorten_SEED := 1
beat_gate_delay_shorten_ARGS := +scenario=2
beat_gate_delay_shorten_RANDINIT :=

# rr history: bins at every bin edge and at random values, median after each
TESTS += beat_history_bins
beat_history_bins_FILES := $(UB)/history.f
beat_history_bins_TOP := tb_pcp_beat_history
beat_history_bins_SEED := 1
beat_history_bins_ARGS :=
beat_history_bins_RANDINIT :=

# adaptive band over 320 beats; the local time step puts about 2048 coarse
# units in a clock, so cardiac intervals of a second take about 1,900 clocks
BEAT_CARDIAC_STEP := +step_shift=11

TESTS += beat_adaptive_band
beat_adaptive_band_FILES := $(UB)/classifier.f
beat_adaptive_band_TOP := tb_pcp_beat_classifier
beat_adaptive_band_SEED := 1
beat_adaptive_band_ARGS := +scenario=3 +beats=320 $(BEAT_CARDIAC_STEP)
beat_adaptive_band_RANDINIT :=

TESTS += beat_adaptive_band_2
beat_adaptive_band_2_FILES := $(UB)/classifier.f
beat_adaptive_band_2_TOP := tb_pcp_beat_classifier
beat_adaptive_band_2_SEED := 2
beat_adaptive_band_2_ARGS := +scenario=3 +beats=320 $(BEAT_CARDIAC_STEP)
beat_adaptive_band_2_RANDINIT := pcp_beat_classifier

TESTS += beat_leadoff
beat_leadoff_FILES := $(UB)/classifier.f
beat_leadoff_TOP := tb_pcp_beat_classifier
beat_leadoff_SEED := 1
beat_leadoff_ARGS := +scenario=4 +beats=60 $(BEAT_CARDIAC_STEP)
beat_leadoff_RANDINIT :=

TESTS += beat_source_switch
beat_source_switch_FILES := $(UB)/classifier.f
beat_source_switch_TOP := tb_pcp_beat_classifier
beat_source_switch_SEED := 1
beat_source_switch_ARGS := +scenario=5 +beats=60 $(BEAT_CARDIAC_STEP)
beat_source_switch_RANDINIT :=

TESTS += beat_refractory
beat_refractory_FILES := $(UB)/classifier.f
beat_refractory_TOP := tb_pcp_beat_classifier
beat_refractory_SEED := 1
beat_refractory_ARGS := +scenario=6
beat_refractory_RANDINIT :=

TESTS += beat_commit_room
beat_commit_room_FILES := $(UB)/classifier.f
beat_commit_room_TOP := tb_pcp_beat_classifier
beat_commit_room_SEED := 1
beat_commit_room_ARGS := +scenario=7
beat_commit_room_RANDINIT :=

# r-waves timed at or before the last one taken, also right after a commit
# switches the source
TESTS += beat_refractory_earlier
beat_refractory_earlier_FILES := $(UB)/classifier.f
beat_refractory_earlier_TOP := tb_pcp_beat_classifier
beat_refractory_earlier_SEED := 1
beat_refractory_earlier_ARGS := +scenario=8
beat_refractory_earlier_RANDINIT :=

# gate tagger
TESTS += beat_gate_codes
beat_gate_codes_FILES := $(UB)/tagger.f
beat_gate_codes_TOP := tb_pcp_gate_tagger
beat_gate_codes_SEED := 1
beat_gate_codes_ARGS := -G SCENARIO=0
beat_gate_codes_RANDINIT :=

TESTS += beat_gate_codes_randinit
beat_gate_codes_randinit_FILES := $(UB)/tagger.f
beat_gate_codes_randinit_TOP := tb_pcp_gate_tagger
beat_gate_codes_randinit_SEED := 3
beat_gate_codes_randinit_ARGS := -G SCENARIO=0
beat_gate_codes_randinit_RANDINIT := pcp_gate_tagger

TESTS += beat_epoch_boundary
beat_epoch_boundary_FILES := $(UB)/tagger.f
beat_epoch_boundary_TOP := tb_pcp_gate_tagger
beat_epoch_boundary_SEED := 1
beat_epoch_boundary_ARGS := -G SCENARIO=1
beat_epoch_boundary_RANDINIT :=

TESTS += beat_same_time_order
beat_same_time_order_FILES := $(UB)/tagger.f
beat_same_time_order_TOP := tb_pcp_gate_tagger
beat_same_time_order_SEED := 1
beat_same_time_order_ARGS := -G SCENARIO=2
beat_same_time_order_RANDINIT :=

TESTS += beat_late_rwave
beat_late_rwave_FILES := $(UB)/tagger.f
beat_late_rwave_TOP := tb_pcp_gate_tagger
beat_late_rwave_SEED := 1
beat_late_rwave_ARGS := -G SCENARIO=3
beat_late_rwave_RANDINIT :=

TESTS += beat_queue_overflow
beat_queue_overflow_FILES := $(UB)/tagger.f
beat_queue_overflow_TOP := tb_pcp_gate_tagger
beat_queue_overflow_SEED := 1
beat_queue_overflow_ARGS := -G SCENARIO=4
beat_queue_overflow_RANDINIT :=

# a commit with no beat open applies at its mark ahead of a missed close keyed
# after that mark and queued before it
TESTS += beat_mark_commit_order
beat_mark_commit_order_FILES := $(UB)/tagger.f
beat_mark_commit_order_TOP := tb_pcp_gate_tagger
beat_mark_commit_order_SEED := 1
beat_mark_commit_order_ARGS := -G SCENARIO=5
beat_mark_commit_order_RANDINIT :=

# records held at a flagged mark while old-epoch coincidences keyed after their
# starts pass, with new-epoch coincidences behind it keyed before their starts
TESTS += beat_records_ahead
beat_records_ahead_FILES := $(UB)/tagger.f
beat_records_ahead_TOP := tb_pcp_gate_tagger
beat_records_ahead_SEED := 1
beat_records_ahead_ARGS := -G SCENARIO=6
beat_records_ahead_RANDINIT :=

# twelve records while only recovery markers keyed after them pass, then a
# prompt in beat 1
TESTS += beat_records_rejoins
beat_records_rejoins_FILES := $(UB)/tagger.f
beat_records_rejoins_TOP := tb_pcp_gate_tagger
beat_records_rejoins_SEED := 1
beat_records_rejoins_ARGS := -G SCENARIO=7
beat_records_rejoins_RANDINIT :=

# stale markers, recovery markers and loss reports keyed after a start
TESTS += beat_marker_tokens
beat_marker_tokens_FILES := $(UB)/tagger.f
beat_marker_tokens_TOP := tb_pcp_gate_tagger
beat_marker_tokens_SEED := 1
beat_marker_tokens_ARGS := -G SCENARIO=8
beat_marker_tokens_RANDINIT :=

# starts around the bound of a flagged mark, and before a plain mark
TESTS += beat_flagged_bound
beat_flagged_bound_FILES := $(UB)/tagger.f
beat_flagged_bound_TOP := tb_pcp_gate_tagger
beat_flagged_bound_SEED := 1
beat_flagged_bound_ARGS := -G SCENARIO=9
beat_flagged_bound_RANDINIT :=

# a commit with no beat open applies at its mark after a recovery marker keyed
# after that mark
TESTS += beat_mark_commit_recover
beat_mark_commit_recover_FILES := $(UB)/tagger.f
beat_mark_commit_recover_TOP := tb_pcp_gate_tagger
beat_mark_commit_recover_SEED := 1
beat_mark_commit_recover_ARGS := -G SCENARIO=10
beat_mark_commit_recover_RANDINIT :=

# ten starts after the bound of a flagged mark, more than the queue holds
TESTS += beat_records_crowded
beat_records_crowded_FILES := $(UB)/tagger.f
beat_records_crowded_TOP := tb_pcp_gate_tagger
beat_records_crowded_SEED := 1
beat_records_crowded_ARGS := -G SCENARIO=11
beat_records_crowded_RANDINIT :=

# per-gate totals of beats held at a flagged mark, before and after they pass
TESTS += beat_hold_counts
beat_hold_counts_FILES := $(UB)/tagger.f
beat_hold_counts_TOP := tb_pcp_gate_tagger
beat_hold_counts_SEED := 1
beat_hold_counts_ARGS := -G SCENARIO=12
beat_hold_counts_RANDINIT :=

# late records before and after the bound of a flagged mark, and after the mark
TESTS += beat_hold_late
beat_hold_late_FILES := $(UB)/tagger.f
beat_hold_late_TOP := tb_pcp_gate_tagger
beat_hold_late_SEED := 1
beat_hold_late_ARGS := -G SCENARIO=13
beat_hold_late_RANDINIT :=

# pending left high after its mark, a second commit, and pending over queued records
TESTS += beat_hold_rearm
beat_hold_rearm_FILES := $(UB)/tagger.f
beat_hold_rearm_TOP := tb_pcp_gate_tagger
beat_hold_rearm_SEED := 1
beat_hold_rearm_ARGS := -G SCENARIO=14
beat_hold_rearm_RANDINIT :=

# a second commit while the first flagged mark waits behind a stalled output
TESTS += beat_hold_two_commits
beat_hold_two_commits_FILES := $(UB)/tagger.f
beat_hold_two_commits_TOP := tb_pcp_gate_tagger
beat_hold_two_commits_SEED := 1
beat_hold_two_commits_ARGS := -G SCENARIO=15
beat_hold_two_commits_RANDINIT :=

# list-mode formatter
TESTS += fmt_words
fmt_words_FILES := $(UB)/fmt.f
fmt_words_TOP := tb_pcp_listmode_fmt
fmt_words_SEED := 1
fmt_words_ARGS :=
fmt_words_RANDINIT :=

TESTS += fmt_words_randinit
fmt_words_randinit_FILES := $(UB)/fmt.f
fmt_words_randinit_TOP := tb_pcp_listmode_fmt
fmt_words_randinit_SEED := 2
fmt_words_randinit_ARGS := -G EPOCH_PERCENT=20
fmt_words_randinit_RANDINIT := pcp_listmode_fmt
