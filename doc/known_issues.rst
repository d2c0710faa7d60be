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
   * - None
     - Every feature of the specification is built and tested at the top
       level.

Failing tests and unmet targets
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test or target
     - Reason
   * - Cost of the top-level ECG tests
     - The simulator runs pcp_top with the ECG model at 8,000 to 9,000
       clocks a processor second (15,000 through the quiet lead-off of
       top_ecg_leadoff_long), so a second of ECG time at a sample every 130
       clocks costs about half a processor minute. In ``make long`` (the
       ``.cpu`` files) top_ecg_leadoff_long took 13.2 processor minutes on
       the present design, and in the run before it top_ecg_beats_2 to
       top_ecg_beats_4 took 3.9 to 4.2 each, top_ecg_refractory 3.8 and
       top_ecg_reconfig and top_ecg_reconfig_lead 7.0 and 13.1, on a machine
       at a load of about 30. The spread between runs has not been
       traced. Shorter beats runs would cost more in all,
       because every run spends about 3.6 s of ECG time on its start and its
       eight learning beats. Only top_ecg_beats_1 runs in ``make ci``, and
       the others run in ``make long``.
   * - merge_marker_flood
     - The merge keeps one pending marker per sector, and a sector waits
       with its next stale declaration or rejoin while its marker is pending
       (``o_marker_busy``). This test
       drives the merge's stale and rejoin inputs without that wait and
       declares sectors stale at random, faster than STALE_TIMEOUT allows,
       so a sector that flaps faster than the token walk loses markers and
       ``a_marker_overrun`` fires. The ingress cannot produce this stimulus,
       because it waits on ``o_marker_busy`` (``ingress_marker_busy``), so the
       failure is the merge's own check of that rule and not a loss in the
       integrated design.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Area
     - Weakness
   * - Storage of the coincidence unit
     - The arrays of the unit add up to 40,846 bits against the 20,000 or so
       of its first plan, because the partner buffer, the candidate queue, the
       epoch hold and the output queue keep complete arrivals, records and
       items, the delay-line slots are 80 of 50 bits, and the delayed match
       keeps registered line heads (426 bits), whole window times (2,540
       bits), the start order of its windows (400 bits) and ranked energy
       sums (208 bits). doc/microarchitecture.rst gives every array.
   * - Timing margin of both builds
     - ``make synth`` meets the clock by +1.4713 ns in the default build and
       +1.6168 ns in the small build, with synthesis counting its wires 2.5
       times as heavy as its layout estimate does, to build against loads
       like those of the timing check (syn/README.rst). With the default wire
       figures the small build missed by 0.8591 ns. In trial runs of ``make
       synth`` on the same RTL with another setting in ``tools/synth.tcl`` (a
       derate between registers of 5 to 12 %, higher effort) the worst slack
       of the small build lay between -3.19 ns and +0.56 ns. Synthesis
       recovers area wherever a path has slack, and the worst path still
       moves from run to run. How far the present margins move with later
       changes of the text has not been measured.
   * - Port budgets of the unit layouts
     - Each unit is laid out against the same port budgets. For setup every
       input and output has 30 % of the period, so a sender may take 70 % of
       the period to its output and the receiver another 70 % from its
       input. For hold each input is taken to keep its value until 0.40 ns
       after the clock, while an output need keep it only 0.10 ns. The unit
       layouts therefore do not show that the paths between units meet the
       clock after layout. Those paths are timed in ``make synth``, for
       setup and before layout, and no make target times their hold. The
       cells of pcp_top itself (1,642 cells in the small build of ``make
       synth``, which gate the outputs in reset and buffer nets between
       units) are in no layout. A one-off probe outside the make targets
       timed the ports of the present unit layouts and joined them over the
       nets of pcp_top, without skew between the units' clock trees, the
       wires between units or the paths from the ports of pcp_top. It could
       time about a third of the connections at both ends and found none of
       them with negative setup or hold slack, the least hold margin being
       on the local time from the timebase. The rest are untimed at one end,
       mostly counter and status bits that reach only the APB read data.
   * - Horizon of the coincidence unit testbench
     - Before it drives a stream, ``tb_pcp_coinc`` sets the horizon to the
       end of the stream less 1,000,000 LSBs. On a stream longer than that
       the horizon lies after the first single and then steps back when the
       stream starts, which breaks the horizon's promise. No test is known
       to depend on it, and it has not been changed.
   * - State read of the decision
     - The decision registers the two records it takes and reads the narrow
       state of their singles from the slot registers in the next clock, so
       the read holds every write of the clock of the decision. It has no
       separate bypass path, because that would need the write ports of the
       delay-line slots. An assertion checks that the state read for a
       record that needs it is final.
   * - Records placed before the tagger has a commit's time
     - Records that start after ``T - 2048`` wait in the gate tagger's
       queue from two clocks after a time-mark commit finds T (at most 22
       clocks after the request) until the flagged mark at T passes. A record
       that the order stage placed before then can still start after
       ``T - 2048``. That takes a coincidence keyed after ``T - 2048`` at the
       tagger by then, whose opener was accepted at a link before the
       request, so sector times running at least ``COMMIT_GUARD - 4096`` LSBs
       ahead of local time. LATE_COMMIT does not flag every such case,
       because the opener can be raw before T. A new-epoch coincidence behind
       the mark can then be keyed before the newest placed start. The tagger
       keeps 9 placed regions, so such a coincidence gets its beat as the
       Gates rule gives only while at most eight regions start between
       ``T - 2048`` and its key. With more it gets the no-beat code and the
       assertion ``a_region_kept`` of ``pcp_gate_tagger`` fires. Eight such
       starts take R-wave class commits that lower GATE_DELAY on consecutive
       beats as well. No test runs sector times that far ahead.
   * - Progress proof of the merge
     - ``make formal-progress`` (part of ``make formal``) proves the progress
       bound of 16 clocks at 4 sectors on stamps cut to 8 bits, and its
       ``order`` task proves the nine invariants and the order lemmas for
       every reachable state by one induction step. The proof holds under
       the environment's rules and the ingress's quiet rule, which no formal
       check covers. The upper 40 bits of the stamps, the 48-bit wrap and
       every time mark after the first are left out, and are covered by the
       order and epoch checks and by simulation. The four tasks took 712 s
       of processor time, about 2 minutes past their aim of 10.
   * - Stale rule of the progress proof
     - The proof assumes that a sector goes stale only after its horizon has
       held still for 8 clocks. The ingress now waits for that before a
       stale declaration, and its assertion ``a_stale_quiet`` checks it in
       every simulation, but the ingress rule is not part of a formal check.
       With a horizon still only on the clock of the declaration, as before,
       a bounded check from reset finds ``a_stale`` false at step 8, and no
       bound in clocks holds (doc/formal.rst).
   * - Order checks in the merge simulations
     - ``pcp_merge_order_sva`` checks the order invariants and lemmas in the
       merge unit tests, and stops at the first clock at which a test breaks
       the formal environment's rules, so 8 of the 19 merge tests are checked
       for fewer than 60 clocks. A stale leaf that accepts singles beyond
       ``lead_r``, on a copy, was not caught by the merge tests, because the
       check stops before every sector is stale. The ``order`` task of
       ``make formal`` fails on it (``a_stale_lead``).
   * - Netlist checks
     - ``make netlist-smoke`` and ``make netlist-reset`` run on the small
       build's netlist only, without cell delays. Both passed on the present
       RTL, and both fault targets caught their faults. Of the longer netlist
       runs (``make netlist-test-NAME``), top_random, top_reset_mid,
       top_reset_one_clock and top_registers pass on the present netlist, and
       the other tests have not been run on it. The default build's netlist
       has not been simulated. The top-level testbench's reads inside pcp_top (the gate
       tagger's mark and close clocks, the merge's pending markers, the cover
       nets) come from the RTL run beside the netlist, because synthesis
       renames those nets, so a new read needs a line in
       ``dv/netlist/pcp_top_probed.sv``.
   * - Formal proofs of the merge
     - ``make formal-merge`` and ``make formal-epoch`` are bounded model
       checks of 11 clocks each on a 4-sector build with every
       time in a 33-LSB window around the first time mark, so they are not
       full proofs and leave out the 48-bit wrap, later marks and the
       16-sector build. Their clocked assertions check the states up to nine
       clocks after reset. The epoch tag decision of the ingress, the horizon
       rule past ``T + 2048`` and calibration offsets are not proved. The
       coincidence pairing invariant is not part of these two checks.
       doc/formal.rst lists the assumptions.
   * - Pairing proof of the coincidence unit
     - ``make formal-coinc`` is a bounded check of 24 clocks on a unit of
       reduced sizes, with four singles of one epoch at eight fixed times,
       policy ALL, fixed W and D and the output always ready, so it is not a
       full proof. Tokens, commits, the hold, DISCARD and BEST, the mask,
       WINDOW_FULL, DELAY_FULL, the wrap, backpressure and the waits of the
       default sizes are left out and checked only in simulation, by
       ``pcp_coinc_pairing_sva`` in the unit tests against the model.
   * - Merge after reset or a rejoin
     - The frontier can pass singles still in the tree when every sector goes
       stale within about five clocks of a single offered right after reset
       or after a rejoin, because the root's bound still shows the state from
       before that single. The ingress pipeline holds its first beat longer
       than that, so the integrated design cannot reach it, but the merge
       alone relies on it (doc/formal.rst).
   * - Top-level tests under Verilator
     - Only top_smoke, top_random and top_registers run there
       (``make test-verilator``), on the one 4-sector build that
       ``make coverage`` also reads. top_random runs in ``make ci`` under
       Verilator only, and its run under the simulator is in ``make long``.
       top_throughput needs a 16-sector build,
       whose 16.9 processor minutes do not fit the time of ``make ci``, so it
       runs under the simulator of ``make test`` only. Verilator's
       ``$urandom`` gives other streams than the simulator of ``make test``,
       so the random tests there are other random tests on the same seeds.
       top_stale_window and
       top_random_2 to top_random_4 were run under Verilator by hand and
       passed, top_random_2 to top_random_4 on the present design with 4.4,
       4.7 and 4.4 processor minutes for the runs
       (``tools/run_verilator_test.sh`` on the 4-sector build). In
       top_random_2 one missed close reached the tagger after its mark (see
       Missed closes after a time mark). top_random_5 needs a 6-sector build
       and was not run. The other top-level tests have not been run under
       Verilator.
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
       before the next coincidence, unless it waits for a flagged mark or is
       late only by coincidences that passed before the last flagged mark,
       when it is placed by the due
       rule, and coincidences that pass the tagger
       between the mark and the close are not modelled.
       top_missed_close_mark makes a close arrive about 2,600 clocks late.
   * - Time of ``make ci``
     - The aim is under 30 minutes on 8 cores and under 90 on 2, about 150
       processor minutes in all, with no job over 25 minutes. The last run of
       ``.ci/run`` on a clean clone of the present design passed in 29 min
       58 s and 168.8 processor minutes (test 62.7, mutants 40.9, formal
       25.5, coverage 19.8, test-verilator 17.8, lint 1.7, elab 0.3) on an
       8-core machine with no other run, over the aim of 150. The run before
       it, with the same RTL, tests and mutant table (only the synthesis and
       layout flow changed since), passed in 25 min 17 s and 137.4 processor
       minutes (test 46.8, mutants 35.9, formal 22.4, coverage 15.5,
       test-verilator 14.9, lint 1.7, elab 0.2), so every step but lint took
       14 to 34 % longer on the same work. The cause of that spread has not
       been traced. A run of the design before the gate tagger's hold
       took 88.0 processor minutes; the six new top-level tests and the
       larger tagger account for part of the rise, and the figure also
       depends on the machine and its load. The beat
       path's branch coverage, 90.1 %, is close to the 90 % floor. An earlier
       revision's run took 166.3
       processor minutes on a machine that other runs shared, so the figure
       depends on the machine and its load. No run on 2 cores has been made. The largest parts
       are the pairing proof of the coincidence unit, the merge's progress
       proof, the proofs of mutants M034 and M092 and the top-level Verilator
       build. clang 14 compiled the merge testbench in 2.0 processor minutes
       against 4.0 with g++, but spent over 9 processor minutes on a single
       C++ file of each of the configuration and ingress testbenches without
       finishing, so the builds stay with g++.
   * - Time of ``make test-verilator``
     - The testbench is built without C++ optimization. Without coverage
       counters the 4-sector build took 14.4 processor minutes and the runs
       0.2 (top_smoke), 4.8 (top_random) and 0.6 (top_registers). On an
       8-core machine with about 38 runnable jobs the build took 15.5
       minutes and top_random 13 minutes, so the target runs well past 15
       minutes on a loaded machine. top_stale_window takes 10.5 processor
       minutes and is kept out of it. Verilator unrolls the coincidence
       unit's loops into 312 MB of C++ for this testbench. With
       ``--unroll-count 4 --unroll-stmts 400`` they stay loops, the C++
       shrinks to 87 MB and the build with coverage took 6.7 processor
       minutes, but top_random had not ended after 9 processor minutes on
       that build, against 4.8 on the unrolled build without coverage
       counters, so the loops stay unrolled.
   * - Unit testbenches under Verilator
     - ``make coverage`` builds the testbenches of the ECG front end and
       clock fit, the R-wave detector, the beat classifier, the DMA writer,
       the configuration block (tb_pcp_config) and the ingress with
       Verilator. The unit and bus models needed width waivers, and the
       ingress testbench one for its host port and frontier, which two
       processes drive (``dv/unit/verilator_waivers.vlt``). Four runs fail
       there and are left out of ``COVER_TESTS``: dma_watermark (the DMA
       writer dropped a coincidence with 2,960 of 4,096 ring bytes in use),
       ingress_energy_window (441 singles released, at least 500 expected),
       beat_gate_codes and beat_queue_overflow (15 and 11 items never came
       out of the gate tagger). The random streams there differ from those
       of ``make test``, where all four pass, and none of the failures was
       traced. The merge testbench is built at 4 sectors for
       merge_unused_leaves_4 and merge_rejoin_race, and the 16-sector build
       that its other tests use is not. The testbenches of the trigger, the
       RR history, the formatter, the coincidence unit and its review tests,
       the common blocks, tb_pcp_header_check and tb_pcp_top_config were not
       built with coverage. Of these, the history and formatter testbenches
       passed Verilator's lint, and the trigger and coincidence testbenches
       stopped it on a zero delay and on widths in the coincidence model,
       which the waivers now cover.
   * - Coverage of the coincidence unit
     - Six unit tests of the coincidence unit run under coverage, on one
       build of ``tb_pcp_coinc`` that takes 4 to 6 processor minutes and
       3 GB. Three arms of ``if`` statements that only return from a function
       (``pcp_coinc_delay_compare.sv`` and ``pcp_coinc_prompt.sv``) are
       listed as missed, because Verilator does not count them, although
       they run.
       The arms of the opener reads in ``pcp_coinc_enum.sv`` and
       ``pcp_coinc_decide.sv`` that give 0 for a fourth bank are never
       taken, because no line names that bank, so the unit is at 98.6 % of
       its branches in ``make coverage``.
   * - Mutant M071
     - M071 holds ``close_tags_r`` of the prompt match at its reset value, so a
       prompt window of the old tag no longer counts as open in the clock its
       final state is on its way to the ring, and the old epoch can be found
       clear a clock early. Only the assertion of ``pcp_coinc`` on that clock
       checks it, and no test reaches a clock in which the last prompt window
       of the old tag closes while the old tag's delay line is already empty.
       A single's delayed window closes after its prompt window unless it is
       refused or closed early, and a directed attempt to have the last old
       single refused for want of credits failed, because at most OPEN_MAX
       singles are kept within one window. The row survives every coincidence
       test of the epoch commit, the hold and the narrowing commit, and it is
       marked ``known:`` in ``dv/mutants/mutants.tsv`` (``make mutants``).
   * - HOLD_CLOSED in the clock of a waiting single
     - When the full epoch hold closes windows while the single waiting at
       the delayed match passes one, the count leaves out the passed window.
       The ports cannot show this, because the other count is that of a
       single arriving a clock later, so only the delayed match's assertion
       checks it (``coinc_hold_pass``, ``coinc_hold_pass_slow``, which kill
       M078 through it). The same case with the horizon passing a window while
       the unit is idle is reached by no test.
   * - Layout of the merge
     - The merge is synthesized for layout with every register kept. Without
       that, synthesis gives the unreset queue registers a power-up value and
       folds some 8,900 register bits, most of them in the twelve leaves that
       the small build leaves empty, into constants, and the equivalence
       check found no relation between the registers within an hour, twice.
       Kept, the merge has 109,966 cells instead of about 30,000 in the small
       build. In the default build every leaf has a sector.
   * - KLayout DRC and LVS
     - ``make signoff`` runs the PDK's KLayout DRC and LVS decks on the
       routed units. It was run on the five smallest only, because the main
       deck takes hours on one core for units over 30,000 cells:
       pcp_trigger, pcp_timebase, pcp_ecg_frontend and pcp_listmode_fmt are
       clean with LVS matching. pcp_crystal_table fails with 8
       ``metal1_pin_Offgrid`` violations and an LVS mismatch, all inside the
       PDK's SRAM macro (``RM_IHPSG13_1P_BLDRV``, ``RSC_IHPSG13_WLDRVX8``),
       so its top cell is not compared. Every unit checked fails 6 to 9
       global density rules, because the unit layouts carry no fill, and
       density does not decide the result. The antenna rules and the deck's
       extra rules (beyond pcp_trigger) were not run. The run of
       pcp_ecg_frontend is of its present layout, and those of the other
       four are of earlier layouts of the same RTL for synthesis.
       The PDK's decks cannot take the SRAM macro as a black box. A copy of
       the LVS deck that empties the macro in both netlists matched
       pcp_crystal_table, top cell included, and reported a mismatch when
       two of the macro's address pins were swapped in the schematic, but
       ``make signoff`` does not use such a copy. A run on pcp_config was
       stopped after 11 minutes on two cores, with three of the main
       deck's tables done and no violation, so pcp_config and the larger
       units have no KLayout result.
   * - Wrap cover points only in ``make long``
     - c_wrap_open_prompt and c_wrap_open_delayed are hit only by
       top_wrap_window, because no shorter top-level run can reach the 48-bit
       wrap (see top_wrap and top_wrap_window below). ``make coverage`` does
       not read the logs of ``make long``, so a change that loses either point
       shows only in ``make long``, where top_wrap_window fails on the miss.
       ``make ci`` keeps the wrap tests of the units (coinc_time_wrap and
       coinc_time_wrap_long for the coincidence unit).
   * - Timing-dependent losses
     - HOLD_CLOSED, late R-waves and dropped beat records are not predicted by
       the model. The tests check that their counters equal their loss words.
       top_hold_closed also checks that HOLD_CLOSED counts exactly the 6
       old-epoch delayed windows that it leaves open when the hold fills,
       with no single inside them, so that no pair is lost. A hold that
       closes windows holding live singles is run only in the unit
       (coinc_epoch_hold). Tests that drop beat records name the dropped
       R-waves to the model, which then tags and counts as the specification
       gives. A dropped missed or lead-off close cannot be named, so the
       tests keep closes out of a full queue.
   * - Stale, recovery and loss words
     - Their positions depend on clock timing, so the top-level scoreboard
       checks them by rule rather than word by word. A STALE word must follow
       the clock at which the testbench saw the timeout and precede the
       RECOVER of its sector, which must follow the rejoin. Frontiers never
       move backward and a rejoin time is never before an earlier frontier,
       but neither value is predicted. top_stale_order also checks that every
       coincidence after a STALE word is keyed after its frontier. The model
       takes the place of each STALE and RECOVER word from the list-mode, so
       a marker in the wrong place is caught only by these rules. A loss report must follow a time mark,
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
     - The generator leaves out every pair, random or scatter single that
       would put more than OPEN_MAX = 8 singles in one span of 8 ns, because
       the specification drops the ninth as WINDOW_FULL and the test checks
       that no loss counter moves. At 120 Mcps that is about one event in a
       run of 16,600 singles. The test therefore shows no WINDOW_FULL drop
       under overload, and top_directed reaches WINDOW_FULL at the top level
       instead. A process added to ``tb_top`` ahead of the existing ones
       changes their random streams, so later test processes are declared
       after all earlier ones.
   * - ECG missing-sample deadlines
     - The deadline of an index comes from the latest fit line, which reaches
       the front end 3 to 20 clocks after the clock fit reports it, and up to
       600 clocks after its sample left the front end. An arrival within that
       many clocks of a deadline can be judged against the older line, and a
       sample left out before the first line has arrived is not detected. The
       unit tests keep arrivals clear of the deadlines.
   * - Clock-fit limits
     - The saturating paths (a negative Dxy, Dxy of 2^77 or more, a period of
       2^48 or more, ``|A|`` of 2^70 or more) are not reached by any test of
       the clock fit. The slope divider alone is tested on quotients of 2^48
       and more (ecg_slope_divider), but not inside the unit. This includes the rule that forms the numerator of a saturated
       negative ``|A|`` as 2 (2^70 - 1) + N - 1, which was written from the
       specification and has not been run in simulation.
   * - Time marks
     - A time mark and the loss reports after it take at least three clocks,
       and marks are never skipped. A jump of local time by more than half the
       48-bit range after every sector went stale takes about 1.8 million
       clocks to catch up.
   * - Mutant equivalence proofs
     - The proofs of M026, M052 and M059 are of the netlists that yosys
       builds with read_slang. The clock fit's slot RAM is a black box in
       the proof of M052, read alike by both copies. In the proof of M059
       the correlator, the metric, the dividers and the history RAM are black
       boxes fed alike, which holds because the mutated line lies outside
       them. The span of the
       candidate's lag is formed only while a band record waits for its
       decision, which is what lets a one-step induction see that the period
       register is not read before a band record has written it. The same
       proof fails when the span is formed at every clock.
       The proof of M034 lets the gate tagger's item outputs differ while
       neither valid bit is set, which holds because every unit takes items
       only under their valid bits. It takes about 500 s of processor time,
       against a limit of 30 minutes of wall-clock time for each proof.
       M055, a loop bound one past the slot ring's two lanes, is killed only
       by coinc_random_init, whose start from random values gives the read
       past the lanes a random value, where a four-state run reads it as
       unknown and skips the branch.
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
       million clocks. Both tests run in ``make long``, where they took 14.9
       and 14.8 processor minutes (16.4 and 14.9 on the present design), and
       ``make ci`` keeps the short wrap tests
       of the units (merge_wrap, coinc_time_wrap, coinc_time_wrap_long,
       ingress_time_wrap). In one of two runs started together, top_wrap
       walked at half the speed of top_wrap_window for the same processor
       time, and a new run of top_wrap walked at full speed. The simulator
       restarts a run after a fault of its own without a line in the log
       (``tools/README.rst``), and the walk touches no file and starts no
       process, so the slowdown and the earlier restarts are not caused by
       the testbench. Their wall-clock guard of 7,200 s leaves room for a
       restart.
   * - Review tests of the coincidence unit
     - ``dv/mutants/review_faults.sh`` applies the fault of each review case
       to a copy of the RTL (see the design review), and each of the five
       tests fails on its fault. coinc_cr03_final_state fails only on the
       assertion of ``pcp_coinc_decide`` that a decided record reads final
       state, while the checks of its testbench pass. In
       coinc_cr01_slot_reuse the unit took up to 56 singles while a pair
       under test was inside it and up to 51 while a lone pair waited, past
       the 32 slots of the ring, so the slots were reused while the pair
       waited. A lone pair never saw 64 singles enter, because the input
       waits on the ring while the pair is inside.
   * - Pairing assertions of the coincidence unit
     - ``pcp_coinc_pairing_sva`` is bound into both unit testbenches of the
       coincidence unit. It checks at the ports that every pair that leaves
       names two partners inside the opener's window with the key and TOF of
       the specification, and that no pair leaves more often than its singles
       allow. It owes a pair only under ALL with the mask bit set, and owes a
       delayed pair only while the DELAY_FULL and HOLD_CLOSED counts are zero,
       because it does not track the windows that those rules close. Under
       DISCARD and BEST it checks no more than that. The order of the pairs is
       left to the comparison with the model.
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
     - A beat is reported only when it is declared and refined before the
       lead-off flag is set, so one whose R peak lies less than
       ``266 - LEADOFF_TIME`` samples (33 ms at the reset value) before the
       first rail sample of a lead-off is lost. rwave_leadoff_beat keeps
       beats 55 ms and 150 ms before a lead-off. A rail run shorter than
       LEADOFF_TIME is judged on the held value for 260 samples, so a step
       between the values before and after a short run can be taken for a
       beat in that time.
   * - R-wave detector, amplitude steps
     - A step of the whole input (ECG, wander and noise together, as the
       generator's ``--step`` makes) is a discontinuity that the band-pass
       turns into a transient, and the transient is usually taken for a
       beat. When it lies less than the refractory period before an R-wave,
       that beat is lost too. While the constants were tuned, the tenfold
       rise of the detection bench gave one false R-wave on eight of the
       nine seeds 107 to 115, and seed 111 also lost the next beat. After
       a rise, a T-wave can also meet the old A until A has risen with the
       next R-wave (one false R-wave in ecg_detect_3). Beyond the guard a
       band value of A / 2 suffices, so the P wave of the first beat after a
       tenfold rise, between A / 2 and 3 A / 4 of the old A, can be taken and
       its beat lost (beat 210 of ecg_detect_1, 206 of ecg_detect_5 and
       257 of ecg_detect_8).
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
       ecg_detect_4, and two in ecg_detect_5 (one of them that of the first
       beat after the tenfold rise, see R-wave detector, amplitude steps). A
       P wave whose metric reaches 0.875 is taken whatever its energy and
       band value. In the model runs used for tuning no P wave passed 0.70.
   * - R-wave detector, fall in amplitude
     - After a fall in amplitude only beats of the template's shape are
       taken at once, on the strong metric. A and R then fall by a quarter
       of their distance to the new beats at each declared beat, so an
       ectopic or paced beat, whose metric is not strong, is lost until A
       has come down to twice its band value (about five beats after a
       tenfold fall). The energy and amplitude references are not halved
       meanwhile, because beats are declared.
   * - R-wave detector tuning
     - The detector's first constants were tuned on the detection bench
       (tb_ecg_detect) with seeds 104 and 106 to 115, and on waveforms of
       the same generator written as unit-test vectors by
       ``dv/rwave/wave_to_vectors.py``: seed 103 with ``--tall-t 0.8 --step
       60:10`` and seed 102 with ``--step 60:0.1``, 150 beats each. The
       strong metric (0.875), the lower tall-beat condition away from the
       guard, the baseline span of 192 samples and the drain of 260 samples
       were chosen on the floating-point model with seeds 101, 104 and 106
       to 115 of the generator, each with the events of one of the detection
       runs, and on the unit-test vectors. Seeds 1 to 4 were not run while
       tuning. Seeds 5 to 8 were set aside before the rework started and
       were first run after the constants were fixed.
   * - R-wave detector, refinement bias
     - The refined peak is the peak of the hum sums, which are about 36 ms
       wide, less a baseline through the sums 96 ms either side. A QRS with
       unequal Q and S waves is placed off its true peak by an amount that
       depends on its shape, and a T-wave or a wide S wave near a baseline
       point tilts the baseline (worst 0.35 ms in rwave_ncc_basic, 0.58 ms
       on the wide ectopic beats of rwave_ectopic_run and 0.67 ms with the
       tall T-waves of rwave_refractory). The 1.0 to 1.1 ms once listed for
       rwave_ectopic_run were measured against the centre of the R wave,
       which the unit vectors then took for the true peak. The ectopic
       beats of that generator peak 1.19 ms after that centre.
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
       but not the clock edge at which each frame starts. ecg_line_race and
       top_ecg_frame_start check that edge for every DATA frame, with
       arrivals near new fit lines. The top-level tests
       see the per-sample flags only through the counters and ECG_STATUS.
