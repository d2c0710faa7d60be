Test plan
=========

Every unit has its own testbench under ``dv/unit/`` and the whole design is
tested through its pins by ``dv/top/tb_top.sv`` and ``dv/top_ecg/``, each run
compared with the transaction-level model (``dv/model/``) or, on the ECG path,
with the Python references. The tests are registered in the ``tests.mk`` file
of their folder. ``make test`` runs those registered in ``TESTS`` and is part
of ``make ci``. Those registered in ``LONG_RUN`` run in ``make long``, which
must pass before every release.

Runs of make ci and make long
-----------------------------

``make ci`` must take under 30 minutes on 8 cores and under 90 minutes on 2,
which is about 150 processor minutes in all, with no single job over 25
minutes. It prints the processor time of each step at its end, from the
``.cpu`` file that each run leaves. It keeps at least one test of every unit
and of every top-level feature, top_throughput, one reconfiguration under load
(top_reconfig_load), one top-level ECG run (top_ecg_beats_1), the check of
every DATA frame start against the frame start rule over 320 samples with
data-ready every 174 clocks at SPI_DIV 3 (top_ecg_frame_start), and one detection
seed (ecg_detect_1). The tests below run in ``make long`` instead. Each run is
ended by its testbench's cycle watchdog, and its wall-clock limit of half an
hour or more only guards against a hung simulator. The processor minutes are
those of one ``make long`` run with two jobs, on an 8-core machine that other
jobs kept at a load of about 30, on the design before the ECG front end's
deadline compares were registered a clock ahead and before the last change of
the delayed match. On the present RTL ``make long NPROC=4`` passed as a
whole, 30 of 30 tests, in 73.0 processor minutes and 18 minutes of wall
time beside other runs.

.. list-table::
   :header-rows: 1
   :widths: 28 12 60

   * - Tests
     - Processor minutes
     - Reason
   * - top_wrap, top_wrap_window
     - 16.0, 15.1
     - They walk through all 1,125,899 time marks before the 48-bit wrap.
   * - top_commit_tm_full
     - 2.9
     - top_reconfig_load commits both classes on 16 sectors in ``make ci``.
   * - top_reconfig_load_2 to top_reconfig_load_4
     - 6.6 to 7.5
     - At least 32 commits of each class and every gate count in each seed.
       top_reconfig_load asks for 8 of each class in ``make ci``.
   * - top_ecg_frontend, top_ecg_clockfit, top_ecg_beats_2 to
       top_ecg_beats_4, top_ecg_refractory
     - 1.7 to 4.2
     - A second of ECG time costs about half a processor minute.
       top_ecg_beats_1 runs the whole ECG path in ``make ci``.
   * - top_ecg_leadoff_long
     - 12.4
     - The lead-off alone must last 7.8 million clocks.
   * - top_ecg_reconfig, top_ecg_reconfig_lead
     - 7.0, 13.1
     - Beat-source switches under commits of both classes over 26 beats.
   * - top_random, top_random_2 to top_random_5
     - 1.7 to 2.2
     - ``make ci`` runs top_random on seed 1 under Verilator, and the four
       builds of the sweep run the same traffic under the simulator.
       top_random took 1.5 processor minutes in ``make test``.
   * - top_default_build
     - 2.6
     - top_sweep_16s_2048c_g32 runs the same traffic, longer, on the same
       16-sector, 2,048-crystal build.
   * - top_commit_tm_2
     - 1.6
     - top_commit_tm runs on seed 1.
   * - top_adaptive_band
     - 3.7
     - top_reconfig_load checks verdicts of the adaptive band against the
       model at the top level, and beat_adaptive_band and
       beat_adaptive_band_2 test the band in the classifier.
   * - ecg_detect_2 to ecg_detect_8
     - 1.2 to 1.7
     - ecg_detect_1 scores the detector in ``make ci``.

Netlist checks
--------------

Two checks run on the synthesized netlist of the small build (4 sectors, 512
crystals) before a release, outside ``make ci``. ``make pnr`` runs both
after its layouts and fails when either fails. The netlist is simulated in
four states with the PDK's standard-cell models, their timing checks left out,
and with the SRAM macro models of ``rtl/macros/``, so every register starts
unknown. The targets take the netlist from ``build/synth/small/`` and
synthesize it again first when a file of ``rtl/``, the synthesis script or
``syn/pcp_top.sdc`` is newer (3 minutes for the small build in the last
``make synth``). A missed clock does not stop them.
``dv/netlist/prepare.sh`` renames the netlist's modules so that the RTL can
be read in the same simulation.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Target
     - Test
   * - ``make netlist-smoke``
     - top_smoke of ``dv/top/tb_top.sv``, unchanged, with the netlist as
       pcp_top. It passes as top_smoke does, with the list-mode equal to the
       model word for word, and fails on any assertion of the macro models.
   * - ``make netlist-reset``
     - ``dv/netlist/tb_reset_known.sv``, which starts the netlist from unknown
       values and checks its control outputs in reset and after it.
   * - ``make netlist-test-NAME``
     - Any test NAME of tb_top on the netlist, with its own arguments. A test
       of another build stops at the parameter check.

