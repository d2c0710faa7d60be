# Pisolite-CP

Pisolite-CP is the coincidence processor of a cardiac PET/CT: a 16-sector,
32,768-crystal time-of-flight scanner with cardiac gating, written in
SystemVerilog for one 64 MHz clock. It takes singles from every detector
sector, forms prompt and delayed coincidences, tags each with its heartbeat
and cardiac gate, and writes list-mode into a ring buffer in host memory.
Every acquisition setting can be changed during a scan and takes effect at a
time mark or a beat boundary that the list-mode records.

```
 sector links (AXI4-Stream x N)                 ECG ADC (SPI)      R-trigger
   │                                                 │                 │
   ▼                                                 ▼                 ▼
 pcp_ingress x N ── crystal table x N        pcp_ecg_frontend     pcp_trigger
   │  (checks, tag, calibration,                     │                 │
   │   energy window, sorter)                pcp_ecg_clockfit          │
   ▼                                                 │                 │
 pcp_merge  (tournament tree, watermarks,    pcp_rwave_filter          │
   │         stale sectors, time marks)              │                 │
   ▼                                         pcp_rwave_detector        │
 pcp_coinc  (sliding prompt and delayed              │                 │
   │         windows, mask, policies,                ▼                 ▼
   │         epoch order)                       pcp_beat_classifier (source,
   ▼                                             refractory, RR history, band)
 pcp_gate_tagger ◄───────────────────────────────────┘ beat events
   │  (beat records, gates, per-gate counts)
   ▼
 pcp_listmode_fmt (64-bit words, epoch counts)
   │
   ▼
 pcp_dma_writer ──► AXI4 write master ──► host ring buffer

 APB4 ──► pcp_config (shadow, pending and active settings, commits, counters)
          pcp_timebase (local scanner time)
```

## Features

- 4 to 16 sector links (AXI4-Stream, 128 bits), 512 to 2,048 crystals per
  sector, one single per clock per link.
- Per-crystal energy gain and time offset from double-banked tables, energy
  window, timestamp range check, and a 32-entry bounded-disorder sorter per
  sector with counted late and forced releases.
- Time merge of two singles per clock with watermarks, stale-sector exclusion
  and rejoin, 1 ms time marks and loss reports.
- Sliding prompt and delayed windows of 1 to 8 ns (delay 32 to 256 ns),
  sector-pair field-of-view mask, multiples policies DISCARD, ALL and BEST,
  and TOF difference, in a pipeline of prompt match, a delayed match of
  admission, compare and resolve stages, partner buffer, enumeration and
  per-record decision over a ring of per-single slots. A window takes at
  most 8 later singles, so the unit never waits for good around a commit
  that narrows W, and records are decided once the state they read is
  final.
- ECG acquisition from a 24-bit SPI ADC with data-ready timestamps exact to
  the clock, missing-sample and overrun counts, lead-off detection, and a
  running least-squares fit over 4,096 samples that places every sample on
  scanner time.
- R-wave detection by a 64-tap normalized cross-correlation against a
  learned template, after a median spike filter, an anti-alias filter,
  decimation to 500 Hz and a band-pass, with an adaptive threshold,
  refractory period and parabolic peak refinement.
- Beats from the ECG detector or the external R-trigger, a refractory rule
  for both, a fixed RR band or an adaptive band around the median of a
  256-bin histogram of the last 128 intervals, missed-beat and lead-off
  verdicts, 1 to 32 gates, and per-gate counts for accepted and rejected
  beats.
- 64-bit list-mode words with epoch markers and per-epoch counts, written by a
  128-bit AXI4 master into a ring in host memory (16-beat bursts, 8
  outstanding, watermark interrupt, counted drops).
- Shadow and active settings with commits at the next time mark or beat
  boundary, and an epoch tag per single so that no event belongs to two
  epochs.

The specification is [doc/interface.rst](doc/interface.rst), the division
into units is [doc/microarchitecture.rst](doc/microarchitecture.rst), and the
design review is [doc/design_review.rst](doc/design_review.rst), the test
plan and coverage are in [doc/test_plan.rst](doc/test_plan.rst) and the
formal checks in [doc/formal.rst](doc/formal.rst). The C
register header is [sw/include/pcp_regs.h](sw/include/pcp_regs.h).
Synthesis is described in [syn/README.rst](syn/README.rst).

