# Unit tests of the sector ingress and crystal table (rtl/ingress/). One stanza
# per test: TESTS += NAME; NAME_FILES, NAME_TOP, NAME_SEED, NAME_ARGS, NAME_RANDINIT.
UI := dv/unit/ingress

TESTS += ingress_random_disorder
ingress_random_disorder_FILES    := $(UI)/ingress.f
ingress_random_disorder_TOP      := tb_pcp_ingress
ingress_random_disorder_SEED     := 1
ingress_random_disorder_ARGS     := +test=ingress_random_disorder
ingress_random_disorder_RANDINIT := 

TESTS += ingress_watermarks_only
ingress_watermarks_only_FILES    := $(UI)/ingress.f
ingress_watermarks_only_TOP      := tb_pcp_ingress
ingress_watermarks_only_SEED     := 2
ingress_watermarks_only_ARGS     := +test=ingress_watermarks_only
ingress_watermarks_only_RANDINIT := 

TESTS += ingress_watermark_offset
ingress_watermark_offset_FILES    := $(UI)/ingress.f
ingress_watermark_offset_TOP      := tb_pcp_ingress
ingress_watermark_offset_SEED     := 3
ingress_watermark_offset_ARGS     := +test=ingress_watermark_offset
ingress_watermark_offset_RANDINIT := 

TESTS += ingress_forced_release
ingress_forced_release_FILES    := $(UI)/ingress.f
ingress_forced_release_TOP      := tb_pcp_ingress
ingress_forced_release_SEED     := 4
ingress_forced_release_ARGS     := +test=ingress_forced_release
ingress_forced_release_RANDINIT := 

TESTS += ingress_equal_times
ingress_equal_times_FILES    := $(UI)/ingress.f
ingress_equal_times_TOP      := tb_pcp_ingress
ingress_equal_times_SEED     := 5
ingress_equal_times_ARGS     := +test=ingress_equal_times
ingress_equal_times_RANDINIT := 

TESTS += ingress_time_wrap
ingress_time_wrap_FILES    := $(UI)/ingress.f
ingress_time_wrap_TOP      := tb_pcp_ingress
ingress_time_wrap_SEED     := 6
ingress_time_wrap_ARGS     := +test=ingress_time_wrap
ingress_time_wrap_RANDINIT := 

TESTS += ingress_bank_swap_tags
ingress_bank_swap_tags_FILES    := $(UI)/ingress.f
ingress_bank_swap_tags_TOP      := tb_pcp_ingress
ingress_bank_swap_tags_SEED     := 7
ingress_bank_swap_tags_ARGS     := +test=ingress_bank_swap_tags
ingress_bank_swap_tags_RANDINIT := 

TESTS += ingress_energy_window
ingress_energy_window_FILES    := $(UI)/ingress.f
ingress_energy_window_TOP      := tb_pcp_ingress
ingress_energy_window_SEED     := 8
ingress_energy_window_ARGS     := +test=ingress_energy_window
ingress_energy_window_RANDINIT := 

TESTS += ingress_range_check
ingress_range_check_FILES    := $(UI)/ingress.f
ingress_range_check_TOP      := tb_pcp_ingress
ingress_range_check_SEED     := 9
ingress_range_check_ARGS     := +test=ingress_range_check
ingress_range_check_RANDINIT := 

TESTS += ingress_invalid_kinds
ingress_invalid_kinds_FILES    := $(UI)/ingress.f
ingress_invalid_kinds_TOP      := tb_pcp_ingress
ingress_invalid_kinds_SEED     := 10
ingress_invalid_kinds_ARGS     := +test=ingress_invalid_kinds
ingress_invalid_kinds_RANDINIT := 

TESTS += ingress_late_commit
ingress_late_commit_FILES    := $(UI)/ingress.f
ingress_late_commit_TOP      := tb_pcp_ingress
ingress_late_commit_SEED     := 11
ingress_late_commit_ARGS     := +test=ingress_late_commit
ingress_late_commit_RANDINIT := 

TESTS += ingress_stale_rejoin
ingress_stale_rejoin_FILES    := $(UI)/ingress.f
ingress_stale_rejoin_TOP      := tb_pcp_ingress
ingress_stale_rejoin_SEED     := 12
ingress_stale_rejoin_ARGS     := +test=ingress_stale_rejoin
ingress_stale_rejoin_RANDINIT := 

TESTS += ingress_marker_busy
ingress_marker_busy_FILES    := $(UI)/ingress.f
ingress_marker_busy_TOP      := tb_pcp_ingress
ingress_marker_busy_SEED     := 12
ingress_marker_busy_ARGS     := +test=ingress_marker_busy
ingress_marker_busy_RANDINIT := 

TESTS += ingress_stale_long_silence
ingress_stale_long_silence_FILES    := $(UI)/ingress.f
ingress_stale_long_silence_TOP      := tb_pcp_ingress
ingress_stale_long_silence_SEED     := 13
ingress_stale_long_silence_ARGS     := +test=ingress_stale_long_silence
ingress_stale_long_silence_RANDINIT := 

TESTS += ingress_merge_backpressure
ingress_merge_backpressure_FILES    := $(UI)/ingress.f
ingress_merge_backpressure_TOP      := tb_pcp_ingress
ingress_merge_backpressure_SEED     := 14
ingress_merge_backpressure_ARGS     := +test=ingress_merge_backpressure
ingress_merge_backpressure_RANDINIT := 

TESTS += ingress_table_access
ingress_table_access_FILES    := $(UI)/ingress.f
ingress_table_access_TOP      := tb_pcp_ingress
ingress_table_access_SEED     := 15
ingress_table_access_ARGS     := +test=ingress_table_access
ingress_table_access_RANDINIT := 

TESTS += ingress_reset_mid_traffic
ingress_reset_mid_traffic_FILES    := $(UI)/ingress.f
ingress_reset_mid_traffic_TOP      := tb_pcp_ingress
ingress_reset_mid_traffic_SEED     := 16
ingress_reset_mid_traffic_ARGS     := +test=ingress_reset_mid_traffic
ingress_reset_mid_traffic_RANDINIT := 

TESTS += ingress_random_init
ingress_random_init_FILES    := $(UI)/ingress.f
ingress_random_init_TOP      := tb_pcp_ingress
ingress_random_init_SEED     := 17
ingress_random_init_ARGS     := +test=ingress_random_init
ingress_random_init_RANDINIT := pcp_ingress

TESTS += ingress_sorter_rate
ingress_sorter_rate_FILES    := $(UI)/ingress.f
ingress_sorter_rate_TOP      := tb_pcp_ingress
ingress_sorter_rate_SEED     := 18
ingress_sorter_rate_ARGS     := +test=ingress_sorter_rate
ingress_sorter_rate_RANDINIT := 

TESTS += ingress_tag_stall
ingress_tag_stall_FILES    := $(UI)/ingress.f
ingress_tag_stall_TOP      := tb_pcp_ingress
ingress_tag_stall_SEED     := 19
ingress_tag_stall_ARGS     := +test=ingress_tag_stall
ingress_tag_stall_RANDINIT := 