The top-level testbench reads nets inside pcp_top: the clocks at which the
gate tagger takes a time mark and queues a close, which the model needs, the
merge's pending markers and the nets of the cover points. The netlist has
renamed or removed them, so ``dv/netlist/pcp_top_probed.sv`` runs the RTL
beside the netlist on the same inputs and takes those reads from it. The
RTL's outputs are left open, and every output that the testbench checks is the
netlist's. A new read of a net inside pcp_top in tb_top needs its line in
``pcp_top_probed.sv``, or the netlist runs stop at elaboration.

tb_reset_known holds reset low for 4 clocks from time zero, with every input at
a known idle level, and runs 600 clocks after it. In reset, before the first
rising edge and at every falling edge, TREADY, AWVALID, WVALID, BREADY,
PREADY, PSLVERR and ``o_irq`` must be low and the SPI outputs idle, as the
reset section of the specification says. After reset each of them must be 0
or 1 at every falling edge, and the AW channel, WSTRB and WLAST must be known
while their valid is high. The test sets IRQ_ENABLE to 0x7F, so that an
unknown status bit reaches ``o_irq``, reads ID, IRQ_STATUS and DMA_STATUS,
which must be known, and writes with PSTRB 0001, which must be refused.

Each check has a target that runs it on a copy of the netlist with a
deliberate fault (``dv/netlist/fault.py``). The target passes only when the
test fails on the fault by the check named below.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Target
     - Fault
     - Caught by
   * - ``make netlist-smoke-fault``
     - Bit 5 of the first entry of the DMA writer's word queue
       (``u_pack.u_in_fifo.mem_q[0][5]``) is inverted.
     - "list-mode words equal the model": 4 of the 10 words differ.
   * - ``make netlist-reset-fault``
     - IRQ_STATUS bit 0 (WATERMARK) no longer resets. The reset input of the
       gate in front of its register is tied to its inactive level.
     - "o_irq x": ``o_irq`` is unknown from 13 clocks after reset, once
       IRQ_ENABLE is written, and IRQ_STATUS reads unknown (588 failed
       checks).

The results below are of the present RTL and synthesis settings, on the
netlist of ``make synth``. netlist-smoke and netlist-reset ran in ``make pnr``
and the others by their targets, up to six at a time beside layout runs.
The processor times, those of the simulation alone, are higher than on an
idle machine.

.. list-table::
   :header-rows: 1
   :widths: 30 55 15

   * - Target
     - Result
     - Processor time
   * - ``make netlist-smoke``
     - Passed: 10 list-mode words equal to the model, 422 checks
     - 36 s
   * - ``make netlist-reset``
     - Passed: 4,845 checks over the clocks of reset and 600 after it
     - 9 s
   * - ``make netlist-test-top_random``
     - Passed: 5,571 list-mode words equal to the model, 1,340 checks
     - 308 s
   * - ``make netlist-test-top_reset_mid``
     - Passed: 1,329 list-mode words equal to the model, 516 checks
     - 126 s
   * - ``make netlist-test-top_reset_one_clock``
     - Passed: 289 list-mode words equal to the model, 489 checks
     - 127 s
   * - ``make netlist-test-top_registers``
     - Passed: 703 checks
     - 55 s
   * - ``make netlist-smoke-fault``
     - Caught
     - 19 s
   * - ``make netlist-reset-fault``
     - Caught
     - 7 s

The first runs found the clock fit's slot macros with an unknown memory
enable at the first clock edge of reset, which the macro model's
``a_ctrl_known`` assertion reported in both tests. In the RTL a case statement
on the unknown update state takes its default, so no RTL run had shown it.
``pcp_ecg_fit_window`` now holds the enable low during reset.

The default build's netlist, the top-level tests not listed above and any run
with cell delays have not been simulated.

Delay-line credits
------------------

The credit rule of the delay line (``doc/interface.rst``, Delayed pairs) lets
an entry given back by live single x be taken again only by an opener at
least RETURN_PLACES = 6 places after x. It is checked on both models by
hand-worked streams in top_model_selftest, and on the coincidence unit by four
directed tests of ``tb_pcp_coinc`` (``+scenario=credit_return``). In each
test, 64 openers 990 LSBs apart hold every entry with W = 1 ns and D = 256 ns,
and a live single (the closer) then passes the first window. The single five
places after the closer must be refused on the held entry and the single six
places after it must take the entry, as the unit model marks them, and the
closer and those two singles must arrive in the lanes and clocks given below.
Two probes fall in the delayed windows around the sixth place, so the delayed
pairs show which single opened. The output and the DELAY_FULL count are
compared with the unit model item for item.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Singles around the close
   * - coinc_credit_return
     - The closer and the next single in one clock (lanes 0 and 1). Place 5
       comes in lane 1 two clocks later and place 6 in lane 0 of the clock
       after.
   * - coinc_credit_return_second_lane
     - The closer in lane 1, after a live single of the first window in lane
       0, so places 5 and 6 share the third clock after it.
   * - coinc_credit_return_dropped
     - Seven live singles in the first window make places 1 and 3 WINDOW_FULL,
       so the six places hold two dropped singles. A token ahead of the
       stream puts the closer in lane 0.
   * - coinc_credit_return_dropped_second_lane
     - The same without the token, with the closer in lane 1.
   * - top_model_selftest
     - Both models on three streams. In the first, place 5 is refused and
       place 6 opens, with a time mark among the places that takes no place.
       In the second, place 1 is dropped and places 2 to 5 are refused. In the
       third, a dropped single first past the stop closes nothing and the next
       single closes the window. The counts of prompts, delayeds,
       WINDOW_FULL and DELAY_FULL and the refused and opening singles are
       worked out by hand in the testbench.

