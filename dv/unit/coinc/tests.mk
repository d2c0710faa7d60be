# Unit tests of the coincidence unit (rtl/coinc/). One testbench, tb_pcp_coinc,
# with the stimulus chosen by +scenario; the reference is pcp_coinc_model_pkg.
UCO := dv/unit/coinc

TESTS += coinc_sliding_window
coinc_sliding_window_FILES := $(UCO)/coinc.f
coinc_sliding_window_TOP   := tb_pcp_coinc
coinc_sliding_window_SEED  := 1
coinc_sliding_window_ARGS  := +scenario=sliding +window=1000

TESTS += coinc_sliding_window_250
coinc_sliding_window_250_FILES := $(UCO)/coinc.f
coinc_sliding_window_250_TOP   := tb_pcp_coinc
coinc_sliding_window_250_SEED  := 2
coinc_sliding_window_250_ARGS  := +scenario=sliding +window=250

TESTS += coinc_sliding_window_2000
coinc_sliding_window_2000_FILES := $(UCO)/coinc.f
coinc_sliding_window_2000_TOP   := tb_pcp_coinc
coinc_sliding_window_2000_SEED  := 3
coinc_sliding_window_2000_ARGS  := +scenario=sliding +window=2000 +delay=64000

TESTS += coinc_policy_discard
coinc_policy_discard_FILES := $(UCO)/coinc.f
coinc_policy_discard_TOP   := tb_pcp_coinc
coinc_policy_discard_SEED  := 1
coinc_policy_discard_ARGS  := +scenario=policy +policy=0 +random_mask +min_coinc=100 +coarse_energy

TESTS += coinc_policy_best
coinc_policy_best_FILES := $(UCO)/coinc.f
coinc_policy_best_TOP   := tb_pcp_coinc
coinc_policy_best_SEED  := 1
coinc_policy_best_ARGS  := +scenario=policy +policy=2 +random_mask +coarse_energy

TESTS += coinc_fov_mask
coinc_fov_mask_FILES := $(UCO)/coinc.f
coinc_fov_mask_TOP   := tb_pcp_coinc
coinc_fov_mask_SEED  := 2
coinc_fov_mask_ARGS  := +scenario=policy +policy=1 +random_mask

TESTS += coinc_delayed_opener_only
coinc_delayed_opener_only_FILES := $(UCO)/coinc.f
coinc_delayed_opener_only_TOP   := tb_pcp_coinc
coinc_delayed_opener_only_SEED  := 1
coinc_delayed_opener_only_ARGS  := +scenario=delayed +delay=8000 +policy=2 +coarse_energy

TESTS += coinc_delayed_long
coinc_delayed_long_FILES := $(UCO)/coinc.f
coinc_delayed_long_TOP   := tb_pcp_coinc
coinc_delayed_long_SEED  := 2
coinc_delayed_long_ARGS  := +scenario=delayed +delay=64000 +window=2000

TESTS += coinc_delay_full
coinc_delay_full_FILES := $(UCO)/coinc.f
coinc_delay_full_TOP   := tb_pcp_coinc
coinc_delay_full_SEED  := 1
coinc_delay_full_ARGS  := +scenario=delay_full +window=250 +delay=64000 +min_coinc=100

TESTS += coinc_time_wrap
coinc_time_wrap_FILES := $(UCO)/coinc.f
coinc_time_wrap_TOP   := tb_pcp_coinc
coinc_time_wrap_SEED  := 1
coinc_time_wrap_ARGS  := +scenario=wrap +delay=8000

TESTS += coinc_time_wrap_long
coinc_time_wrap_long_FILES := $(UCO)/coinc.f
coinc_time_wrap_long_TOP   := tb_pcp_coinc
coinc_time_wrap_long_SEED  := 2
coinc_time_wrap_long_ARGS  := +scenario=wrap +delay=64000 +window=2000

# gaps of every size across the span in which delay line start times are compared
TESTS += coinc_time_gaps
coinc_time_gaps_FILES := $(UCO)/coinc.f
coinc_time_gaps_TOP   := tb_pcp_coinc
coinc_time_gaps_SEED  := 3
coinc_time_gaps_ARGS  := +scenario=gaps +window=2000 +delay=64000 +min_coinc=300

TESTS += coinc_time_gaps_short
coinc_time_gaps_short_FILES := $(UCO)/coinc.f
coinc_time_gaps_short_TOP   := tb_pcp_coinc
coinc_time_gaps_short_SEED  := 4
coinc_time_gaps_short_ARGS  := +scenario=gaps +window=250 +delay=8000 +policy=2 +min_coinc=300

