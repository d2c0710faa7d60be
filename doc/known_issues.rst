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
   * - R-wave detector (band-pass, decimation, normalized cross-correlation)
     - Not built. The detection target is therefore not measured, BEAT_SOURCE
       = 1 gives no R-waves, and ECG_STATUS.TEMPLATE and the ECG counters
       RWAVES, REFRACTORY and RELEARN read zero. The timed samples and the
       lead-off state wait in ``pcp_top`` on ``ecg_sample``,
       ``ecg_sample_valid`` and ``ecg_leadoff``.
   * - Adaptive RR band (histogram of the last 128 intervals, median walk)
     - Not built. BAND_MODE = 1 behaves as the fixed band.
   * - Lead-off verdicts
     - The front end detects lead-off (ECG_STATUS.LEAD_OFF, the LEAD_OFF
       interrupt and the LEADOFF count), but no lead-off verdict is written
       until the detector passes it to the classifier.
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
   * - ECG missing-sample deadlines
     - The deadline of an index comes from the latest fit line, which reaches
       the front end 1 to 18 clocks after the clock fit reports it, and up to
       600 clocks after its sample left the front end. An arrival within that
       many clocks of a deadline can be judged against the older line, and a
       sample left out before the first line has arrived is not detected. The
       unit tests keep arrivals clear of the deadlines.
   * - Clock-fit limits
     - The saturating paths (a negative Dxy, Dxy of 2^77 or more, a period of
       2^48 or more, ``|A|`` of 2^70 or more) are not reached by any test. The
       clock fit's multiplier adds 80 bits and its slope divider input adds 94
       bits in one clock, and neither has been through synthesis timing.
   * - Configuration mutants
     - Rows M042 to M045 of ``dv/mutants/mutants.tsv`` point at lines of
       ``pcp_config.sv`` and ``pcp_config_read.sv`` that the ECG registers
       moved, so ``make mutants`` reports them as gone. No rows have been
       drawn for the ECG units yet.
   * - Time marks
     - A time mark and the loss reports after it take at least three clocks,
       and marks are never skipped. A jump of local time by more than half the
       48-bit range after every sector went stale takes about 1.8 million
       clocks to catch up.
