# Directed tests of the coincidence unit (rtl/coinc/), one per case of the
# review of its pipeline. One testbench, tb_pcp_coinc_review, with the stream
# chosen by +scenario; the reference is dv/unit/coinc/pcp_coinc_model_pkg.
UCR := dv/unit/coinc_review

# DISCARD, W = 4 ns, output ready half the clocks and stalled for 1000 clocks
# once the last single of each pair under test is taken, so the pair waits in
# the unit while 100 to 400 partnerless singles are offered behind it. A lone
# pair must see 64 singles enter during its wait unless the unit held its input.
TESTS += coinc_cr01_slot_reuse
coinc_cr01_slot_reuse_FILES := $(UCR)/coinc_review.f
coinc_cr01_slot_reuse_TOP   := tb_pcp_coinc_review
coinc_cr01_slot_reuse_SEED  := 1
coinc_cr01_slot_reuse_ARGS  := +scenario=slot_reuse +window=1000 +delay=64000 +policy=0 +ready=50 +pair_stall=1000 +min_wait=64 +count=60 +token=10

# Bursts of up to 9 singles in 4 ns, each anchoring 28 prompts and 64
# delayeds, with the output backpressured, then the same across a commit that
# moves D from 8000 to 11000 LSBs. Under BEST a record waits for the state of
# both singles, so the records of a burst overfill a queue of 8 ahead of the
# single that makes its head decidable.
TESTS += coinc_cr02_queue_deadlock
coinc_cr02_queue_deadlock_FILES := $(UCR)/coinc_review.f
coinc_cr02_queue_deadlock_TOP   := tb_pcp_coinc_review
coinc_cr02_queue_deadlock_SEED  := 1
coinc_cr02_queue_deadlock_ARGS  := +scenario=queue_deadlock +window=2000 +delay=8000 +new_delay=11000 +policy=2 +ready=50 +stall_every=3000 +stall_len=1000 +count=120 +token=10 +min_coinc=200 -GQUEUE_DEPTH=8

# the same bursts under ALL against a queue of 8, output ready a fifth of the clocks
TESTS += coinc_cr02_queue_deadlock_all
coinc_cr02_queue_deadlock_all_FILES := $(UCR)/coinc_review.f
coinc_cr02_queue_deadlock_all_TOP   := tb_pcp_coinc_review
coinc_cr02_queue_deadlock_all_SEED  := 2
coinc_cr02_queue_deadlock_all_ARGS  := +scenario=queue_deadlock +window=2000 +delay=8000 +new_delay=11000 +policy=1 +ready=20 +stall_every=3000 +stall_len=1000 +count=120 +token=10 +min_coinc=10000 -GQUEUE_DEPTH=8

# DISCARD; c' and a far single x in one beat, offered up to 40 clocks after c,
# at three D, the last two with the output backpressured
TESTS += coinc_cr03_final_state
coinc_cr03_final_state_FILES := $(UCR)/coinc_review.f
coinc_cr03_final_state_TOP   := tb_pcp_coinc_review
coinc_cr03_final_state_SEED  := 1
coinc_cr03_final_state_ARGS  := +scenario=final_state +window=2000 +delay=8000 +policy=0 +count=400 +gap_max=40

TESTS += coinc_cr03_final_state_backpressure
coinc_cr03_final_state_backpressure_FILES := $(UCR)/coinc_review.f
coinc_cr03_final_state_backpressure_TOP   := tb_pcp_coinc_review
coinc_cr03_final_state_backpressure_SEED  := 2
coinc_cr03_final_state_backpressure_ARGS  := +scenario=final_state +window=2000 +delay=25000 +policy=0 +count=400 +gap_max=40 +ready=50

TESTS += coinc_cr03_final_state_long
coinc_cr03_final_state_long_FILES := $(UCR)/coinc_review.f
coinc_cr03_final_state_long_TOP   := tb_pcp_coinc_review
coinc_cr03_final_state_long_SEED  := 3
coinc_cr03_final_state_long_ARGS  := +scenario=final_state +window=2000 +delay=64000 +policy=0 +count=400 +gap_max=40 +ready=30

# 96 Mcps is 1.5 singles a clock, offered 2, 1, 2, 1 a clock. An input that
# keeps up takes every single in the clock after it is offered; the threshold
# lets the last one come 10 clocks late over the 6000-clock run.
TESTS += coinc_cr04_delay_rate
coinc_cr04_delay_rate_FILES := $(UCR)/coinc_review.f
coinc_cr04_delay_rate_TOP   := tb_pcp_coinc_review
coinc_cr04_delay_rate_SEED  := 1
coinc_cr04_delay_rate_ARGS  := +scenario=delay_rate +window=1000 +delay=64000 +policy=1 +count=8999 +flow=3 +flow_den=2 +min_rate=1.4975 +min_coinc=1000

# D = 256 ns, W = 8 ns, an opener every 4 ns, then 50 old and 20 new openers
# across a commit that moves D to 224 ns
TESTS += coinc_cr05_shared_credits
coinc_cr05_shared_credits_FILES := $(UCR)/coinc_review.f
coinc_cr05_shared_credits_TOP   := tb_pcp_coinc_review
coinc_cr05_shared_credits_SEED  := 1
coinc_cr05_shared_credits_ARGS  := +scenario=shared_credits +window=2000 +delay=64000 +new_delay=56000 +policy=1 +ready=70

# W = 8 ns, every pair passing, uniform randoms at 96 Mcps offered two a
# clock. The output carries two items a clock; the threshold leaves 5% of the
# busy clocks for stretches where the pairs run dry.
TESTS += coinc_cr_rate_8ns
coinc_cr_rate_8ns_FILES := $(UCR)/coinc_review.f
coinc_cr_rate_8ns_TOP   := tb_pcp_coinc_review
coinc_cr_rate_8ns_SEED  := 1
coinc_cr_rate_8ns_ARGS  := +scenario=rate +window=2000 +delay=25000 +policy=1 +count=8000 +flow=2 +min_rate=1.9 +min_coinc=5000

# A commit that shortens D from 11000 to 8000 LSBs puts each single of one
# burst in 8 old-epoch and 8 new-epoch delayed windows, twice the load of one
# epoch. Output backpressured; that burst's delayeds are checked by
# conservation, the rest word for word.
TESTS += coinc_cr02_two_epoch_windows
coinc_cr02_two_epoch_windows_FILES := $(UCR)/coinc_review.f
coinc_cr02_two_epoch_windows_TOP   := tb_pcp_coinc_review
coinc_cr02_two_epoch_windows_SEED  := 1
coinc_cr02_two_epoch_windows_ARGS  := +scenario=two_epoch +window=2000 +delay=11000 +new_delay=8000 +policy=1 +ready=50 +min_coinc=500

# the same flow with D = 32 ns, where each window is loaded about two clocks
# after its opener is admitted
TESTS += coinc_cr04_delay_rate_32ns
coinc_cr04_delay_rate_32ns_FILES := $(UCR)/coinc_review.f
coinc_cr04_delay_rate_32ns_TOP   := tb_pcp_coinc_review
coinc_cr04_delay_rate_32ns_SEED  := 1
coinc_cr04_delay_rate_32ns_ARGS  := +scenario=delay_rate +window=1000 +delay=8000 +policy=1 +count=8999 +flow=3 +flow_den=2 +min_rate=1.4975 +min_coinc=1000