The unit testbench prints ``cover c_credit_six_places hits N``, the number of
openers that took an entry given back six places before them, as the unit
model counts them. ``make coverage`` does not read this line.

Delayed match
-------------

Three groups of directed tests of ``tb_pcp_coinc`` drive the delayed match
where its window slots, its credits and the horizon meet. Each compares the
output, the counts and the loss words with the unit model item for item.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and checks
   * - coinc_dm01_nine_openers, coinc_dm01_nine_openers_token
     - One tag with W = 4 ns and D = 32 ns, nine openers at 0, 2, ..., 16 ns
       and a single at 48 ns, which closes six delayed windows and lies in
       the other three, two of them at an end. The input is offered every
       clock. Every item must be taken within 200 clocks and the cycle
       watchdog ends the run at 20,000. The second test puts a token ahead
       of the stream, which moves every single one lane on.
   * - coinc_dm01_eleven_openers, coinc_dm01_sixteen_openers
     - The same with 11 or 16 openers (``+scenario=openers +openers=N``),
       more than the 10 window slots of a list, and the single 32 ns after
       the last opener. The single lies in the last three delayed windows
       and has passed the others, so it must close windows that hold slots
       before the window that covers it can be loaded. The checks and
       limits are those of coinc_dm01_nine_openers, with at least 22 and 32
       coincidences.
   * - coinc_dm02_delay_places
     - Eight runs, each starting with all 64 entries taken. A closer passes
       one window and the singles after it come 100 LSBs apart, so places 1
       to 7, 8 or 9 are tried. One closer passes two windows, one run has a
       second closer at place 3, and two runs have a token after place 2 or
       5. The testbench prints the model's outcome at each place of each run
       and fails unless places 1 to 5 are refused on a held entry in some
       run and open in none, place 6 opens in every run, and place 7 opens
       in one run and finds the line full in another.
   * - coinc_dm03_burst_close, coinc_dm03_burst_close_second_lane
     - Three openers whose delayed windows the last single of a burst of 6
       (or 7) falls in, at the end of the first window, inside the second and
       at the start of the third. The far last single is held back and the
       horizon passes the three windows in the clock after the burst's last
       single is taken, while it is still in the unit. The output must then
       equal the model's for the stream without the far single, the three
       delayed pairs of that single included. The burst's length puts that
       single in lane 0 or lane 1.

Epoch hold
----------

coinc_epoch_hold fills the hold with new-epoch prompts while sparse old-epoch
windows are open. Because the windows that the hold closes depend on clock
timing, the test checks conservation: every item out is one of the model's,
only old-epoch delayed pairs are missing, HOLD_CLOSED is counted and the
flagged mark is released once.

coinc_hold_pass and coinc_hold_pass_slow (``+scenario=hold_pass``) drive the
clock in which the full hold closes old windows while the single waiting at
the delayed match passes one of them. 54 old-epoch openers 1,000 LSBs apart
(W = 1 ns, D = 256 ns) are followed by new-epoch singles 1,000 LSBs apart
(W = 4 ns, D = 32 ns), each inside one old window and past the one before it.
The new singles pair among themselves and fill the hold while about 20 old
windows are still open. Every old window holds one live single, so it yields
one delayed pair unless the hold closes it first. Besides the conservation
checks above, the testbench checks that the old delayed pairs out are those of
the first E windows, and that HOLD_CLOSED lies between N - E and N - E + 1 for
the N old windows. The upper value is reached when the single that passes
window E - 1 has not reached the delayed match when the hold closes. The two
tests offer a single on 40 % and 25 % of the clocks in each lane, and both
reach the clock on the present design. coinc_hold_pass_idle offers a single
on 10 % of the clocks, so the hold fills while the unit is idle, where only the
horizon could pass a window, and with the output ready on half the clocks the
hold drains into a full output queue. It and coinc_epoch_hold_backpressure,
the hold of coinc_epoch_hold with the output ready on a fifth of the clocks,
end past the next time mark and check that the HOLD_CLOSED loss word after it
carries the count.

The count of that clock is not visible at the ports, because a count that took
in the passed window would be the one of a single arriving a clock later. The
delayed match therefore asserts that the hold counts exactly the windows whose
credits it returns to the pool, and this assertion is what kills mutant M078.

Full windows
------------

