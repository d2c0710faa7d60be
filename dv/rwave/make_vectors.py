#!/usr/bin/env python3
"""Writes the R-wave unit test vectors of dv/tests/cases/rwave_cases.json into the
folder given as argument.

Each case folder holds stim.txt (ADC code and flags per sample), truth.txt
(true R peaks in samples, with a flag for beats that must be reported)
and, for the filter case, ref.txt with SciPy's output for the same input.
"""

import json
import sys
from pathlib import Path

import numpy as np
from scipy import signal

import ecg_synth
from rwave_design import BP_TAPS, COEF_FRAC, DECIMATE, design_fixed

SETTLE = 640
LEARN_SPAN = 4 * 150
LEADOFF_LEVEL = 65536
LEADOFF_TIME = 200
LEADOFF_RECOVER = 1000
HUM_50 = 40
HUM_60 = 33
# beats closer than this to a blind stretch need not be reported
MARGIN = 400


def leadoff_flags(codes):
    high = (1 << 23) - 1 - LEADOFF_LEVEL
    low = -(1 << 23) + LEADOFF_LEVEL
    rail = (codes >= high) | (codes <= low)
    flags = np.zeros(len(codes), bool)
    off, run = False, 0
    for i, r in enumerate(rail):
        if not off:
            run = run + 1 if r else 0
            if run == LEADOFF_TIME:
                off, run = True, 0
        else:
            run = run + 1 if not r else 0
            if run == LEADOFF_RECOVER:
                off, run = False, 0
        flags[i] = off
    return rail, flags


def blind_spans(rail, flags, before):
    """Sample spans in which the detector is not required to report beats: the start, and
    each stretch of rails and lead-off from `before` samples ahead of it."""
    spans = [(0, SETTLE + LEARN_SPAN + MARGIN)]
    off = (rail | flags).astype(int)
    starts = np.flatnonzero(np.diff(np.concatenate([[0], off])) == 1)
    ends = np.flatnonzero(np.diff(np.concatenate([off, [0]])) == -1)
    for first, last in zip(starts, ends):
        spans.append((first - before, last + SETTLE + MARGIN))
    return spans


def held(codes):
    """The filters' input: each rail sample replaced by the last one off the rails."""
    rail, _ = leadoff_flags(codes)
    index = np.where(rail, -1, np.arange(len(codes)))
    last = np.maximum.accumulate(index)
    return np.where(last >= 0, codes[np.maximum(last, 0)], 0)


def write_case(folder, codes, r_times, kinds, missing=None, before=MARGIN):
    folder.mkdir(parents=True, exist_ok=True)
    rail, flags = leadoff_flags(codes)
    if missing is None:
        missing = np.zeros(len(codes), bool)
    with open(folder / "stim.txt", "w") as f:
        f.write(f"{len(codes)}\n")
        for c, m, l in zip(codes, missing, flags):
            f.write(f"{int(c) & 0xFFFFFF:06x} {int(m) | (int(l) << 1)}\n")
    spans = blind_spans(rail, flags, before)
    with open(folder / "truth.txt", "w") as f:
        f.write(f"{len(r_times)}\n")
        for r, k in zip(r_times, kinds):
            pos = r * ecg_synth.FS
            required = not any(a <= pos <= b for a, b in spans)
            f.write(f"{pos:.4f} {int(required)} {k}\n")


def filter_reference(codes):
    """SciPy reference of the filter chain and the bound of each output."""
    aa, bp = design_fixed()
    median = signal.medfilt(np.concatenate([np.zeros(8), held(codes)]).astype(float), 9)[4:-4]
    # the design saturates each stage's output to 24 bits
    aa_out = np.clip(signal.lfilter(aa / (1 << COEF_FRAC), [1.0], median), -(1 << 23), (1 << 23) - 1)
    boxes = signal.lfilter(np.ones(HUM_50), [1.0], aa_out)
    boxes = signal.lfilter(np.ones(HUM_60), [1.0], boxes)
    full = boxes
    decimated = aa_out[DECIMATE - 1::DECIMATE]
    band = np.clip(signal.lfilter(bp / (1 << COEF_FRAC), [1.0], decimated), -(1 << 23), (1 << 23) - 1)
    # the design rounds each anti-alias and band-pass output once; the hum sums are exact
    full_bound = 0.5 * HUM_50 * HUM_60 + 1e-6
    band_bound = 0.5 * np.abs(bp).sum() / (1 << COEF_FRAC) + 0.5 + 1e-6
    return full, band, full_bound, band_bound


RAIL = {"high": (1 << 23) - 1, "low": -(1 << 23)}
CASES = Path(__file__).resolve().parents[1] / "tests" / "cases" / "rwave_cases.json"


def build_case(out, name, case):
    codes, r, k, peaks = ecg_synth.make(**case["wave"])
    for first, last, rail in case.get("rails", []):
        codes[first:last] = RAIL[rail]
    pacing = case.get("pacing")
    if pacing:
        for t in r:
            s = int((t + pacing["after_s"]) * ecg_synth.FS)
            if s + pacing["samples"] < len(codes):
                codes[s:s + pacing["samples"]] += pacing["codes"]
    for after_s, near_s, length, rail in case.get("rails_after_beat", []):
        beat = peaks[np.argmin(np.abs(peaks - near_s))]
        start = int(round((beat + after_s) * ecg_synth.FS))
        codes[start:start + length] = RAIL[rail]
    write_case(out / name, codes, peaks, k, before=case.get("before", MARGIN))
    if case.get("reference"):
        full, band, fb, bb = filter_reference(codes)
        with open(out / name / "ref.txt", "w") as f:
            f.write(f"{fb:.6f} {bb:.6f}\n")
            for i in range(len(codes)):
                b = band[i // DECIMATE] if i % DECIMATE == DECIMATE - 1 else 0.0
                f.write(f"{full[i]:.4f} {b:.4f}\n")


def main():
    out = Path(sys.argv[1])
    with open(CASES) as f:
        cases = json.load(f)
    for name, case in cases.items():
        build_case(out, name, case)


if __name__ == "__main__":
    main()
