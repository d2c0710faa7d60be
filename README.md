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
  and TOF difference.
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
design review is [doc/design_review.rst](doc/design_review.rst). The C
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
`make mutants`, `make test-verilator` (top-level tests with the testbench
built by Verilator) and `make test`. Every run of these steps is a job of
one make with a job slot per core, the Verilator builds and the longest tests
first, and each step's output is printed in that order once all have ended,
with the test count last. The ECG reference scripts need Python
with NumPy and SciPy, which `.ci/run` installs when they are missing.
`make synth` and `make synth-units` synthesize the design and its units and
run outside CI. The tools that run each step, and their versions, are listed
in [tools/README.rst](tools/README.rst).

## Measured results

| Figure | Result | Measured by |
|---|---|---|
| Tests | 192 passed, 0 failed, 4 known failures (listed in doc/known_issues.rst) | `make test` |
| Throughput, 16 sectors, 4 ns, ALL, mask passing 40 of 136 sector pairs, sink ready on half the clocks | 96.5 Mcps offered, 95.7 Mcps accepted, 13.73 Mcps prompts and 5.50 Mcps delayeds, nothing lost, list-mode equal to the model word for word | `make test` (top_throughput) |
| Reconfiguration under load, 16 sectors at 96 Mcps, sink ready on half the clocks, commits at random times | 9 time-mark and 7 R-wave class commits applied (24 refused while pending), list-mode equal to the model word for word, per-epoch counts summing to the totals | `make test` (top_reconfig_load, top_reconfig_load_2) |
| R-wave detection, 2,000 synthetic beats in four seeds of 500 with wander, hum, muscle noise, ectopic beats, pacing spikes, amplitude steps and a lead-off | per seed: sensitivity 100.0 %, 99.80 %, 100.0 %, 99.59 %; positive predictivity 100.0 %, 100.0 %, 99.80 %, 99.80 %; R time within 1 ms in at least 99.80 % of beats; latency at most 133.7 ms | `make test` (ecg_detect_1 to ecg_detect_4) |
| Top-level ECG path, 52 beats at 160 a minute in four seeds through the ADC model on the SPI pins, with a few coincidences | every beat reported, R time within 1 ms of the true peak for all 52 (worst 0.244 ms), list-mode equal to the model word for word | `make test` (top_ecg_beats_1 to top_ecg_beats_4) |
| Clock fit against a real-valued least-squares fit | 0.513 LSB worst over 12,000 samples, every sample equal to the specification's integer rule | `make test` (ecg_fit) |
| Overload, 8 ns, every pair passing | backpressure only, no loss counter moved | `make test` (top_stress_8ns) |
| Merge output, 16 sectors loaded | 2.000 singles per clock | `make test` (merge_rate_16) |
| Coincidence unit, 8 ns, every pair passing | 1.345 singles per clock in, 1.66 pairs per clock out | `make test` (coinc_rate) |
| Coincidence unit, 8 ns, uniform randoms, every pair passing | 1.994 items per clock out | `make test` (coinc_cr_rate_8ns) |
| Coincidence unit, 96 Mcps, 4 ns, D = 256 ns | 1.500 singles per clock, all that was offered | `make test` (coinc_cr04_delay_rate) |
| DMA writer | 2.000 words per clock, 1.000 with WREADY on half the clocks | `make test` (dma_full_rate, dma_half_ready_rate) |
| Sorter, 1 us disorder | no forced release up to 16 Mcps in one sector, first at 20 Mcps | `make test` (ingress_sorter_rate) |
| Mutants (deliberate one-line RTL faults) | 30 killed, 4 proved equivalent, 2 waived and 1 open survivor (M059) listed as a known issue, of 37 rows | `make mutants` |
| Processor time of the mutant run | 1,088 s: 76 test runs (14 of them on the real RTL) in 617 s and 4 proofs in 472 s (M026 355 s, M055 95 s, M047 13 s, M052 7 s) | `make mutants` |
| Top-level tests under Verilator | top_smoke, top_random, top_throughput and top_registers pass | `make test-verilator` |
| Synthesis at 64 MHz, slow corner, default build | 1,295,289 cells, 28.18 mm², clock missed by 5.456 ns on 1,253 of 178,617 endpoints, worst in the clock fit's slope divider (see [syn/README.rst](syn/README.rst)) | `make synth` |
| Synthesis at 64 MHz, slow corner, small build (4 sectors, 512 crystals) | 890,896 cells, 14.90 mm², clock missed by 4.340 ns on 110 of 122,214 endpoints, worst in the clock fit's slope divider | `make synth` |
| CI run (`.ci/run`, clean clone, 8 cores) | 35 min 46 s wall, 253 processor minutes, against an aim of 30 minutes | `make ci` |

## Known issues

See [doc/known_issues.rst](doc/known_issues.rst).