The full-window rules of the specification (``doc/interface.rst``, Prompt
pairs and Delayed pairs) act only where windows of different widths meet
around a time-mark commit. They are checked on both models by hand-worked
streams in top_model_selftest, on the coincidence unit by the tests of
``tb_pcp_coinc`` with ``+scenario=narrow_w``, and at the top level by
top_narrow_w. In each, the commit changes W from 8 ns to 1 ns with every
sector pair passing. An old-tag single is placed on the flagged mark and
new-tag singles follow 42 LSBs (0.17 ns) apart across its window, 47 of them.
At the top level the old single lies one LSB before the mark, because the tag
follows the raw time there. The old window fills after the eighth new single,
and the ninth counts it as WINDOW_FULL. The unit tests end past the next time
mark, so the loss words after it are compared too, and the output and the loss
counts are compared with the unit model item for item. A unit that takes
nothing from its input for 20,000 clocks fails the test, and the cycle
watchdog (``+max_cycles``) ends any other run that does not finish.

Under ALL the new-epoch prompts fill the hold of 64 items while the old
delayed windows are open, and when that happens depends on clock timing. No
single lies in those windows, so closing them loses no pair. The testbenches
check that HOLD_CLOSED equals its loss words and is at most the number of old
delayed windows, take those loss words out and compare the rest.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - top_model_selftest
     - Both models on the same streams: a window that takes its eighth later
       single, the ninth inside it unpaired and counted once; a cluster that
       fills a window, so that the next single escapes the drop with seven
       partners and the one after it is dropped inside the full window; a
       delayed window with nine live singles, the ninth counted as
       DELAY_FULL; and a live single in eight delayed windows and one full
       one, which pairs with all eight.
   * - coinc_narrow_w
     - Policy ALL, the output ready on every clock.
   * - coinc_narrow_w_ready_half
     - Policy ALL, the output ready on half the clocks.
   * - coinc_narrow_w_discard
     - Policy DISCARD.
   * - coinc_narrow_w_best
     - Policy BEST, with energies in steps of 1,000 so that equal sums occur.
   * - coinc_narrow_w_delayed
     - Policy ALL, with D = 100 ns and the new singles 240 LSBs apart in the
       old single's delayed window instead, nine of them. The ninth leaves the
       window out as DELAY_FULL. The new singles form one prompt pair each, so
       the hold does not fill.
   * - coinc_narrow_random
     - Policy ALL. Four old-tag singles within 3.2 ns of the flagged mark
       among new-tag singles up to 0.9 ns apart, with bursts of 8 to 12 inside
       1 ns, the first right after the mark, and an echo of each burst D
       later. Old windows fill, new singles escape the drop or meet it, and
       some new delayed windows take 8 live singles. The old D is 256 ns, so
       no new single reaches an old delayed window.
   * - coinc_narrow_random_best, coinc_narrow_random_discard
     - The same stream under BEST and DISCARD with an old D of 40 ns. A burst
       fills the old delayed windows. Eight new openers are placed past the
       old prompt windows, and two singles lie in their delayed windows and
       in the old ones, 11 windows in ``make test-one
       T=coinc_narrow_random_best`` and 12 in ``make test-one
       T=coinc_narrow_random_discard``. Few new pairs pass these policies, so
       the hold does not fill.
   * - coinc_narrow_rank_full, coinc_narrow_rank_open
     - The last case of top_model_selftest on the unit, with W = 8 ns and
       D = 64 ns before the mark. A live single lies in the delayed windows of
       eight new openers and in the old single's, which starts earliest. In
       coinc_narrow_rank_full that window holds 8 live singles and is left
       out as full, so the single pairs with the eight others. In
       coinc_narrow_rank_open it holds 7, so it is among the eight earliest
       and the window of the last opener is left out instead.
   * - top_narrow_w
     - The case of coinc_narrow_w through the sector models, with the
       list-mode equal to the model word for word and HOLD_CLOSED 0 or 1.
   * - top_narrow_w_best
     - The same under BEST, with distinct energies.
   * - top_narrow_w_delayed
     - The case of coinc_narrow_w_delayed through the sector models.

The random tests also check from the model that the stream meets its purpose:
a full prompt window, a full delayed window and a live single in more than
OPEN_MAX delayed windows where the old D is short, and no opener refused by a
full delay line, whose credits the hold could return at a time of its own.

Stream order
------------

