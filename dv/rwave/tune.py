#!/usr/bin/env python3
"""Runs the floating-point detector model on generated ECG and prints detection figures.

usage: tune.py WAVE_SCRIPT SEED [SEED ...]
WAVE_SCRIPT is the verification's waveform generator (dv/ecg/ecg_wave.py), run with
its detect preset and 500 beats per seed.
"""

import subprocess
import sys
import tempfile
from pathlib import Path

import numpy as np

import rwave_model


def run(script, seed, beats=500):
    with tempfile.TemporaryDirectory() as tmp:
        prefix = str(Path(tmp) / "wave")
        subprocess.run([sys.executable, script, "--out", prefix, "--seed", str(seed), "--beats",
                        str(beats), "--preset", "detect"], check=True)
        codes = np.loadtxt(prefix + ".smp", dtype=np.int64)
        truth = []
        for line in open(prefix + ".truth"):
            parts = line.split()
            if parts and parts[0] == "R":
                truth.append((float(parts[2]), parts[3]))
    found, _ = rwave_model.detect(codes)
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
