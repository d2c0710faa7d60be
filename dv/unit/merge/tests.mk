# Unit tests of the time merge (rtl/merge/). One stanza per test:
#   TESTS += NAME; NAME_FILES, NAME_TOP, NAME_SEED, NAME_ARGS, NAME_RANDINIT.
UM := dv/unit/merge

TESTS += merge_random
merge_random_FILES    := $(UM)/merge.f
merge_random_TOP      := tb_pcp_merge
merge_random_SEED     := 1
merge_random_ARGS     := +test=merge_random
merge_random_RANDINIT := 

TESTS += merge_ties
merge_ties_FILES    := $(UM)/merge.f
merge_ties_TOP      := tb_pcp_merge
merge_ties_SEED     := 2
merge_ties_ARGS     := +test=merge_ties
merge_ties_RANDINIT := 

TESTS += merge_watermarks
merge_watermarks_FILES    := $(UM)/merge.f
merge_watermarks_TOP      := tb_pcp_merge
merge_watermarks_SEED     := 3
merge_watermarks_ARGS     := +test=merge_watermarks
merge_watermarks_RANDINIT := 

TESTS += merge_wrap
merge_wrap_FILES    := $(UM)/merge.f
merge_wrap_TOP      := tb_pcp_merge
merge_wrap_SEED     := 4
merge_wrap_ARGS     := +test=merge_wrap
merge_wrap_RANDINIT := 

TESTS += merge_marks
merge_marks_FILES    := $(UM)/merge.f
merge_marks_TOP      := tb_pcp_merge
merge_marks_SEED     := 5
merge_marks_ARGS     := +test=merge_marks
merge_marks_RANDINIT := 

TESTS += merge_loss
merge_loss_FILES    := $(UM)/merge.f
merge_loss_TOP      := tb_pcp_merge
merge_loss_SEED     := 6
merge_loss_ARGS     := +test=merge_loss
merge_loss_RANDINIT := 

TESTS += merge_backpressure
merge_backpressure_FILES    := $(UM)/merge.f
merge_backpressure_TOP      := tb_pcp_merge
merge_backpressure_SEED     := 7
merge_backpressure_ARGS     := +test=merge_backpressure
merge_backpressure_RANDINIT := 

TESTS += merge_stale_rejoin
merge_stale_rejoin_FILES    := $(UM)/merge.f
merge_stale_rejoin_TOP      := tb_pcp_merge
merge_stale_rejoin_SEED     := 8
merge_stale_rejoin_ARGS     := +test=merge_stale_rejoin
merge_stale_rejoin_RANDINIT := 

TESTS += merge_all_stale
merge_all_stale_FILES    := $(UM)/merge.f
merge_all_stale_TOP      := tb_pcp_merge
merge_all_stale_SEED     := 9
merge_all_stale_ARGS     := +test=merge_all_stale
merge_all_stale_RANDINIT := 

TESTS += merge_stale_jump
merge_stale_jump_FILES    := $(UM)/merge.f
merge_stale_jump_TOP      := tb_pcp_merge
merge_stale_jump_SEED     := 10
merge_stale_jump_ARGS     := +test=merge_stale_jump
merge_stale_jump_RANDINIT := 

TESTS += merge_reset
merge_reset_FILES    := $(UM)/merge.f
merge_reset_TOP      := tb_pcp_merge
merge_reset_SEED     := 11
merge_reset_ARGS     := +test=merge_reset
merge_reset_RANDINIT := 

TESTS += merge_rate_16
merge_rate_16_FILES    := $(UM)/merge.f
merge_rate_16_TOP      := tb_pcp_merge
merge_rate_16_SEED     := 12
merge_rate_16_ARGS     := +test=merge_rate_16
merge_rate_16_RANDINIT := 

TESTS += merge_unused_leaves_4
merge_unused_leaves_4_FILES    := $(UM)/merge.f
merge_unused_leaves_4_TOP      := tb_pcp_merge
merge_unused_leaves_4_SEED     := 13
merge_unused_leaves_4_ARGS     := +test=merge_unused_leaves -G N_SECTORS=4
merge_unused_leaves_4_RANDINIT := 

TESTS += merge_unused_leaves_5
merge_unused_leaves_5_FILES    := $(UM)/merge.f
merge_unused_leaves_5_TOP      := tb_pcp_merge
merge_unused_leaves_5_SEED     := 14
merge_unused_leaves_5_ARGS     := +test=merge_unused_leaves -G N_SECTORS=5
merge_unused_leaves_5_RANDINIT := 

TESTS += merge_random_init
merge_random_init_FILES    := $(UM)/merge.f
merge_random_init_TOP      := tb_pcp_merge
merge_random_init_SEED     := 15
merge_random_init_ARGS     := +test=merge_random_init
merge_random_init_RANDINIT := pcp_merge
TESTS += merge_quick_rejoin
merge_quick_rejoin_FILES    := $(UM)/merge.f
merge_quick_rejoin_TOP      := tb_pcp_merge
merge_quick_rejoin_SEED     := 16
merge_quick_rejoin_ARGS     := +test=merge_quick_rejoin
merge_quick_rejoin_RANDINIT := 

TESTS += merge_rejoin_race
merge_rejoin_race_FILES    := $(UM)/merge.f
merge_rejoin_race_TOP      := tb_pcp_merge
merge_rejoin_race_SEED     := 17
merge_rejoin_race_ARGS     := +test=merge_rejoin_race -G N_SECTORS=4
merge_rejoin_race_RANDINIT := 

TESTS += merge_marker_flood
merge_marker_flood_FILES    := $(UM)/merge.f
merge_marker_flood_TOP      := tb_pcp_merge
merge_marker_flood_SEED     := 18
merge_marker_flood_ARGS     := +test=merge_marker_flood
merge_marker_flood_RANDINIT := 


TESTS += merge_marker_stall
merge_marker_stall_FILES    := $(UM)/merge.f
merge_marker_stall_TOP      := tb_pcp_merge
merge_marker_stall_SEED     := 19
merge_marker_stall_ARGS     := +test=merge_marker_stall
merge_marker_stall_RANDINIT := 

TESTS += merge_marker_order
merge_marker_order_FILES    := $(UM)/merge.f
merge_marker_order_TOP      := tb_pcp_merge
merge_marker_order_SEED     := 20
merge_marker_order_ARGS     := +test=merge_marker_order
merge_marker_order_RANDINIT := 

TESTS += merge_reset_short
merge_reset_short_FILES    := $(UM)/merge.f
merge_reset_short_TOP      := tb_pcp_merge
merge_reset_short_SEED     := 21
merge_reset_short_ARGS     := +test=merge_reset_short
merge_reset_short_RANDINIT := 