Stale and recovery markers must leave the merge in the order in which they
were placed, beat records must move only ahead of coincidences keyed at or
after their start and of time marks bound after it, and a coincidence must
keep the beat whose interval holds its key (``doc/interface.rst``, Merge and
Stream placement of beat records). The positions of STALE and RECOVER words
depend on clock timing, so the model takes the place of each from the
list-mode, as the number of coincidences, time marks and time-mark epoch
words written before it, and moves no beat record by it. These
checks run on the list-mode and the counters, with the list-mode equal to the
model word for word.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - top_stale_order
     - The default build with TIME_STEP 0xF4240000, STALE_TIMEOUT 64 and
       TS_RANGE 2^22, about 0.8 singles a clock, and on every link a reserved
       beat kind, a crystal out of range, a single past the range or a late
       single every 125 clocks on average. Every link falls silent for 124 to
       264 clocks after 100 to 600 clocks of traffic, sector 15 after 30 to
       150, so the markers queue behind the 37 to 64 loss words that follow
       each mark. The frontiers of the STALE words must never move backward,
       and every coincidence after a STALE word must be keyed after its
       frontier, as the model gives the key. The run must write 100 STALE
       and 100 RECOVER words or more. It ends after the second mark of
       traffic, the first behind which the markers queue, to keep it near
       20 processor seconds.
   * - top_records_ahead
     - TIME_STEP 0xFFFFFFFF and the trigger source. With sector 0 stale, the
       first R-wave starts beat 1 at X_1 and a GATE_DELAY commit of 100
       applied by the next R-wave starts beat 2 at X_1 too. A pair keyed
       before X_1 is merged behind the recovery marker of sector 0, whose
       rejoin time lies past X_1 because of a watermark on sector 1, and it
       must get gate 63 and beat 0. In a second part a pair inside beat 3 is
       merged behind a recovery marker whose rejoin time lies past the starts
       of beats 4 and 5 and must keep beat 3 and its gate. The test checks in
       the list-mode that the RECOVER word comes first, then the pair and the
       records of part 1, and in part 2 the records of beat 3 before the pair
       and those of beats 4 and 5 after it. It checks the tags against the
       model and reads NOBEAT_PROMPTS and the gate counters against the model.
   * - top_records_ahead_three
     - The same with three R-waves starting their beats at X_1.
   * - top_records_rejoins
     - Sector 1 holds the frontier with one watermark while twelve R-waves
       start beats, the first two 4,200 coarse units apart and the rest 600,
       and sector 0 rejoins after the seventh and after the twelfth, each with
       a rejoin time after every start so far. A pair keyed 334 coarse units
       after X_1 leaves the merge last. It must get beat 1 and gate
       ``floor(334 * 16 / 4096)``, and count as an accepted prompt of that
       gate with NOBEAT_PROMPTS unchanged. No record that starts after the
       pair's key may come before it, and the five records that find the
       queue full must be counted as RWAVE_DROPPED.
   * - top_records_rejoins_full
     - The same case on the default build.
   * - top_records_dropped
     - Sector 1 holds the frontier twice while more than seven records wait.
       In the first hold beats 8 to 10 are dropped, so pairs keyed after X_8
       must get beat 7 and gates counted from X_7 (one of them overtime), and
       beat 7's counts must move into the rejected totals by the verdict of
       beat 10. In the second hold a missed close is the seventh record
       queued and beats 19 and 20 are dropped, so their pairs must get gate
       63 and beat 0. The list-mode must equal the model, and the test reads
       every gate counter, the overtime, no-beat, beat, verdict and
       RWAVE_DROPPED counters against it.
   * - top_records_rejoin_late
     - One rejoin while a live sector's watermark leads the frontier, so its
       rejoin time is after every queued start. The R-waves that reach
       the tagger after it must carry no late flag and leave LATE_RWAVE at 0,
       and a coincidence keyed in an early beat keeps that beat.
   * - top_flagged_bound
     - Two time-mark commits with calibration offsets of -2048 on the
       crystals of the new-epoch prompts. At T1 a beat that starts before
       ``T1 - 2048`` must come before the flagged mark. At T2 a prompt keyed
       ``T2 - 2008`` and a beat that starts at ``T2 - 827`` must both follow
       the flagged mark and its epoch words, the prompt first, in the beat
       before.
   * - top_mark_commit_recover
     - An R-wave class commit with no beat open applies at a mark while the
       frontier is held below it, and sector 0 rejoins at a rejoin time after
       the mark. The RECOVER word leaves first, and the R-wave class EPOCH
       and EPOCH_COUNTS words must still follow the mark.
   * - top_recover_late_flag
     - A beat starts before the rejoin time of a RECOVER word that has
       already left the merge, and no coincidence keyed at or after the start
       and no mark after it has passed. The RWAVE word must carry no late
       flag, LATE_RWAVE must stay at 0, and the word must follow a prompt
       keyed before the start.
   * - top_records_crowded
     - Watermarks and singles 700,000 LSBs ahead of local time, a time-mark
       commit at edge 200 (M = 250,000,000) and ten R-waves whose R-wave
       class commits lower GATE_DELAY from 446 to 7, so beats 2 to 10 start
       between ``M + 2,493`` and ``M + 21,252``. Old-epoch delayed pairs keyed
       in beat 2 and after the last start precede the flagged mark, the
       second held back by sector 2's watermark. The new-epoch prompt keyed
       ``M + 1,000`` must get beat 1 and gate ``floor(480 * 16 / 4096)`` and
       count as an accepted prompt of that gate, with NOBEAT_PROMPTS at 0.
       The records of beats 2 to 9 must follow the mark and its epoch words,
       the tenth must be dropped (RWAVE_DROPPED 1) with its commit left
       pending, and the old-epoch pairs must get beats 2 and 9.
   * - top_records_crowded_full, top_records_crowded_gates
     - The same case on the default build, and with GATE_COUNT 2 and 32
       after a reset.
   * - top_records_held_totals
     - Old-epoch pairs in held beats 2 to 5 whose verdicts alternate
       accepted and rejected, and new-epoch prompts in beats 2, 5 and 6. The
       words around the mark, every gate counter and BEATS, ACCEPTED and
       REJECTED must follow the Gates rule.
   * - top_records_same_time
     - Beat 2 starts at M with an R-wave class commit, and old-epoch pairs
       keyed at M and ``M + 4,000`` come before the mark with beat 2. The
       order must be mark, its epoch marker, RWAVE, VERDICT and the R-wave
       class epoch marker.
   * - top_records_late_commit
     - Sectors 2 and 3 accept singles raw after M before the commit, so
       LATE_COMMIT reads 1100 and old-epoch prompts are keyed past
       ``M + D + W + 2047``. Beats 2 to 4 start in that span and wait for the
       mark, and new-epoch prompts in beats 1 to 4 keep their beats.

