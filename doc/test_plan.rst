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
(top_reconfig_load), one top-level ECG run (top_ecg_beats_1) and one detection
seed (ecg_detect_1). The tests below run in ``make long`` instead. The
processor minutes are those of one ``make test-one`` run on a loaded 8-core
machine, or the figure given beside the test in its ``tests.mk``.

.. list-table::
   :header-rows: 1
   :widths: 28 12 60

   * - Tests
     - Processor minutes
     - Reason
   * - top_wrap, top_wrap_window
     - 11.1, 9.6
     - They walk through all 1,125,899 time marks before the 48-bit wrap.
   * - top_commit_tm_full
     -
     - top_reconfig_load commits both classes on 16 sectors in ``make ci``.
   * - top_reconfig_load_2 to top_reconfig_load_4
     - 6.6 to 9.9
     - At least 32 commits of each class and every gate count in each seed.
       top_reconfig_load asks for 8 of each class in ``make ci``.
   * - top_ecg_frontend, top_ecg_clockfit, top_ecg_beats_2 to
       top_ecg_beats_4, top_ecg_refractory
     - 5.4 to 16.0
     - A second of ECG time costs about 2.2 processor minutes.
       top_ecg_beats_1 runs the whole ECG path in ``make ci``.
   * - top_ecg_leadoff_long
     - 38
     - The lead-off alone must last 7.8 million clocks.
   * - top_ecg_reconfig, top_ecg_reconfig_lead
     - about 15 each
     - Beat-source switches under commits of both classes over 26 beats.
   * - top_random_2 to top_random_5
     - 2.7 (top_random_2)
     - top_random runs on seed 1 under both simulators, and the four builds
       of the sweep run the same traffic.
   * - top_default_build
     - 2.0
     - top_sweep_16s_2048c_g32 runs the same traffic, longer, on the same
       16-sector, 2,048-crystal build.
   * - top_commit_tm_2
     - 2.4
     - top_commit_tm runs on seed 1.
   * - top_adaptive_band
     - 6.1
     - top_reconfig_load checks verdicts of the adaptive band against the
       model at the top level, and beat_adaptive_band and
       beat_adaptive_band_2 test the band in the classifier.
   * - ecg_detect_2 to ecg_detect_8
     - 0.9 (ecg_detect_2)
     - ecg_detect_1 scores the detector in ``make ci``.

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
writer, the configuration block, the ingress and the merge
(merge_unused_leaves_4 and merge_rejoin_race, which share the 4-sector build
of the merge testbench). The top-level testbench
does not drive the ECG pins, so the ECG and R-wave figures come from the unit
testbenches alone.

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
``make test`` writes no cover report. ``make coverage`` adds these lines from
the logs in ``build/tests`` to the hits in the Verilator data, so in
``make ci`` the points gather the hits of every top-level test. A point that
no run hits fails ``make coverage``, unless it is listed in
``COVER_KNOWN_MISS`` in ``dv/known_failures.mk`` and in
``doc/known_issues.rst``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Points
     - Hit when
   * - ``c_word_prompt`` to ``c_word_loss``
     - A list-mode word of each kind (prompt, delayed, time mark, R-wave,
       verdict, epoch, epoch counts, stale, recover, loss) leaves the
       formatter.
   * - ``c_discard_prompt`` to ``c_best_delayed``
     - A prompt and a delayed pair leave the coincidence unit under each
       policy (DISCARD, ALL, BEST) of their epoch.
   * - ``c_multiplicity_1`` to ``c_multiplicity_8``
     - A single leaves the prompt match with 0 to 7 earlier singles in its
       window.
   * - ``c_window_full``, ``c_delay_full``, ``c_hold_closed``
     - A loss word of that cause is written.
   * - ``c_commit_time_mark``, ``c_commit_rwave``
     - An epoch word of that commit class is written at its boundary.
   * - ``c_commit_both_mark_rwave``
     - A commit of both classes completes at the edge at which local time is
       a mark time and the R-trigger is sampled high.
   * - ``c_table_bank_swap``
     - The old epoch retires while the two settings banks select different
       crystal table banks.
   * - ``c_stale_open_window``, ``c_recover_after_stale``
     - A stale item reaches the coincidence unit while singles are waiting
       for their window to close, and a recover item follows it.
   * - ``c_wrap_open_prompt``, ``c_wrap_open_delayed``
     - A single past the 48-bit wrap reaches the coincidence unit while a
       prompt window, or a delay line, holds singles from before the wrap.
   * - ``c_verdict_accepted`` to ``c_verdict_lead_off``
     - A verdict word of each kind is written.
   * - ``c_gate_count_1``, ``c_gate_count_32``
     - A beat event leaves the classifier with a gate count of 1 or 32.
   * - ``c_ring_wrap``, ``c_ring_overflow``, ``c_axi_error``,
       ``c_watermark_irq``
     - The ring write pointer wraps, the DMA writer writes a loss marker
       into the ring after a drop, the DMA writer reports an AXI error, and
       the interrupt is raised with the watermark reached.

Results
-------

The figures below come from the runs of ``make coverage`` (top_smoke,
top_registers and top_random under Verilator and the 43 unit runs of
``COVER_TESTS``), run one by one on a shared machine and merged by
``dv/coverage/report.py``. The cover points add the logs of 17 top-level
tests of ``make test`` (top_axi_error, top_commit_mark_rwave, top_commit_tm,
top_directed, top_dma_pause, top_missed_beats, top_random, top_reconfig_load,
top_refractory_trigger, top_registers, top_ring_overflow,
top_stale_open_window, top_stress_8ns, top_sweep_4s_2048c_g1,
top_sweep_16s_2048c_g32, top_table_access and top_smoke).

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Folder of ``rtl/``
     - Lines hit
     - Branches hit
   * - beat
     - 946 of 1,002 (94.4 %)
     - 184 of 204 (90.2 %)
   * - coinc
     - 1,315 of 1,352 (97.3 %)
     - 297 of 334 (88.9 %)
   * - common
     - 86 of 86 (100 %)
     - 34 of 34 (100 %)
   * - config
     - 326 of 326 (100 %)
     - 62 of 62 (100 %)
   * - ecg
     - 817 of 830 (98.4 %)
     - 246 of 256 (96.1 %)
   * - ingress
     - 291 of 291 (100 %)
     - 97 of 98 (99.0 %)
   * - merge
     - 314 of 347 (90.5 %)
     - 84 of 98 (85.7 %)
   * - output
     - 533 of 548 (97.3 %)
     - 143 of 146 (97.9 %)
   * - rwave
     - 821 of 832 (98.7 %)
     - 232 of 244 (95.1 %)
   * - top
     - 7 of 7 (100 %)
     - 2 of 2 (100 %)
   * - All
     - 5,456 of 5,621 (97.1 %)
     - 1,381 of 1,478 (93.4 %)

These runs did not include the two merge unit tests. On their own, on the
present design, merge_unused_leaves_4 and merge_rejoin_race hit 340 of the
merge's 350 lines (97.1 %) and 95 of its 98 branches (96.9 %), read by
``dv/coverage/report.py`` from their Verilator data. Since the merge figures
of ``make coverage`` are the union of all runs, they can only be higher. The
whole of ``make coverage`` has not been run again since the two were added.

The two exclusions left out 86 points. Of the 45 cover points, 41 were hit
and 4 are known misses (c_hold_closed, c_wrap_open_prompt,
c_wrap_open_delayed and c_verdict_lead_off), listed in
``doc/known_issues.rst``.