## Building and testing

The test command, which CI runs through `.ci/run`, is:

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang on the 4-sector 512-crystal
build and the default build), `make elab` (synthesis front end, refusing
latches, combinational loops, undriven and multiply driven nets),
`make mutants`, `make formal` (SymbiYosys checks at four sectors of the
merge's order, conservation and progress bound and of the epoch invariants,
and of the coincidence pairing rule on a coincidence unit of reduced sizes),
`make coverage` (line, branch and cover point coverage from Verilator builds),
`make test-verilator` (top-level tests with the testbench built by Verilator)
and `make test`. Every run of these steps is a job of one make with a job slot
per core, and each step's output is printed once all have ended, then the
processor time of each step, with the test count last. The ECG reference
scripts need Python with NumPy and SciPy, which `.ci/run` installs when they
are missing.

`make long` runs the tests too long for CI (the walks to the 48-bit wrap, the
top-level ECG runs beyond the first, the repeated top-level seeds, the
default-build and adaptive-band runs and detection seeds 2 to 8) and must
pass before a release. A release also runs `make synth` and then `make pnr`.
`make synth` synthesizes the whole design in both builds and fails when
either misses the clock, and `make synth-units` synthesizes each unit alone.
`make pnr` lays out each unit of the small build alone (4 sectors, 512
crystals: pcp_trigger, pcp_timebase, pcp_crystal_table, pcp_ecg_frontend,
pcp_listmode_fmt, pcp_config, pcp_rwave_filter, pcp_ecg_clockfit,
pcp_dma_writer, pcp_ingress, pcp_beat_classifier, pcp_merge,
pcp_rwave_detector, pcp_gate_tagger and pcp_coinc), because the whole small
build is far past what one layout run takes, and checks each routed netlist
against its RTL ([syn/README.rst](syn/README.rst)). It then runs
`make netlist-smoke` and `make netlist-reset`, the release checks of the
small build's synthesized netlist ([doc/test_plan.rst](doc/test_plan.rst)),
and it fails when a unit misses, when a unit was not laid out in the run, or
when either check fails. `make signoff` runs the PDK's KLayout DRC and LVS
decks on the routed units.
The tools that run each step, and their versions, are listed in
[tools/README.rst](tools/README.rst).

## Measured results