# the last old-epoch single after the flagged mark, its windows closed by the
# horizon in a gap while the rest of the old epoch is complete
TESTS += coinc_epoch_commit_close
coinc_epoch_commit_close_FILES := $(UCO)/coinc.f
coinc_epoch_commit_close_TOP   := tb_pcp_coinc
coinc_epoch_commit_close_SEED  := 1
coinc_epoch_commit_close_ARGS  := +scenario=commit_close +window=1000 +delay=25000 +policy=1 +new_window=2000 +new_delay=8000 +new_policy=2

TESTS += coinc_epoch_commit
coinc_epoch_commit_FILES := $(UCO)/coinc.f
coinc_epoch_commit_TOP   := tb_pcp_coinc
coinc_epoch_commit_SEED  := 1
coinc_epoch_commit_ARGS  := +scenario=commit +window=1000 +delay=25000 +policy=1 +new_window=2000 +new_delay=8000 +new_policy=2

TESTS += coinc_epoch_commit_longer
coinc_epoch_commit_longer_FILES := $(UCO)/coinc.f
coinc_epoch_commit_longer_TOP   := tb_pcp_coinc
coinc_epoch_commit_longer_SEED  := 2
coinc_epoch_commit_longer_ARGS  := +scenario=commit +window=1000 +delay=8000 +policy=1 +new_window=250 +new_delay=64000 +new_policy=0

TESTS += coinc_epoch_hold
coinc_epoch_hold_FILES := $(UCO)/coinc.f
coinc_epoch_hold_TOP   := tb_pcp_coinc
coinc_epoch_hold_SEED  := 1
coinc_epoch_hold_ARGS  := +scenario=hold +window=2000 +delay=64000 +min_coinc=100

TESTS += coinc_backpressure
coinc_backpressure_FILES := $(UCO)/coinc.f
coinc_backpressure_TOP   := tb_pcp_coinc
coinc_backpressure_SEED  := 4
coinc_backpressure_ARGS  := +scenario=random +ready=30

TESTS += coinc_horizon_lag
coinc_horizon_lag_FILES := $(UCO)/coinc.f
coinc_horizon_lag_TOP   := tb_pcp_coinc
coinc_horizon_lag_SEED  := 5
coinc_horizon_lag_ARGS  := +scenario=random +lag=5000 +offer=40

TESTS += coinc_reset
coinc_reset_FILES := $(UCO)/coinc.f
coinc_reset_TOP   := tb_pcp_coinc
coinc_reset_SEED  := 6
coinc_reset_ARGS  := +scenario=random +reset_after=3000 +ready=60

TESTS += coinc_random_init
coinc_random_init_FILES    := $(UCO)/coinc.f
coinc_random_init_TOP      := tb_pcp_coinc
coinc_random_init_SEED     := 7
coinc_random_init_ARGS     := +scenario=random
coinc_random_init_RANDINIT := pcp_coinc

# 96 Mcps is 1.5 singles a clock; with every pair of an 8 ns window passing,
# the two items a clock out bound the input. The output is measured from the
# first item out to the last single taken, and the input rate over the whole
# run, drain included.
TESTS += coinc_rate
coinc_rate_FILES := $(UCO)/coinc.f
coinc_rate_TOP   := tb_pcp_coinc
coinc_rate_SEED  := 1
coinc_rate_ARGS  := +scenario=rate +window=2000 +offer=100 +min_rate=1.25 +min_out=1.9

# With a 1 ns window the pairs stay far below two a clock, so the input side
# sets the rate; the drain after the last single counts in the clocks.
TESTS += coinc_rate_input
coinc_rate_input_FILES := $(UCO)/coinc.f
coinc_rate_input_TOP   := tb_pcp_coinc
coinc_rate_input_SEED  := 1
coinc_rate_input_ARGS  := +scenario=rate +window=250 +offer=100 +min_rate=1.55

# DISCARD; the far last single is held back until the output equals the
# model's for the stream without it, so only the horizon can close the last
# prompt and delayed windows
TESTS += coinc_horizon_close
coinc_horizon_close_FILES := $(UCO)/coinc.f
coinc_horizon_close_TOP   := tb_pcp_coinc
coinc_horizon_close_SEED  := 3
coinc_horizon_close_ARGS  := +scenario=policy +policy=0 +random_mask +coarse_energy +hold_last