top_records_crowded, top_records_crowded_full, top_records_crowded_gates,
top_records_held_totals, top_records_same_time and top_records_late_commit
each failed on the design in which old-epoch coincidences placed records that
start after ``M - 2048`` ahead of the flagged mark; in top_records_crowded the
new-epoch prompt was written with gate 63 and beat 0.

top_records_rejoins, top_records_rejoin_late, top_flagged_bound,
top_mark_commit_recover, top_recover_late_flag and the two changed tests each
failed on the design in which markers moved beat records, where the pair of
top_records_rejoins was written with gate 63 and beat 0 and the assertion
``a_region_kept`` fired.

DMA writer and short resets
---------------------------

These top-level tests drive the DMA writer where loss markers meet write
errors and 256-byte boundaries, the ring registers while the writer is
disabled, and a reset of one clock. The memory model logs every burst with its
words and response, and it can fail a burst that opens inside a loss marker or
holds one. Every test compares the list-mode with the model outside the lost
stretches, and the marker checks require each DMA loss marker to be the three
words of causes 8, 9 and 10, to start no later than 24 bytes before a 256-byte
boundary, and to add up with the other markers to DROP_PROMPTS, DROP_DELAYEDS
and DROP_OTHER. A NULL word must either complete a beat after a real word or
lie in the last 16 bytes before a boundary that a marker starts at.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and checks
   * - top_dma_marker_lost
     - TIME_STEP 0x7A120000, a ring of 8,192 bytes that the host keeps
       reading, 0.3 singles a clock, half of them in pairs, and every write
       response 3 clocks after WLAST. After 2,000 clocks the next burst gets
       SLVERR, and RESTART is written 300 clocks after ERROR reads 1. The
       first burst after it must open with the loss marker and fails as well.
       A second RESTART 300 clocks later and 1,000 clocks of traffic follow.
       The one marker that reaches memory must carry both lost stretches.
   * - top_dma_marker_split
     - A ring of 1,024 bytes, responses 2 to 8 clocks after WLAST, and a host
       that stops reading for 200 to 700 clocks at a time, so coincidences
       are dropped and markers are written. A burst that opens with the
       cause 9 or 10 word fails, as does one in three of the bursts that hold
       a cause 8 word, and RESTART follows once the responses are back. The
       pauses go on until 3 markers have reached a 256-byte boundary and 6
       errors have hit marker words, or for 60 pauses. At least 4 such errors
       and one boundary are required, and no burst may open inside a marker.
   * - top_ring_pointer_writes
     - RING_SIZE 8,192, RD_PTR 4,096 and RING_SIZE 1,024 written after reset
       with the writer disabled. The registers must read back as written and
       IDLE must stay set. RD_PTR then goes back to 0 and the writer runs
       4,000 clocks of traffic into the 1,024-byte ring without a drop.
   * - top_reset_one_clock, top_reset_one_clock_full
     - The reset of top_reset_mid held low for exactly one clock, after 5,000
       clocks of traffic, on the small and the default build. Outputs must be
       at reset level in that clock, an APB read and a beat on every link
       must complete at edge 1, and the list-mode after the reset must equal
       the model.

The same cases are driven at the units, where the failing clock is easier to
see: dma_marker_lost, dma_marker_split, dma_fill_undefined and dma_reset_short
in the DMA writer's testbench, merge_marker_order and merge_reset_short in the
merge's, beat_records_ahead in the gate tagger's (records that start after a
flagged mark's bound, held while old-epoch coincidences keyed after their
starts pass, with new-epoch coincidences keyed before their starts behind the
mark), beat_records_rejoins, beat_marker_tokens,
beat_flagged_bound and beat_mark_commit_recover in the same testbench (the
cases of top_records_rejoins, top_recover_late_flag, top_flagged_bound and
top_mark_commit_recover, with stale markers and loss reports too),
beat_records_crowded, beat_hold_counts, beat_hold_late and beat_hold_rearm in
the same testbench (ten starts after ``T - 2048`` with drops, totals of held
beats, late records at a hold, and a hold armed again by a second commit), and
ecg_line_race, ecg_line_stop and ecg_reset_short in the ECG front end's, which
check the start of every DATA frame against the frame start rule while fit
lines arrive, a stop while an index waits, and a reset of one clock. Each of
them but ecg_reset_short failed on the design before the change that it
covers. The ECG front end's assertions could not fire after a reset of one
clock before their change either, so ecg_reset_short passed there too.

