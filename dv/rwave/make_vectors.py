#!/usr/bin/env python3
"""Writes the R-wave unit test vectors into the folder given as argument.

Each case folder holds stim.txt (ADC code and flags per sample), truth.txt
(true R peaks in samples, with a flag for beats that must be reported)
and, for the filter case, ref.txt with SciPy's output for the same input.
"""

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


def main():
    out = Path(sys.argv[1])
    # filter: noise, hum, spikes and a rail excursion
    codes, _, k, peaks = ecg_synth.make(6, 11, spikes=2.0, hum_mv=0.3, noise_mv=0.05)
    codes[7000:7100] = (1 << 23) - 1
    codes[7100:7150] = -(1 << 23)
    write_case(out / "filter", codes, peaks, k)
    full, band, fb, bb = filter_reference(codes)
    with open(out / "filter" / "ref.txt", "w") as f:
        f.write(f"{fb:.6f} {bb:.6f}\n")
        for i in range(len(codes)):
            b = band[i // DECIMATE] if i % DECIMATE == DECIMATE - 1 else 0.0
            f.write(f"{full[i]:.4f} {b:.4f}\n")

    cases = {
        "basic": dict(seconds=24, seed=21),
        "refractory": dict(seconds=24, seed=22, tall_t=5.0, t_offset=0.17),
        "ectopic": dict(seconds=26, seed=23, ectopic_run=(13.0, 16.5)),
        "gain": dict(seconds=30, seed=24, gain_steps=[(15.0, 0.1)], noise_mv=0.004, hum_mv=0.05),
        "leadoff": dict(seconds=36, seed=25),
    }
    for name, kw in cases.items():
        seconds = kw.pop("seconds")
        seed = kw.pop("seed")
        codes, r, k, peaks = ecg_synth.make(seconds, seed, **kw)
        if name == "refractory":
            # pacing spikes 120 ms after every beat, inside the refractory period
            for t in r:
                s = int((t + 0.12) * ecg_synth.FS)
                if s + 2 < len(codes):
                    codes[s:s + 2] += 100000
        if name == "leadoff":
            codes[16000:18000] = (1 << 23) - 1
        write_case(out / name, codes, peaks, k)

    # lead-offs 55 ms and 150 ms after a beat, whose R-waves must be kept
    codes, _, k, peaks = ecg_synth.make(34, 26)
    for after_s, near_s, rail in ((0.055, 12.0, (1 << 23) - 1), (0.150, 23.0, -(1 << 23))):
        beat = peaks[np.argmin(np.abs(peaks - near_s))]
        start = int(round((beat + after_s) * ecg_synth.FS))
        codes[start:start + 2000] = rail
    write_case(out / "leadoff_beat", codes, peaks, k, before=0)


if __name__ == "__main__":
    main()