# 64 openers hold every delay-line entry. The closer and the next single come in
# one clock, so place 5 is in lane 1 and place 6 in lane 0 of the clock after.
TESTS += coinc_credit_return
coinc_credit_return_FILES := $(UCO)/coinc.f
coinc_credit_return_TOP   := tb_pcp_coinc
coinc_credit_return_SEED  := 1
coinc_credit_return_ARGS  := +scenario=credit_return +window=250 +delay=64000 +policy=1 +offer=100 +min_coinc=3

# the closer in lane 1, so places 5 and 6 share a clock
TESTS += coinc_credit_return_second_lane
coinc_credit_return_second_lane_FILES := $(UCO)/coinc.f
coinc_credit_return_second_lane_TOP   := tb_pcp_coinc
coinc_credit_return_second_lane_SEED  := 1
coinc_credit_return_second_lane_ARGS  := +scenario=credit_return +credit_case=second_lane +window=250 +delay=64000 +policy=1 +offer=100 +min_coinc=3

# places 1 and 3 WINDOW_FULL, the closer in lane 0 behind a token
TESTS += coinc_credit_return_dropped
coinc_credit_return_dropped_FILES := $(UCO)/coinc.f
coinc_credit_return_dropped_TOP   := tb_pcp_coinc
coinc_credit_return_dropped_SEED  := 1
coinc_credit_return_dropped_ARGS  := +scenario=credit_return +credit_case=dropped +window=250 +delay=64000 +policy=1 +offer=100 +min_coinc=3

# the same with the closer in lane 1
TESTS += coinc_credit_return_dropped_second_lane
coinc_credit_return_dropped_second_lane_FILES := $(UCO)/coinc.f
coinc_credit_return_dropped_second_lane_TOP   := tb_pcp_coinc
coinc_credit_return_dropped_second_lane_SEED  := 1
coinc_credit_return_dropped_second_lane_ARGS  := +scenario=credit_return +credit_case=dropped_second_lane +window=250 +delay=64000 +policy=1 +offer=100 +min_coinc=3

# Nine openers 2 ns apart (W = 4 ns, D = 32 ns) and a single at 48 ns, with the
# input offered every clock. Every item must be taken within 200 clocks.
TESTS += coinc_dm01_nine_openers
coinc_dm01_nine_openers_FILES := $(UCO)/coinc.f
coinc_dm01_nine_openers_TOP   := tb_pcp_coinc
coinc_dm01_nine_openers_SEED  := 1
coinc_dm01_nine_openers_ARGS  := +scenario=nine_openers +window=1000 +delay=8000 +policy=1 +offer=100 +take_within=200 +max_cycles=20000 +min_coinc=18

# the same behind a token, which moves every single one lane on
TESTS += coinc_dm01_nine_openers_token
coinc_dm01_nine_openers_token_FILES := $(UCO)/coinc.f
coinc_dm01_nine_openers_token_TOP   := tb_pcp_coinc
coinc_dm01_nine_openers_token_SEED  := 1
coinc_dm01_nine_openers_token_ARGS  := +scenario=nine_openers +dm_token +window=1000 +delay=8000 +policy=1 +offer=100 +take_within=200 +max_cycles=20000 +min_coinc=18

# Eleven openers fill the 10 slots of a list and one more, so the single waits
# for the window that covers it while eight windows it has passed hold slots.
TESTS += coinc_dm01_eleven_openers
coinc_dm01_eleven_openers_FILES := $(UCO)/coinc.f
coinc_dm01_eleven_openers_TOP   := tb_pcp_coinc
coinc_dm01_eleven_openers_SEED  := 1
coinc_dm01_eleven_openers_ARGS  := +scenario=openers +openers=11 +window=1000 +delay=8000 +policy=1 +offer=100 +take_within=200 +max_cycles=20000 +min_coinc=22

# sixteen openers, so the single passes more windows than a list has slots
TESTS += coinc_dm01_sixteen_openers
coinc_dm01_sixteen_openers_FILES := $(UCO)/coinc.f
coinc_dm01_sixteen_openers_TOP   := tb_pcp_coinc
coinc_dm01_sixteen_openers_SEED  := 1
coinc_dm01_sixteen_openers_ARGS  := +scenario=openers +openers=16 +window=1000 +delay=8000 +policy=1 +offer=100 +take_within=200 +max_cycles=20000 +min_coinc=32

# eight runs from a full delay line, each trying places 1 to 7 or more after
# a closer, with two returns, a second closer and tokens among the places
TESTS += coinc_dm02_delay_places
coinc_dm02_delay_places_FILES := $(UCO)/coinc.f
coinc_dm02_delay_places_TOP   := tb_pcp_coinc
coinc_dm02_delay_places_SEED  := 1
coinc_dm02_delay_places_ARGS  := +scenario=delay_places +window=250 +delay=64000 +policy=1 +offer=100 +min_coinc=50