Coverage
--------

``make coverage`` builds the top-level testbench (4 sectors, 512 crystals)
and the unit testbenches of ``COVER_TESTS`` with Verilator's line, branch and
user coverage, runs the top-level tests of ``make test-verilator`` and the
unit tests of ``COVER_TESTS`` on them, and merges the results with
``verilator_coverage``. It prints the share of lines and branches hit in each
folder of ``rtl/`` and overall, against a target of 90 % of each, and writes
the uncovered lines and branches to ``build/coverage/misses.txt`` and the
annotated sources to ``build/coverage/annotated/``. A line counts as hit when
a block or branch arm that contains it ran, and a branch arm is counted once
over all instances of its module.

The unit tests in ``COVER_TESTS`` are those of the ECG front end and clock
fit, the R-wave detector (rwave_refractory and rwave_leadoff), the beat
classifier (beat_missed, beat_adaptive_band and beat_leadoff), the DMA
writer, the configuration block, the ingress, the merge
(merge_unused_leaves_4 and merge_rejoin_race, which share the 4-sector build
of the merge testbench) and the coincidence unit (coinc_credit_return_dropped,
coinc_hold_pass, coinc_hold_pass_slow, coinc_hold_pass_idle,
coinc_epoch_commit, coinc_token_stall, coinc_dm01_nine_openers,
coinc_dm01_eleven_openers, coinc_dm01_sixteen_openers,
coinc_dm02_delay_places and coinc_dm03_burst_close, on one build of
tb_pcp_coinc). The top-level testbench does not drive the ECG pins, so the ECG
and R-wave figures come from the unit testbenches alone. The top-level runs
miss the branches of the coincidence unit's epoch hold, of its loss reports after a hold, of the
delayed match's stall behind a full enumeration buffer and of the state reads
that fall past the 80 delay-line slots, which the coincidence tests reach.
coinc_token_stall puts three tokens after each of 40
pairs and has the output ready on 5 % of the clocks. Tokens take entries of
the enumeration's buffer but no slots of the ring, so the buffer fills first
and the delayed match waits.

Verilator does not count the arm of an if whose only statement is a return
inside a function. The three such arms of the coincidence unit
(``pcp_coinc_delay_compare.sv`` lines 43 and 44, ``pcp_coinc_prompt.sv`` line
111) are listed as missed, although the counts of the function and of its
else arm show that they run, for example 1,176,000 calls of the window test of
the prompt match against 910,163 through its else arm.

The exclusions are in ``dv/coverage/exclusions.txt``:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Code
     - Reason
   * - ``rtl/macros/``
     - Simulation models of the SRAM macros. Synthesis places the macros
       themselves.
   * - Lines from ```ifndef SYNTHESIS`` to its ```endif``
     - Assertions and the registers that only they read. Synthesis leaves
       them out.

A run that fails or leaves no coverage data fails ``make coverage``, unless
it is in ``VERILATOR_KNOWN_FAIL``.

Cover points
------------

The cover points are ``cover property`` statements in
``dv/top/tb_top_cover.sv``, which reads the design through hierarchical
names and drives nothing. Each point also counts its hits and prints them at
the end of the run (``cover point NAME hits N``), because the simulator of
``make test`` writes no cover report. The ECG testbench (``dv/top_ecg/``)
instantiates the same module. ``make coverage`` adds these lines from the
logs in ``build/tests`` to the hits in the Verilator data, so in ``make ci``
the points gather the hits of every top-level test of both testbenches. A
point that no run hits fails ``make coverage``, unless it is listed in
``COVER_KNOWN_MISS`` in ``dv/known_failures.mk`` and in
``doc/known_issues.rst``, or a run of ``make long`` requires it.

A run of ``make long`` requires a point with ``+cover_required=NAME,NAME``
in its arguments and fails unless it hits every point named there. ``make
long`` prints the hits of those points at its end, and ``make coverage``,
which does not read the logs of ``make long``, reports them as hit there
rather than failing on them. The last column below gives the target whose
runs hit each point.

