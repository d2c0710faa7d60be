Known issues
============

Each entry is a feature not yet built, a target not met, a test that fails, or
a weakness that a test, a probe or a reading of the design has shown. Tests
that fail are listed in ``dv/known_failures.mk`` with the same reason, run in
every ``make test`` and do not stop it.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - Coincidence pipeline of the plan
     - The coincidence unit keeps its two-lane structure with every array
       split under 4,096 bits. The partner buffer, the enumeration stage, the
       candidate queue with per-record decisions and the ring of narrow
       per-single slots are not built, and the 128-entry token queue is read
       through a 64-to-1 select.
   * - Line and branch coverage, formal proofs, place and route
     - Not run yet.

Failing tests and unmet targets
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test or target
     - Reason
   * - Coincidence unit at 64 MHz
     - Alone it misses the clock by 0.37 ns on 25 endpoints (the best state
       reached was -0.012 ns), on the delayed match: the lane time, ten
       delay-line compares, the passed-window count and the delay-line tail
       pointer in one clock. Two reworks were made (a two-lane pipeline, then
       split arrays with registered picks and hand-over registers), so the
       miss is listed rather than worked further. The unit is also large,
       451,922 cells and 6.40 mm\ :sup:`2` alone. Whole-design figures are
       in ``syn/README.rst``.
   * - Timing at 64 MHz
     - ``make synth`` takes the whole default build (1,295,289 cells,
       28.18 mm²) but misses the clock by 5.456 ns on 1,253 of 178,617
       endpoints. The worst path is a step of the clock fit's slope divider
       (see Clock fit at 64 MHz). Because that path misses by far, synthesis
       stops working towards the clock on the whole design, and the
       coincidence unit (-1.05 ns, 1,206 endpoints), the R-wave detector
       (-1.15 ns), the R-wave filter (-0.94 ns) and the ECG front end
       (-0.58 ns) miss as well, although the R-wave units and the front end
       meet the clock alone (``make synth-units``, default build). Every
       other unit meets the clock in the whole design.
   * - Clock fit at 64 MHz
     - Alone (``make synth-units SYNTH_UNITS=pcp_ecg_clockfit
       BUILDS=default``) the clock fit misses the clock by 2.52 ns on 8
       endpoints, all in its slope divider, the shared ``pcp_divider`` of 94
       by 50 bits, whose step is one 52-bit add. Two changes were made to the
       divider: a carry select on the upper half of its subtraction, then
       non-restoring steps (no select after the add) with carry-select blocks
       of 12 bits. Synthesis rebuilds the add as one chain, so the miss moved
       between -2.09 and -2.52 ns, against -1.96 ns before the changes, which
       is the best figure. The second change brought the R-wave detector's
       divider from -0.13 ns to +1.05 ns. Every path of the clock fit's own
       logic meets the clock. A step over two clocks would not fit the slope
       stage's 128 clocks, and a divider with a redundant remainder has not
       been built.
   * - Coincidence input rate
     - At W = 8 ns with every pair passing, coinc_rate gives 1.345 singles
       per clock in and 1.66 pairs per clock out, below the two items a clock
       that the output allows. With uniform randoms, coinc_cr_rate_8ns gives
       1.994 items per clock out. What limits the first case has not been
       found. The throughput target at 96 Mcps with a 4 ns window is met
       (top_throughput).
   * - Open mutant survivor M059
     - The row of ``dv/mutants/mutants.tsv`` that changes the reset value of
       the R-wave detector's period register survives. Every band sample
       writes the register, and its value reaches the refractory test only
       after learning has ended, so no test can see the change. It has no
       equivalence proof. A one-step induction like that of M052 would need an
       invariant that ties the difference to the learning phase, and so to the
       correlator's template pipeline, whose completion ends that phase. It is
       marked ``known:`` and is not one of the two waivers, so the table does
       not yet meet the rule that every survivor is killed, proved equivalent
       or one of at most two waivers.
   * - top_ecg_leadoff_long
     - The lead must stay off for more than 2,048 ms of scanner time, which
       takes at least 7.8 million clocks at the largest TIME_STEP. With the
       18 beats that fill the RR history before the lead-off and four after
       it, the run is about 11 million clocks. The simulator runs pcp_top at
       about 2,000 clocks a processor second, so the run needs about 90
       processor minutes and reaches its 1,200 s wall-clock limit first. It
       has not been run to its end on the present design. A run stopped
       after 2.4 million clocks had passed the lead-off entry checks, and the
       same test with a lead-off of 1,500 ms (``+leadoff_ms=1500``, 3.0
       million clocks) passed, with the lead-off verdict and the whole
       list-mode equal to the model. ``TOP_ECG_TIMEOUT`` raises the limit of
       a single run.
   * - Cost of the top-level ECG tests
     - At about 2,000 clocks a processor second, a second of ECG time at a
       sample every 130 clocks costs about 2.2 processor minutes. Measured
       with ``make test-one`` and a raised ``TOP_ECG_TIMEOUT`` (the ``.cpu``
       files) on a loaded 8-core machine, top_ecg_frontend took 5.4
       processor minutes, top_ecg_clockfit 8.1, top_ecg_beats_1 to
       top_ecg_beats_4 12.5 to 14.0 each and top_ecg_refractory 16.0,
       about 82 in all. Shorter beats runs would cost more in all,
       because every run spends about 3.6 s of ECG time on its start and its
       eight learning beats. A machine loaded by a full ``make ci`` can take
       these runs past their 1,200 s wall-clock limits.
   * - rwave_ectopic_run
     - One of the 31 required beats is lost and two of the 31 R-waves are
       1.0 to 1.1 ms off. The test's ectopic beats are wide with a deep, late
       S wave, and the hum sums that the refinement works on (about 36 ms
       wide) pull the refined peak toward it. The lost beat is the first
       ectopic one, whose band value is 0.66 of A and which does not
       correlate with the template, so it meets neither the metric nor the
       tall-beat condition ``z * 4 >= 3 * A``. The ectopic beats of the
       detection runs' generator reach 0.87 of A and are taken.
   * - rwave_gain_step
     - After the amplitude falls tenfold, the energy reference halves only
       after 500 band samples without a beat, so one of the 36 required
       beats is lost. Two of the 36 R-waves are more than 1 ms off (worst
       1.25 ms), because the 0.12 mV R-waves after the fall are moved by the
       slope of the test's 0.5 mV baseline wander, which the refinement
       signal keeps. A span of 350 band samples found that beat, but let P
       waves through after long RR intervals on seeds 114 and 115 of the
       detection bench.
   * - merge_marker_flood
     - The merge keeps one pending stale and one pending recovery marker per
       sector, and a sector waits with its next stale declaration or rejoin
       while one of its markers is pending (``o_marker_busy``). This test
       drives the merge's stale and rejoin inputs without that wait and
       declares sectors stale at random, faster than STALE_TIMEOUT allows,
       so a sector that flaps faster than the token walk loses markers and
       ``a_marker_overrun`` fires. The ingress cannot produce this stimulus.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Area
     - Weakness
   * - Top-level tests under Verilator
     - Only top_smoke, top_random, top_throughput and top_registers run there
       (``make test-verilator``). Verilator's ``$urandom`` gives other streams
       than the simulator of ``make test``, so the random tests there are
       other random tests on the same seeds. top_stale_window and
       top_random_2 to top_random_4 were run under Verilator once by hand.
       top_stale_window, top_random_3 and top_random_4 passed, and
       top_random_2 fails there on the order of a missed close and a time
       mark (below). top_random_5 needs a 6-sector build and was not run.
       The other top-level tests have not been run under Verilator.
   * - Missed closes after a time mark
     - A missed or lead-off close that reaches the gate tagger after the
       tagger has taken a later time mark is inserted after that mark, as
       the specification states. Watermarks that take the frontier past the
       mark before local time reaches the miss decision give this order.
       Because the order depends on clock timing, the top-level testbench
       records the clock at which the tagger takes each mark and queues each
       close, and the model places a close after a mark taken first. When
       the mark is taken one to four clocks after the close is queued, the
       model reports an error instead of choosing. The late close is placed
       before the next coincidence, and coincidences that pass the tagger
       between the mark and the close are not modelled.
       top_missed_close_mark makes a close arrive about 2,600 clocks late.
   * - Time of ``make ci``
     - The aim is under 30 minutes on an 8-core machine. ``.ci/run`` on a
       clean clone took 35 min 46 s of wall time and 253 processor minutes
       on an otherwise idle 8-core machine, so even a perfect packing needs
       about 32 minutes. The Verilator runs start only once the tests ahead
       of them in the job list have started, near the end. The
       largest parts are the top-level ECG runs (about 88 processor minutes,
       20 of them top_ecg_leadoff_long, which stops at its wall-clock limit),
       the two Verilator builds (about 30), the walks of top_wrap and
       top_wrap_window (20) and the mutant run (18).
   * - Time of ``make test-verilator``
     - The testbench is built without C++ optimization. The 4-sector and
       16-sector builds took 14.4 and 16.9 processor minutes, and the runs
       0.2 (top_smoke), 4.8 (top_random), 0.6 (top_registers) and 3.7
       (top_throughput). On an 8-core machine with about 38 runnable jobs the
       builds took 15.5 and 17.4 minutes and top_random 13 minutes, so the
       target runs well past 15 minutes on a loaded machine. top_stale_window
       takes 10.5 processor minutes and is kept out of it.
   * - Timing-dependent losses
     - HOLD_CLOSED, late R-waves and dropped beat records are not predicted by
       the model. The tests check that their counters equal their loss words.
   * - Stale, recovery and loss words
     - Their positions depend on clock timing, so the top-level scoreboard
       checks them by rule rather than word by word. A STALE word must follow
       the clock at which the testbench saw the timeout and precede the
       RECOVER of its sector, which must follow the rejoin. Frontiers never
       move backward and a rejoin time is never before an earlier frontier,
       but neither value is predicted. A loss report must follow a time mark,
       once per cause and sector before the next mark, with a nonzero count
       that never takes the running total past the drops that the model made
       before the word was written. Words between a mark and its loss reports
       are not checked, because the specification leaves that interleaving to
       clock timing.
   * - Unwritten crystal table entries
     - Table contents are not defined until written, and reset does not
       touch them. In simulation a single of a crystal whose entry was never
       written, with CAL_ENABLE set, carries unknown gain and offset, which
       reach the enable of the table RAM and the control of the sorter and
       stop the merge. The tests write every entry of the crystals they send
       with calibration on, and the model reports an entry that was never
       written.
   * - R-wave settle rule
     - A trigger that arrives within 16 clocks of RR_SETTLE after the last
       R-wave taken is classified by the model from the RWAVE words of the
       design, because the arrival clock at the classifier is not specified
       to the clock. The run prints how many such cases it had. For the same
       reason the model takes a trigger first sampled high at edge k to reach
       the classifier at edge k + 2, so an R-wave class commit that completes
       at edge k + 1 or earlier applies at that R-wave. The tests keep their
       requests at or before edge k.
   * - top_reconfig_load
     - Local time runs 16 times faster than nominal so that a mark comes
       every 4,000 clocks. The links carry 1.5 singles per clock, the 96 Mcps
       rate at 64 MHz, but the singles are 16 times sparser in scanner time,
       so there are far fewer coincidences per single than in a real scan.
       A time-mark commit stays pending for one or two marks, so the CI run
       applies only 11 commits of each class. The long runs
       top_reconfig_load_2 to top_reconfig_load_4 apply the rest of the 100
       of each class and every gate count, and are not part of ``make ci``.
       BEAT_SOURCE = 1 gives no R-waves in this testbench, which has no ADC
       model, so the open beat closes as missed and later commits apply at
       marks. Switches to and from the ECG detector are run by
       top_ecg_reconfig and top_ecg_reconfig_lead instead, on the 4-sector
       build with a pair every 300 clocks rather than at full load.
   * - top_ecg_reconfig, top_ecg_reconfig_lead
     - Each run is a single seed of 26 beats with 5 source switches.
       R-wave class requests are made 180 to 210 ms of ECG time after each
       true R peak, after the ECG R-wave has reached the classifier and well
       before the next one. The model times an ECG R-wave by the latest
       arrival that DETECT_LATENCY allows, so a request between the real and
       the modelled arrival would apply at different R-waves in the design
       and the model. The requests are therefore not at random times against
       the beats, and TRIGGER_LATENCY and DETECT_LATENCY stay fixed. The ECG
       counters are not compared in this test, because the RWAVE words mix
       both sources and the detector counts its R-waves whichever source is
       active.
   * - top_stress_8ns
     - Its no-loss check assumes that no window ever holds 8 singles. At that
       density another random stream can produce a WINDOW_FULL drop, which
       the design and the model agree on, so the test is fragile to a change
       of its random stream.
       A process added to ``tb_top`` ahead of the existing ones changes their
       random streams and made it fail once, so later test processes are
       declared after all earlier ones.
   * - ECG missing-sample deadlines
     - The deadline of an index comes from the latest fit line, which reaches
       the front end 3 to 20 clocks after the clock fit reports it, and up to
       600 clocks after its sample left the front end. An arrival within that
       many clocks of a deadline can be judged against the older line, and a
       sample left out before the first line has arrived is not detected. The
       unit tests keep arrivals clear of the deadlines.
   * - Clock-fit limits
     - The saturating paths (a negative Dxy, Dxy of 2^77 or more, a period of
       2^48 or more, ``|A|`` of 2^70 or more) are not reached by any test.
       This includes the rule that forms the numerator of a saturated
       negative ``|A|`` as 2 (2^70 - 1) + N - 1, which was written from the
       specification and has not been run in simulation.
   * - Time marks
     - A time mark and the loss reports after it take at least three clocks,
       and marks are never skipped. A jump of local time by more than half the
       48-bit range after every sector went stale takes about 1.8 million
       clocks to catch up.
   * - Mutant equivalence proofs
     - The proofs of M026, M047, M052 and M055 are of the netlists that yosys
       builds with read_slang. In M047 and M055 a mutated loop reads past the
       end of a vector, and the front end follows the language there: a branch
       whose condition is unknown is not taken, so the netlist equals that of
       the RTL. A synthesis tool that resolved that unknown otherwise would
       build a different circuit from the mutated text. The simulator follows
       the same rule, in four states and with the window stage in two states
       (``--two-state=1``), where coinc_random_init still passes on M055. The
       clock fit's slot RAM is a black box in the proof of M052, read alike
       by both copies.
   * - top_wrap and top_wrap_window
     - Marks are never skipped and the first is 250,000,000 LSBs after reset,
       so a single near the wrap leaves the merge only after the frontier has
       passed all 1,125,899 marks below 2^48. At three clocks a mark that is
       3.38 million clocks. The walk carries no singles, the links offer an
       idle beat on 1 % of the clocks and the host reads the ring every 4,096
       clocks. Run side by side with the earlier form (idle beats on 30 % of
       the clocks, a read every 16), that took the processor time on one
       simulator thread from 675 s to 663 s (top_wrap) and from 629 s to
       576 s (top_wrap_window), measured by ``make test-one``, so nearly all
       of it is the simulated design. One clock a mark when no loss report
       follows, which the specification allows, would cut the walk to 1.13
       million clocks.
   * - Review tests of the coincidence unit
     - No faulty variant of the unit was run against coinc_cr01_slot_reuse,
       coinc_cr02_queue_deadlock, coinc_cr03_final_state and
       coinc_cr05_shared_credits, so that they catch their faults is argued
       from the stimulus only. In coinc_cr01_slot_reuse the unit took at most
       48 singles after a pair under test before the pair left, so the
       64-single overwrite was offered (100 to 400 singles follow each pair)
       but not reached.
   * - R-wave detector start
     - No beat is reported before the filters settle and the learning span
       ends, 640 samples and 150 band samples after the enable (0.62 s at
       2 kSPS). A starts at 3,000 so that a span without an R-wave does not
       learn A from noise (rwave_ncc_basic, whose first beat comes 0.83 s
       after the enable, took a noise peak for a beat without it). An ECG
       whose band-passed R-waves stay below 1,500 (0.15 mV) is therefore
       not detected until A has decayed, and one whose P waves reach 1,500
       can lose its first beat to its P wave. After a lead-off the detector
       keeps what it learned and needs no time beyond LEADOFF_RECOVER.
   * - R-wave detector, beat before a lead-off
     - A beat whose R peak lies less than 228 samples before the first rail
       sample of a lead-off is lost, because its band samples are judged
       after the rail has reached the filters. The lead-off at 120.8 s of the
       detection bench's default events fell 33 to 117 ms after a beat on
       seeds 107, 108, 110 and 112, which lost that beat, and ecg_detect_4
       loses its beat 141 this way. The fall in amplitude of ecg_detect_2
       costs its beat 305 (see rwave_gain_step).
   * - R-wave detector, amplitude steps
     - A step of the whole input (ECG, wander and noise together, as the
       generator's ``--step`` makes) is a discontinuity that the band-pass
       turns into a transient, and the transient is usually taken for a
       beat. When it lies less than the refractory period before an R-wave,
       that beat is lost too. While the constants were tuned, the tenfold
       rise of the detection bench gave one false R-wave on eight of the
       nine seeds 107 to 115, and seed 111 also lost the next beat. After
       a rise, a T-wave can also meet the old A until A has risen with the
       next R-wave (one false R-wave in ecg_detect_3).
   * - R-wave detector, P waves
     - A P wave whose band-passed shape correlates above the threshold, whose
       energy is above 1/64 of the recent beats and whose band value is
       above A / 8 is taken for a beat, and the R-wave after it then falls in
       the refractory period. P waves reach about a twentieth of A, so this
       needs a noise burst on the P wave or A and R halved by a pause of more
       than 350 band samples (0.7 s) without a beat. With the energy gate at
       1/128 it was seen twice on seed 104 of the detection bench, so the
       gate was kept at 1/64. A pacing spike without a capture was taken for
       a beat once, on seed 113. One P wave is taken and its beat lost in
       ecg_detect_4.
   * - R-wave detector tuning
     - The detector's constants were tuned on the detection bench
       (tb_ecg_detect) with seeds 104 and 106 to 115, and on waveforms of
       the same generator written as unit-test vectors by
       ``dv/rwave/wave_to_vectors.py``: seed 103 with ``--tall-t 0.8 --step
       60:10`` and seed 102 with ``--step 60:0.1``, 150 beats each. Seeds 1
       to 4 were not used.
   * - R-wave detector, refinement bias
     - The refined peak is the peak of the hum sums, which are about 36 ms
       wide, so a QRS with unequal Q and S waves is placed off its true peak
       by an amount that depends on its shape (worst 0.48 ms on the normal
       beats of rwave_ncc_basic, 1.0 to 1.1 ms on the wide ectopic beats of
       rwave_ectopic_run).
   * - Detection scoring
     - The detection runs (ecg_detect_1 to ecg_detect_4) score by the rules
       of the specification, with a matching window of 75 ms. That window,
       the unscored stretch around a lead-off and the scoring of the first
       beat after the enable were chosen with the testbench, not taken from
       the requirements.
   * - ECG beats at the top level
     - The top-level ECG tests give the transaction-level model the R-waves
       that the design wrote, each reaching the classifier at the latest
       edge that DETECT_LATENCY allows, so the arrival time of an R-wave is
       checked only through LATE_RWAVE. t_L is not seen at the pins, so the
       model takes a lead-off at the ADC's own time of the sample plus half a
       clock, and a lead-off verdict keyed within a clock of another item
       could be placed on either side of it. The eight beats that teach the
       template are not required to be reported, since the specification
       does not say whether they are, but every beat reported is timed
       against its true peak. The detection runs do count them. No mutant
       of the ECG path has been run against the top-level ECG tests, so it
       has not been shown which design faults their new model comparison
       catches.
   * - ECG front end and clock fit
     - ecg_frontend checks the SPI timing rules, arrivals, indices, values,
       missing, overrun and lead-off flags, counters and every fitted value,
       but not the clock edge at which each frame starts. The top-level tests
       see the per-sample flags only through the counters and ECG_STATUS.