# the last single of a burst at the end, inside and at the start of three
# delayed windows, and the horizon past them in the clock after it is taken
TESTS += coinc_dm03_burst_close
coinc_dm03_burst_close_FILES := $(UCO)/coinc.f
coinc_dm03_burst_close_TOP   := tb_pcp_coinc
coinc_dm03_burst_close_SEED  := 1
coinc_dm03_burst_close_ARGS  := +scenario=burst_close +burst=6 +window=1000 +delay=8000 +policy=1 +offer=100 +min_coinc=20

TESTS += coinc_dm03_burst_close_second_lane
coinc_dm03_burst_close_second_lane_FILES := $(UCO)/coinc.f
coinc_dm03_burst_close_second_lane_TOP   := tb_pcp_coinc
coinc_dm03_burst_close_second_lane_SEED  := 1
coinc_dm03_burst_close_second_lane_ARGS  := +scenario=burst_close +burst=7 +window=1000 +delay=8000 +policy=1 +offer=100 +min_coinc=20

# Every single after the flagged mark passes an old window, so the full hold
# closes windows in a clock where the waiting single passes one. At the slowest
# rate the hold fills while the unit is idle instead, and with the output ready
# on half the clocks it drains into a full output queue.
TESTS += coinc_hold_pass
coinc_hold_pass_FILES := $(UCO)/coinc.f
coinc_hold_pass_TOP   := tb_pcp_coinc
coinc_hold_pass_SEED  := 1
coinc_hold_pass_ARGS  := +scenario=hold_pass +window=250 +delay=64000 +policy=1 +new_window=1000 +new_delay=8000 +old_windows=54 +offer=40 +min_coinc=100

TESTS += coinc_hold_pass_slow
coinc_hold_pass_slow_FILES := $(UCO)/coinc.f
coinc_hold_pass_slow_TOP   := tb_pcp_coinc
coinc_hold_pass_slow_SEED  := 1
coinc_hold_pass_slow_ARGS  := +scenario=hold_pass +window=250 +delay=64000 +policy=1 +new_window=1000 +new_delay=8000 +old_windows=54 +offer=25 +min_coinc=100

TESTS += coinc_hold_pass_idle
coinc_hold_pass_idle_FILES := $(UCO)/coinc.f
coinc_hold_pass_idle_TOP   := tb_pcp_coinc
coinc_hold_pass_idle_SEED  := 1
coinc_hold_pass_idle_ARGS  := +scenario=hold_pass +window=250 +delay=64000 +policy=1 +new_window=1000 +new_delay=8000 +old_windows=54 +offer=10 +ready=50 +min_coinc=100 +end_mark

# the output ready on a fifth of the clocks while the hold drains, and a time
# mark after it, so the HOLD_CLOSED loss word is checked against the count
TESTS += coinc_epoch_hold_backpressure
coinc_epoch_hold_backpressure_FILES := $(UCO)/coinc.f
coinc_epoch_hold_backpressure_TOP   := tb_pcp_coinc
coinc_epoch_hold_backpressure_SEED  := 1
coinc_epoch_hold_backpressure_ARGS  := +scenario=hold +window=2000 +delay=64000 +min_coinc=100 +ready=20 +end_mark

# the output ready on 5 % of the clocks, with three tokens after each pair
TESTS += coinc_token_stall
coinc_token_stall_FILES := $(UCO)/coinc.f
coinc_token_stall_TOP   := tb_pcp_coinc
coinc_token_stall_SEED  := 1
coinc_token_stall_ARGS  := +scenario=token_stall +ready=5 +min_coinc=30

# W from 8 ns to 1 ns at the flagged mark: an old-tag single on the mark, then
# new-tag singles 42 LSBs apart for 8 ns, every sector pair passing. The old
# window fills after 8 later singles; the loss word follows the next mark.
TESTS += coinc_narrow_w
coinc_narrow_w_FILES := $(UCO)/coinc.f
coinc_narrow_w_TOP   := tb_pcp_coinc
coinc_narrow_w_SEED  := 1
coinc_narrow_w_ARGS  := +scenario=narrow_w +window=2000 +new_window=250 +delay=25000 +policy=1 +end_mark +min_coinc=200 +max_cycles=100000

