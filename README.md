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
  and TOF difference, in a pipeline of prompt match, delayed match, partner
  buffer, enumeration and per-record decision over a ring of per-single
  slots.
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
`make mutants`, `make formal` (bounded SymbiYosys checks of the merge and
epoch invariants at four sectors), `make coverage` (line, branch and cover
point coverage from Verilator builds), `make test-verilator` (top-level tests
with the testbench built by Verilator) and `make test`. Every run of these
steps is a job of one make with a job slot per core, and each step's output
is printed once all have ended, then the processor time of each step, with
the test count last. The ECG reference scripts need Python with NumPy and
SciPy, which `.ci/run` installs when they are missing.

`make long` runs the tests too long for CI (the walks to the 48-bit wrap, the
top-level ECG runs beyond the first, the long reconfiguration seeds) and must
pass before a release. `make formal-coinc` runs the bounded pairing check of
the coincidence unit, which does not yet reach its depth (see the known
issues). `make synth` and `make synth-units` synthesize the design and its
units. The tools that run each step, and their versions, are listed in
[tools/README.rst](tools/README.rst).

## Measured results

| Figure | Result | Measured by |
|---|---|---|
| Tests | 194 passed, 0 failed, 2 known failures (merge_marker_flood, top_stress_8ns, listed in doc/known_issues.rst) | `make test` |
| Throughput, 16 sectors, 4 ns, ALL, mask passing 40 of 136 sector pairs, sink ready on half the clocks | 96.5 Mcps offered, 95.7 Mcps accepted, 13.73 Mcps prompts and 5.50 Mcps delayeds, nothing lost, list-mode equal to the model word for word | `make test` (top_throughput) |
| Reconfiguration under load, 16 sectors at 96 Mcps, sink ready on half the clocks, commits at random times | 11 time-mark class commits (2 bank swaps) and 9 R-wave class commits (6 beat-source switches, 6 band mode switches with the adaptive band in force), list-mode equal to the model word for word, per-epoch counts summing to the totals | `make test` (top_reconfig_load) |
| Reconfiguration under load, three long seeds | 140 time-mark class commits (45 bank swaps) and 107 R-wave class commits (41 beat-source switches, 50 band mode switches), every gate count from 1 to 32 in each seed, list-mode equal to the model; run on the design before the coincidence rebuild and the marker and refractory fixes | `make long` (top_reconfig_load_2 to top_reconfig_load_4) |
| Beat source switched between the trigger and the ECG detector, ADC model on the SPI pins | 12 time-mark and 26 R-wave class commits with 5 source switches (top_ecg_reconfig_lead), and the same run with the trigger at the R peak (top_ecg_reconfig), list-mode equal to the model; run before the coincidence rebuild | `make long` |
| R-wave detection, 4,000 synthetic beats in eight seeds of 500 with wander, hum, muscle noise, ectopic beats, pacing spikes, amplitude steps and a lead-off (seeds 5 to 8 not used while tuning) | sensitivity 99.80, 100.0, 100.0, 99.80, 99.60, 100.0, 100.0, 99.80 %; positive predictivity 99.80, 100.0, 99.80, 99.80, 99.60, 100.0, 99.80, 99.80 %; R time within 1 ms in at least 99.80 % of beats of every seed; latency at most 133.7 ms | `make test` (ecg_detect_1 to ecg_detect_8) |
| Top-level ECG path, 13 beats at 160 a minute through the ADC model on the SPI pins, with a few coincidences | every beat reported, R time within 1 ms of the true peak (worst 0.276 ms), list-mode equal to the model word for word | `make test` (top_ecg_beats_1) |
| Lead-off longer than the histogram range | 11.0 million clocks, lead-off verdict and list-mode equal to the model, 38 processor minutes; run before the R-wave detector rework | `make long` (top_ecg_leadoff_long) |
| Clock fit against a real-valued least-squares fit | 0.513 LSB worst over 12,000 samples, every sample equal to the specification's integer rule | `make test` (ecg_fit) |
| Overload, 8 ns, every pair passing | 70.4 Mcps offered, 69.8 Mcps accepted, backpressure only, but one WINDOW_FULL drop (known failure, list-mode equal to the model) | `make test` (top_stress_8ns) |
| Merge output, 16 sectors loaded | 2.000 singles per clock | `make test` (merge_rate_16) |
| Coincidence unit, 8 ns, every pair passing | 1.999 items per clock out over the busy clocks, 1.381 singles per clock in | `make test` (coinc_rate) |
| Coincidence unit, 8 ns, uniform randoms, every pair passing | 2.000 items per clock out | `make test` (coinc_cr_rate_8ns) |
| Coincidence unit, 96 Mcps, 4 ns, D = 256 ns | 1.500 singles per clock, all that was offered | `make test` (coinc_cr04_delay_rate) |
| DMA writer | 2.000 words per clock, 1.000 with WREADY on half the clocks | `make test` (dma_full_rate, dma_half_ready_rate) |
| Sorter, 1 us disorder | no forced release up to 16 Mcps in one sector, first at 20 Mcps | `make test` (ingress_sorter_rate) |
| Mutants (deliberate one-line RTL faults) | 31 killed, 3 proved equivalent, 2 waived and 1 open survivor (M060) listed as a known issue, of 37 rows | `make mutants` |
| Formal, 4 sectors | merge order, conservation and payload, and epoch split, tag and flag: bounded checks of 11 clocks pass (merge 393 s, epoch 195 s of processor time); the progress bound is checked in simulation only | `make formal` |
| Line and branch coverage of rtl/ | 96.8 % of lines and 94.0 % of branches overall; every unit at 90 % or more except the coincidence unit's branches (88.1 %) and the merge's branches (85.7 %), listed | `make coverage` |
| Cover points of the test plan | 41 of 45 hit on the merged design; c_hold_closed, c_wrap_open_prompt, c_wrap_open_delayed and c_verdict_lead_off are not hit in CI (listed) | `make coverage` |
| Top-level tests under Verilator | top_smoke, top_random and top_registers pass on the 4-sector build with coverage counters | `make test-verilator` |
| Clock fit alone at 64 MHz, slow corner | +1.22 ns, 24,135 cells | `make synth-units` (pcp_ecg_clockfit) |
| Coincidence unit alone at 64 MHz, slow corner | 401,195 cells, 5.37 mm², clock missed by 17.27 ns on 33,132 of 41,615 endpoints | `make synth-units` (pcp_coinc) |
| Synthesis at 64 MHz, slow corner, small build (4 sectors, 512 crystals), before the coincidence rebuild | 883,596 cells, 14.84 mm², clock missed by 1.70 ns on 497 of 122,214 endpoints, worst in the coincidence unit | `make synth` |
| Synthesis at 64 MHz, default build | last run before the clock-fit and coincidence changes (1,295,289 cells, 28.18 mm², -5.456 ns); not run since | `make synth` |
| CI run (`make ci`, clean clone, 8 cores shared with other work) | 30 min 47 s wall and 155.8 processor minutes printed (test 115.2, mutants 16.6, formal 9.9, coverage 6.9, lint 6.7, elab 0.5) without the top-level Verilator build, which failed in that run on a comment since reworded; the build and its three runs took about 17 more when run again; the aim is 30 minutes and about 150 processor minutes | `make ci` |

## Known issues

See [doc/known_issues.rst](doc/known_issues.rst).
