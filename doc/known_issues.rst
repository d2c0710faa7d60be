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
   * - ECG front end (SPI master, data-ready timestamps, clock-offset fit)
     - Not built. The SPI outputs are held idle and BEAT_SOURCE = 1 gives no
       R-waves.
   * - R-wave detector (band-pass, decimation, normalized cross-correlation)
     - Not built. The detection target is therefore not measured.
   * - Adaptive RR band (histogram of the last 128 intervals, median walk)
     - Not built. BAND_MODE = 1 behaves as the fixed band.
   * - Lead-off detection
     - Not built, so no lead-off verdict is ever written.
   * - Line and branch coverage, formal proofs, place and route
     - Not run yet.

Failing tests and unmet targets
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test or target
     - Reason
   * - Synthesis of the whole design (``make synth``)
     - Stops at the register arrays of the coincidence unit, which are above
       the 4,096-bit limit for flops. The coincidence unit's match, update
       and emit stages are also deeper than one 15.6 ns stage at the slow
       corner. A rework that splits the arrays and pipelines the stages was
       started but is not part of this release, so no timing of the whole
       design is recorded.
   * - Coincidence input rate
     - 1.346 singles per clock at W = 8 ns with every pair passing, where the
       output of two pairs per clock is the limit, and 1.638 at 1 ns
       (coinc_rate, coinc_rate_input). The throughput target at 96 Mcps with
       a 4 ns window is met (top_throughput).
   * - Mutants of the coincidence unit
     - Its five rows (M046 to M050, ``dv/mutants/coinc_pending.tsv``) were
       drawn and run once: four are killed, and M047, a loop bound that reads
       one bit past ``valid`` in ``pcp_coinc.sv``, survives because the
       simulator reads that bit as unknown and skips the branch. Its
       equivalence proof over the whole coincidence unit takes longer than CI
       allows and two waivers are already used, so these rows are kept out
       of ``make mutants`` and the table there holds 25 rows.
   * - top_adaptive_band, top_refractory_trigger
     - They check the adaptive band, the refractory rule and the LEADOFF,
       REFRACTORY and lead-off entry counters, which this release does not
       have (see Features not built). They are not listed as known failures,
       because they are meant to pass once those features are in.
   * - merge_marker_flood
     - The merge keeps one pending stale and one pending recovery marker per
       sector. A sector that flaps between stale and live faster than the
       token walk loses markers. STALE_TIMEOUT is at least 64 clocks, which
       keeps legal settings out of this case.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Area
     - Weakness
   * - Top-level testbench under Verilator
     - Reads of FOV_MASK rows 1 to 15 and of the per-sector counters return
       zero under Verilator while the simulator used by ``make test`` returns
       the right values, so the top-level tests do not yet pass there. Not yet
       diagnosed.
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
   * - Beat and ECG counters
     - This release refuses reads of the LEADOFF beat counter and of the ECG
       counters. The top-level tests read them only when the model predicts a
       nonzero value or the test asks for them (``+beat_counters``), so the
       other tests do not yet check that they stay at zero.
   * - R-wave settle rule
     - A trigger that arrives within 16 clocks of RR_SETTLE after the last
       R-wave taken is classified by the model from the RWAVE words of the
       design, because the arrival clock at the classifier is not specified
       to the clock. The run prints how many such cases it had. For the same
       reason the model takes a trigger first sampled high at edge k to reach
       the classifier at edge k + 2, so an R-wave class commit that completes
       at edge k + 1 or earlier applies at that R-wave. The tests keep their
       requests at or before edge k.
   * - REFRACTORY commit class
     - The table of commit classes does not list REFRACTORY, DETECT_THRESHOLD,
       DETECT_ADAPT, LEARN_THRESHOLD or the LEADOFF settings, although they are
       R-wave class registers with active copies. The model applies REFRACTORY
       with the R-wave class.
   * - top_reconfig_load
     - Local time runs 16 times faster than nominal so that a mark comes
       every 4,000 clocks. The links carry 1.5 singles per clock, the 96 Mcps
       rate at 64 MHz, but the singles are 16 times sparser in scanner time,
       so there are far fewer coincidences per single than in a real scan.
       The adaptive band is never in force there (fewer than 16 intervals),
       and BEAT_SOURCE = 1 gives no R-waves because this testbench has no ADC
       model. The adaptive band is checked by top_adaptive_band instead.
   * - top_stress_8ns
     - Its no-loss check assumes that no window ever holds 8 singles. At that
       density another random stream can produce a WINDOW_FULL drop, which
       the design and the model agree on, so the test is fragile to a change
       of its random stream.
       A process added to ``tb_top`` ahead of the existing ones changes their
       random streams and made it fail once, so later test processes are
       declared after all earlier ones.
   * - Beat classifier
     - A second R-wave within the 48 clocks of a reciprocal divide is lost
       (an assertion flags it). A beat record that carries an R-wave class
       commit and is dropped from a full queue also loses its epoch marker,
       so the formatter's epoch number then lags the commits.
   * - Time marks
     - A time mark and the loss reports after it take at least three clocks,
       and marks are never skipped. A jump of local time by more than half the
       48-bit range after every sector went stale takes about 1.8 million
       clocks to catch up.