TESTS += coinc_narrow_w_ready_half
coinc_narrow_w_ready_half_FILES := $(UCO)/coinc.f
coinc_narrow_w_ready_half_TOP   := tb_pcp_coinc
coinc_narrow_w_ready_half_SEED  := 2
coinc_narrow_w_ready_half_ARGS  := +scenario=narrow_w +window=2000 +new_window=250 +delay=25000 +policy=1 +ready=50 +end_mark +min_coinc=200 +max_cycles=100000

TESTS += coinc_narrow_w_discard
coinc_narrow_w_discard_FILES := $(UCO)/coinc.f
coinc_narrow_w_discard_TOP   := tb_pcp_coinc
coinc_narrow_w_discard_SEED  := 3
coinc_narrow_w_discard_ARGS  := +scenario=narrow_w +window=2000 +new_window=250 +delay=25000 +policy=0 +end_mark +min_coinc=1 +max_cycles=100000

TESTS += coinc_narrow_w_best
coinc_narrow_w_best_FILES := $(UCO)/coinc.f
coinc_narrow_w_best_TOP   := tb_pcp_coinc
coinc_narrow_w_best_SEED  := 4
coinc_narrow_w_best_ARGS  := +scenario=narrow_w +window=2000 +new_window=250 +delay=25000 +policy=2 +coarse_energy +end_mark +min_coinc=3 +max_cycles=100000

# new singles 240 LSBs apart, nine of them in the old delayed window
TESTS += coinc_narrow_w_delayed
coinc_narrow_w_delayed_FILES := $(UCO)/coinc.f
coinc_narrow_w_delayed_TOP   := tb_pcp_coinc
coinc_narrow_w_delayed_SEED  := 5
coinc_narrow_w_delayed_ARGS  := +scenario=narrow_w +narrow_delayed +window=2000 +new_window=250 +delay=25000 +policy=1 +end_mark +min_coinc=16 +max_cycles=100000

# Four old-tag singles around the flagged mark among sparse new-tag singles and
# bursts, W from 8 ns to 1 ns. With the old D of 256 ns no new single reaches an
# old delayed window; with 40 ns a burst fills them, and two singles lie in more
# than OPEN_MAX delayed windows.
TESTS += coinc_narrow_random
coinc_narrow_random_FILES := $(UCO)/coinc.f
coinc_narrow_random_TOP   := tb_pcp_coinc
coinc_narrow_random_SEED  := 1
coinc_narrow_random_ARGS  := +scenario=narrow_random +window=2000 +new_window=250 +delay=64000 +new_delay=8000 +policy=1 +end_mark +min_coinc=100 +max_cycles=200000

TESTS += coinc_narrow_random_best
coinc_narrow_random_best_FILES := $(UCO)/coinc.f
coinc_narrow_random_best_TOP   := tb_pcp_coinc
coinc_narrow_random_best_SEED  := 2
coinc_narrow_random_best_ARGS  := +scenario=narrow_random +window=2000 +new_window=250 +delay=10000 +new_delay=8000 +policy=2 +coarse_energy +end_mark +min_coinc=20 +max_cycles=200000

TESTS += coinc_narrow_random_discard
coinc_narrow_random_discard_FILES := $(UCO)/coinc.f
coinc_narrow_random_discard_TOP   := tb_pcp_coinc
coinc_narrow_random_discard_SEED  := 3
coinc_narrow_random_discard_ARGS  := +scenario=narrow_random +window=2000 +new_window=250 +delay=10000 +new_delay=8000 +policy=0 +end_mark +min_coinc=10 +max_cycles=200000

# a live single in nine delayed windows, the earliest of them full or not
TESTS += coinc_narrow_rank_full
coinc_narrow_rank_full_FILES := $(UCO)/coinc.f
coinc_narrow_rank_full_TOP   := tb_pcp_coinc
coinc_narrow_rank_full_SEED  := 1
coinc_narrow_rank_full_ARGS  := +scenario=narrow_rank +rank_fill=8 +window=2000 +new_window=250 +delay=16000 +new_delay=8000 +policy=1 +end_mark +min_coinc=50 +max_cycles=100000

TESTS += coinc_narrow_rank_open
coinc_narrow_rank_open_FILES := $(UCO)/coinc.f
coinc_narrow_rank_open_TOP   := tb_pcp_coinc
coinc_narrow_rank_open_SEED  := 2
coinc_narrow_rank_open_ARGS  := +scenario=narrow_rank +rank_fill=7 +window=2000 +new_window=250 +delay=16000 +new_delay=8000 +policy=1 +end_mark +min_coinc=50 +max_cycles=100000
