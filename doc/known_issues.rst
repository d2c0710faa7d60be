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
       the 4,096-bit limit for flops, so ``make synth`` leaves pcp_coinc out
       as a black box and times the rest. Paths into and out of the
       coincidence unit are then timed only in the unit runs of its
       neighbours (``make synth-units``), and no cell count, area or slack of
       the coincidence unit is measured. Its match, update and emit stages
       are also deeper than one 15.6 ns stage at the slow corner. The figures
       of the other units are in ``syn/README.rst``.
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
   * - Top-level tests under Verilator
     - Only top_smoke, top_random, top_throughput and top_registers run there
       (``make test-verilator``). The bench is built without C++
       optimization to keep the build within minutes, and the other top-level
       tests have not been run under Verilator.
   * - Timing-dependent losses
     - HOLD_CLOSED, late R-waves and dropped beat records are not predicted by
       the model. The tests check that their counters equal their loss words.
   * - top_stress_8ns
     - Its no-loss check assumes that no window ever holds 8 singles. At that
       density another random stream can produce a WINDOW_FULL drop, which
       the design and the model agree on, so the test is fragile to a change
       of its random stream.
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