.. list-table::
   :header-rows: 1
   :widths: 26 52 22

   * - Points
     - Hit when
     - Hit in
   * - ``c_word_prompt`` to ``c_word_loss``
     - A list-mode word of each kind (prompt, delayed, time mark, R-wave,
       verdict, epoch, epoch counts, stale, recover, loss) leaves the
       formatter.
     - ``make coverage``
   * - ``c_discard_prompt`` to ``c_best_delayed``
     - A prompt and a delayed pair leave the coincidence unit under each
       policy (DISCARD, ALL, BEST) of their epoch.
     - ``make coverage``
   * - ``c_multiplicity_1`` to ``c_multiplicity_8``
     - A single leaves the prompt match with 0 to 7 earlier singles in its
       window.
     - ``make coverage``
   * - ``c_window_full``, ``c_delay_full``, ``c_hold_closed``
     - A loss word of that cause is written.
     - ``make coverage``
   * - ``c_commit_time_mark``, ``c_commit_rwave``
     - An epoch word of that commit class is written at its boundary.
     - ``make coverage``
   * - ``c_commit_both_mark_rwave``
     - A commit of both classes completes at the edge at which local time is
       a mark time and the R-trigger is sampled high.
     - ``make coverage``
   * - ``c_table_bank_swap``
     - The old epoch retires while the two settings banks select different
       crystal table banks.
     - ``make coverage``
   * - ``c_stale_open_window``, ``c_recover_after_stale``
     - A stale item reaches the coincidence unit while singles are waiting
       for their window to close, and a recover item follows it.
     - ``make coverage``
   * - ``c_wrap_open_prompt``, ``c_wrap_open_delayed``
     - A single past the 48-bit wrap reaches the coincidence unit while a
       prompt window, or a delay line, holds singles from before the wrap.
     - ``make long``
       (top_wrap_window)
   * - ``c_verdict_accepted`` to ``c_verdict_lead_off``
     - A verdict word of each kind is written.
     - ``make coverage``
       (c_verdict_lead_off by
       top_ecg_beats_1)
   * - ``c_gate_count_1``, ``c_gate_count_32``
     - A beat event leaves the classifier with a gate count of 1 or 32.
     - ``make coverage``
   * - ``c_ring_wrap``, ``c_ring_overflow``, ``c_axi_error``,
       ``c_watermark_irq``
     - The ring write pointer wraps, the DMA writer writes a loss marker
       into the ring after a drop, the DMA writer reports an AXI error, and
       the interrupt is raised with the watermark reached.
     - ``make coverage``

Local time starts at zero after reset and no time mark is skipped, so the
wrap points need the walk through every mark below 2^48, which only top_wrap
and top_wrap_window of ``make long`` make. top_wrap_window holds the
horizon at 2^48 - 300 for 200 clocks before it releases the singles past the
wrap, so the prompt list holds the windows opened at 2^48 - 700 and
2^48 - 300, and a delay line the window of the opener at 2^48 - 25,400, when
the single at 200 arrives. Released in one burst, the singles before the wrap
are still in the unit's input queue at that clock, and neither point is hit.

A lead-off verdict needs the ECG detector as the beat source, because a
lead-off is ignored while BEAT_SOURCE = 0. top_ecg_beats_1 ends with the lead
at a rail for LEADOFF_TIME + 2,000 samples, starting about 500 samples after
the last true R peak, while the last beat is still open. The run then waits
until local time is four marks past t_L + GATE_DELAY, the key of the verdict,
before it flushes the stream, and the verdict is checked by the beat record
rules and by the model. top_ecg_beats_2 to top_ecg_beats_4 of ``make long``
run without the lead-off and end with the last beat open.

Results
-------

The figures below come from the coverage step of ``make ci`` on a clean clone
(top_smoke, top_registers and top_random under Verilator and the unit runs of
``COVER_TESTS``, 48 runs), merged by ``dv/coverage/report.py``. The cover
points add the logs of 32 top-level tests of ``make test``. The coincidence
unit's figures come from the top-level runs only. The runs of
``make coverage`` for the three top-level tests and the six coincidence tests
then in ``COVER_TESTS``, merged by ``dv/coverage/report.py``, give the unit
1,477 of 1,477 lines (100 %) and 341 of 344 branches (99.1 %), against 96.7 %
and 87.2 % from the top-level runs alone. In the last ``make ci`` on a clean
clone, after the opener reads were given 0 for a fourth bank, the unit had
1,479 of 1,479 lines and 343 of 348 branches (98.6 %).

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Folder of ``rtl/``
     - Lines hit
     - Branches hit
   * - beat
     - 936 of 992 (94.4 %)
     - 186 of 206 (90.3 %)
   * - coinc
     - 1,244 of 1,289 (96.5 %)
     - 276 of 306 (90.2 %)
   * - common
     - 103 of 103 (100 %)
     - 40 of 40 (100 %)
   * - config
     - 328 of 328 (100 %)
     - 64 of 64 (100 %)
   * - ecg
     - 843 of 856 (98.5 %)
     - 255 of 264 (96.6 %)
   * - ingress
     - 332 of 332 (100 %)
     - 111 of 112 (99.1 %)
   * - merge
     - 343 of 353 (97.2 %)
     - 99 of 102 (97.1 %)
   * - output
     - 536 of 551 (97.3 %)
     - 143 of 146 (97.9 %)
   * - rwave
     - 979 of 990 (98.9 %)
     - 255 of 268 (95.1 %)
   * - top
     - 7 of 7 (100 %)
     - 2 of 2 (100 %)
   * - All
     - 5,651 of 5,801 (97.4 %)
     - 1,431 of 1,510 (94.8 %)

Of the 45 cover points, 42 were hit in that run. The other three have been
hit since. ``make test-one T=top_ecg_beats_1`` hit c_verdict_lead_off once
(453 checks passed, 1,508 list-mode words equal to the model, 2.1 processor
minutes), and ``make test-one T=top_wrap_window`` hit c_wrap_open_prompt and
c_wrap_open_delayed once each (1,248 checks passed, 1,125,961 list-mode words
equal to the model, 11.7 processor minutes).