| Figure | Result | Measured by |
|---|---|---|
| Tests | 260 passed, 0 failed, 1 known failure (merge_marker_flood, listed in doc/known_issues.rst) | `make test` |
| Throughput, 16 sectors, 4 ns, ALL, mask passing 40 of 136 sector pairs, sink ready on half the clocks | 96.4 Mcps offered, 95.6 Mcps accepted, 13.57 Mcps prompts and 5.70 Mcps delayeds, nothing lost, list-mode equal to the model word for word | `make test` (top_throughput) |
| Overload, 8 ns, every pair passing, at most 8 singles in any 8 ns | 70.8 Mcps offered, 70.4 Mcps accepted, stamps at 119.8 Mcps, backpressure on the links only, no loss counter moved, list-mode equal to the model | `make test` (top_stress_8ns) |
| Reconfiguration under load, 16 sectors, 1.5 singles a clock (96 Mcps at 64 MHz) with TIME_STEP 16 times nominal, sink ready on half the clocks, commits at random times | 1.517 singles a clock offered and 1.517 accepted; 11 time-mark class commits (2 bank swaps) and 9 R-wave class commits (6 beat-source switches, 6 band mode switches with the adaptive band in force), list-mode equal to the model word for word, per-epoch counts summing to the totals | `make test` (top_reconfig_load) |
| Reconfiguration under load, three long seeds, TIME_STEP 16 times nominal | seeds 2, 3 and 4: 1.505, 1.505 and 1.498 singles a clock offered and the same accepted; 47, 47 and 46 time-mark class commits (19, 13 and 16 bank swaps) and 40, 38 and 37 R-wave class commits (13, 14 and 11 beat-source switches), every gate count from 1 to 32 in each seed, list-mode equal to the model word for word | `make long` (top_reconfig_load_2 to top_reconfig_load_4) |
| Commit that narrows W from 8 ns to 1 ns, new singles every 0.17 ns inside the last old window | no stop, the full prompt and delayed windows counted as WINDOW_FULL and DELAY_FULL, list-mode equal to the model word for word under ALL and BEST | `make test` (top_narrow_w, top_narrow_w_best, top_narrow_w_delayed, coinc_narrow_w and its variants) |
| Beat source switched between the trigger and the ECG detector, ADC model on the SPI pins | 12 time-mark and 26 R-wave class commits with 5 source switches in each of top_ecg_reconfig_lead and top_ecg_reconfig (trigger at the R peak), list-mode equal to the model | `make long` |
| R-wave detection, 4,000 synthetic beats in eight seeds of 500 with wander, hum, muscle noise, ectopic beats, pacing spikes, amplitude steps and a lead-off (seeds 5 to 8 not used while tuning) | seeds 2 to 8: sensitivity 100.0, 100.0, 99.80, 99.60, 100.0, 100.0, 99.80 %, positive predictivity 100.0, 99.80, 99.80, 99.60, 100.0, 99.80, 99.80 %, latency at most 133.3 ms; seed 1 passes the same targets in `make test`; R time within 1 ms in at least 99 % of beats of every seed | `make test` (ecg_detect_1), `make long` (ecg_detect_2 to ecg_detect_8) |
| Top-level ECG path, 13 beats at 160 a minute through the ADC model on the SPI pins, with a few coincidences | every beat reported, R time within 1 ms of the true peak (worst 0.276 ms), list-mode equal to the model word for word | `make test` (top_ecg_beats_1) |
| Lead-off longer than the histogram range | 11.0 million clocks, lead-off verdict and list-mode equal to the model, 17.7 processor minutes in a make long of six jobs | `make long` (top_ecg_leadoff_long) |
| make long as a whole | 30 of 30 tests passed on the present RTL, in 73.0 processor minutes and 18 minutes with four jobs beside other runs | `make long` |
| Clock fit against a real-valued least-squares fit | 0.513 LSB worst over 12,000 samples, every sample equal to the specification's integer rule | `make test` (ecg_fit) |
| Merge output, 16 sectors loaded | 2.000 singles per clock | `make test` (merge_rate_16) |
| Intake at the sector links | at the 96 Mcps load (1.51 singles a clock offered at the nominal TIME_STEP) every single taken, 95.6 Mcps over the measuring window; above it the coincidence unit sets the rate, 1.584 singles a clock alone with W = 1 ns, below the merge's 2.000 | `make test` (top_throughput, coinc_rate_input) |
| Coincidence unit, 8 ns, every pair passing | 1.968 items per clock out over the busy clocks | `make test` (coinc_rate) |
| Coincidence unit, 8 ns, uniform randoms, every pair passing | 1.998 items per clock out | `make test` (coinc_cr_rate_8ns) |
| Coincidence unit, 96 Mcps, 4 ns, D = 256 ns and D = 32 ns | 1.500 singles per clock at each delay, all that was offered | `make test` (coinc_cr04_delay_rate, coinc_cr04_delay_rate_32ns) |
| Review faults CR-01 to CR-05 and DM-01 to DM-04 (deliberate test bugs) | each review test fails on the fault of its case and passes on the RTL (DM-01 by the model comparison, since the faulty copy loses pairs but does not stop) | `dv/mutants/review_faults.sh` |
| DMA writer | 2.000 words per clock, 1.000 with WREADY on half the clocks | `make test` (dma_full_rate, dma_half_ready_rate) |
| Sorter, 1 us disorder | no forced release up to 16 Mcps in one sector, first at 20 Mcps | `make test` (ingress_sorter_rate) |
| Mutants (deliberate one-line RTL faults) | 73 killed, 12 proved equivalent, none waived, 1 known survivor (M071, listed), of 86 rows (history in dv/mutants/README.rst) | `make mutants` |
| Formal | at 4 sectors: merge order, conservation and payload, and epoch split, tag and flag, bounded checks of 11 clocks; the merge's progress bound of 16 clocks on stamps cut to 8 bits, with its nine invariants and the order lemmas proved for every reachable state by one induction step (712 s in four tasks, 222 s of them the order proof); pairing rule of the coincidence unit on reduced sizes, bounded check of 24 clocks (640 s) | `make formal` |
| Line and branch coverage of rtl/ | 98.1 % of lines and 96.1 % of branches overall, every unit at 90 % or more of each (the coincidence unit at 100 % of lines and 97.9 % of branches, the beat path lowest at 90.1 % of branches) | `make coverage` |
| Cover points of the test plan | 43 of 45 hit in the clean-clone CI run, c_verdict_lead_off among them (top_ecg_beats_1); the two wrap points are read in `make long` only | `make coverage` |
| Wrap cover points (c_wrap_open_prompt, c_wrap_open_delayed) | hit once each by top_wrap_window, which fails on a miss | `make long` (`make test-one T=top_wrap_window`) |
| Top-level tests under Verilator | top_smoke, top_random and top_registers pass on the 4-sector build with coverage counters | `make test-verilator` |
| Coincidence unit alone at 64 MHz, slow corner | 359,800 cells, clock met with +3.02 ns, with the delayed match as admission, compare and resolve stages | `make synth-units` (pcp_coinc) |
| Ingress alone at 64 MHz | +3.39 ns (small build), +3.56 ns (default build) | `make synth-units` (pcp_ingress) |
| Synthesis at 64 MHz, slow corner, small build | 838,294 cells, 15.04 mm², clock met with +1.6168 ns, no failing endpoint | `make synth` |
| Synthesis at 64 MHz, slow corner, default build (16 sectors, 2,048 crystals, 32 gates) | 1,282,580 cells, 29.15 mm², clock met with +1.4713 ns, no failing endpoint | `make synth` |
| Layout, small build, each unit alone, 64 MHz at the slow and fast corners | 15 of 15 units with every net routed, no router DRC violation, no negative setup or hold slack and the routed netlist proven equal to the RTL, on the present RTL, in 50 minutes beside other runs and again from a clean checkout after `make synth`. The largest is pcp_coinc (437,337 cells, 6.06 mm², setup +4.41 ns slow, hold +0.153 ns fast, every register kept in its synthesis and paired by name in the check), then pcp_gate_tagger (138,168 cells, setup +5.07 ns slow, hold +0.173 ns fast) and pcp_merge (109,966 cells with every register kept, setup +2.17 ns slow, hold +0.176 ns fast) | `make pnr` |
| KLayout DRC and LVS of the routed units, on layouts made before the last `make pnr` and not repeated | pcp_trigger, pcp_timebase, pcp_ecg_frontend and pcp_listmode_fmt clean with LVS matching. pcp_crystal_table fails inside the PDK's SRAM macro. Global density rules fail on every unit checked, which carry no fill. pcp_config stopped unfinished and the other units were not run (listed) | `make signoff` |
| Small build's netlist, top_smoke with the PDK's cell models and the SRAM macro models | list-mode equal to the model word for word, 422 checks, on the present RTL and synthesis settings. top_random, top_reset_mid, top_reset_one_clock and top_registers pass on the same netlist | `make pnr` (netlist-smoke), `make netlist-test-NAME` |
| Small build's netlist started from unknown values | every control output at its reset level in reset and known on each of the 600 clocks after it, 4,845 checks, on the present RTL and synthesis settings. An inverted list-mode bit and an IRQ_STATUS bit without reset, on copies, are each caught | `make pnr` (netlist-reset), `make netlist-smoke-fault`, `make netlist-reset-fault` |
| CI run (`make ci` through `.ci/run`, clean clone, 8 cores, empty HOME) | passed in 29 min 58 s and 168.8 processor minutes (test 62.7, mutants 40.9, formal 25.5, coverage 19.8, test-verilator 17.8, lint 1.7, elab 0.3), the whole mutant table included, over the aim of 150 processor minutes. The same tests took 25 min 17 s and 137.4 processor minutes in the run before (listed) | `.ci/run` |

## Known issues

See [doc/known_issues.rst](doc/known_issues.rst).
