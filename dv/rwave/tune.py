#!/usr/bin/env python3
"""Runs the floating-point detector model on generated ECG and prints detection figures.

usage: tune.py WAVE_SCRIPT SEED [SEED ...]
WAVE_SCRIPT is the verification's waveform generator (dv/ecg/ecg_wave.py), run with its
detect preset, 500 beats per seed and the events of detection run (SEED - 1) % 4 + 1 of
tb_ecg_detect. Beats inside a lead-off and LEADOFF_RECOVER samples after it are not scored.
"""

import subprocess
import sys
import tempfile
from pathlib import Path

import numpy as np

import rwave_model

RAIL_LEVEL = 65536
BEATS = 500


def events(seed, beats=BEATS):
    span = beats * 60.0 / 72.0
    kind = (seed - 1) % 4 + 1
    if kind == 1:
        return ["--step", f"{0.43 * span:.1f}:10"]
    if kind == 2:
        return ["--leadoff", f"{0.36 * span:.1f}:4", "--step", f"{0.62 * span:.1f}:0.1"]
    if kind == 3:
        return ["--tall-t", "0.8", "--step", f"{0.48 * span:.1f}:10"]
    return ["--leadoff", f"{0.29 * span:.1f}:3", "--leadoff", f"{0.72 * span:.1f}:2.5:-",
            "--step", f"{0.53 * span:.1f}:10"]


def run(script, seed):
    with tempfile.TemporaryDirectory() as tmp:
        prefix = str(Path(tmp) / "wave")
        subprocess.run([sys.executable, script, "--out", prefix, "--seed", str(seed), "--beats",
                        str(BEATS), "--preset", "detect"] + events(seed), check=True)
        codes = np.loadtxt(prefix + ".smp", dtype=np.int64)
        truth, blanks = [], []
        for line in open(prefix + ".truth"):
            parts = line.split()
            if parts and parts[0] == "R" and parts[3] != "X":
                truth.append((float(parts[2]), parts[3]))
            elif parts and parts[0] == "L":
                blanks.append((int(parts[1]), int(parts[2]) + rwave_model.LEADOFF_RECOVER))
    rail = (codes >= (1 << 23) - 1 - RAIL_LEVEL) | (codes <= -(1 << 23) + RAIL_LEVEL)
    found, _ = rwave_model.detect(codes, leadoff=rail)
    truth = [(t, k) for t, k in truth if not any(lo <= t < hi for lo, hi in blanks)]
    r_times = np.array([t for t, _ in truth]) / 2000.0
    errors, misses, extra = rwave_model.score(found, r_times)
    kinds = {round(t / 2000.0, 6): k for t, k in truth}
    missed = [kinds.get(round(m, 6), "?") for m in misses]
    return len(truth), errors, misses, missed, extra


def main():
    script = sys.argv[1]
    total = miss_total = extra_total = late_total = 0
    for seed in map(int, sys.argv[2:]):
        n, errors, misses, missed, extra = run(script, seed)
        late = int((np.abs(errors) > 1.0).sum())
        total += n
        miss_total += len(misses)
        extra_total += len(extra)
        late_total += late
        print(f"seed {seed}: beats {n} missed {len(misses)} {missed} false {len(extra)} "
              f"over 1 ms {late} mean {errors.mean():+.3f} ms p99 {np.percentile(np.abs(errors), 99):.3f} ms",
              flush=True)
    print(f"all: beats {total} Se {100 * (1 - miss_total / total):.2f} % "
          f"PP {100 * (total - miss_total) / max(total - miss_total + extra_total, 1):.2f} % "
          f"within 1 ms {100 * (1 - late_total / max(total - miss_total, 1)):.2f} %")


if __name__ == "__main__":
    main()
