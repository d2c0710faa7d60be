#!/usr/bin/env python3
# usage: ref_selftest.py OUTDIR
# checks the ECG references against independent calculations, and that each one fails on a bad input
import bisect
import os
import subprocess
import sys
from fractions import Fraction

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
WRAP = 1 << 48
failures = []


def expect(ok, what):
    print("%s: %s" % ("ok" if ok else "FAILED", what))
    if not ok:
        failures.append(what)


def run(script, *args):
    result = subprocess.run([sys.executable, os.path.join(HERE, script)] + [str(a) for a in args],
                            capture_output=True, text=True)
    return result.returncode, result.stdout


def write_rows(path, rows):
    with open(path, "w") as f:
        for row in rows:
            f.write(" ".join(str(v) for v in row) + "\n")


def half_up(value):
    return int((value + Fraction(1, 2)) // 1)


def exact_fits(times, indices, window):
    # the fixed-point line of the specification, from prefix sums of absolute indices and times
    unwrapped = []
    for j, k in enumerate(indices):
        unwrapped.append(times[k] if j == 0 else unwrapped[-1] + (times[k] - times[indices[j - 1]]) % WRAP)
    prefix = [(0, 0, 0, 0)]
    for k, y in zip(indices, unwrapped):
        sx, sxx, sy, sxy = prefix[-1]
        prefix.append((sx + k, sxx + k * k, sy + y, sxy + k * y))
    fits = []
    last_line = None
    for i in range(indices[-1] + 1):
        count = bisect.bisect_right(indices, i)
        if count and indices[count - 1] == i:
            lo = max(count - window, bisect.bisect_right(indices, i - 8192))
            n = count - lo
            if n == 1:
                fits.append((i, times[i], 0))
                continue
            sx, sxx, sy, sxy = (hi_v - lo_v for hi_v, lo_v in zip(prefix[count], prefix[lo]))
            y_n = unwrapped[count - 1]
            slope = Fraction(n * sxy - sx * sy, n * sxx - sx * sx)
            period = half_up(slope * 65536)
            a = 65536 * (sy - n * y_n) - period * (sx - n * i)
            last_line = (i, 65536 * y_n + half_up(Fraction(a, n)), period)
        if last_line is None:
            continue
        n_index, y_fixed, period = last_line
        fits.append((i, half_up(Fraction(y_fixed + (i - n_index) * period, 65536)) % WRAP, period))
    return fits


def clockfit_case(outdir):
    rng = np.random.default_rng(7)
    count = 9000
    window = 4096
    period = 531250.0 * (1 + 190e-6)
    start = WRAP - 2_000_000_000
    times = {}
    for i in range(count):
        drift = 1.0 + 0.5e-6 * i / 1000.0
        times[i] = int(start + i * period * drift + rng.uniform(-4000, 4000)) % WRAP
    gap = set(range(3000, 3025)) | {6100}
    indices = [i for i in range(count) if i not in gap]
    arrivals = [(0, i, times[i]) for i in indices]
    fitted = [(0, i, s, p) for i, s, p in exact_fits(times, indices, window)]
    write_rows(os.path.join(outdir, "cf_arrivals.txt"), arrivals)
    write_rows(os.path.join(outdir, "cf_fitted.txt"), fitted)
    rc, out = run("clockfit_ref.py", "--arrivals", os.path.join(outdir, "cf_arrivals.txt"),
                  "--fitted", os.path.join(outdir, "cf_fitted.txt"), "--min-samples", count)
    expect(rc == 0, "clockfit_ref.py agrees with exact rational fits (%s)" % out.strip().splitlines()[1])
    bad = list(fitted)
    run_, i, stamp, period_fx = bad[7000]
    bad[7000] = (run_, i, (stamp + 4) % WRAP, period_fx)
    write_rows(os.path.join(outdir, "cf_bad.txt"), bad)
    rc, _ = run("clockfit_ref.py", "--arrivals", os.path.join(outdir, "cf_arrivals.txt"),
                "--fitted", os.path.join(outdir, "cf_bad.txt"), "--min-samples", count)
    expect(rc == 1, "clockfit_ref.py rejects a fitted time 4 LSB off")
    bad = list(fitted)
    for row in range(5000, 5003):
        run_, i, stamp, period_fx = bad[row]
        bad[row] = (run_, i, (stamp + 1) % WRAP, period_fx)
    write_rows(os.path.join(outdir, "cf_bad1.txt"), bad)
    rc, out = run("clockfit_ref.py", "--arrivals", os.path.join(outdir, "cf_arrivals.txt"),
                  "--fitted", os.path.join(outdir, "cf_bad1.txt"), "--min-samples", count, "--no-exact")
    expect(rc == 1 and out.count("from the least-squares line") >= 1,
           "the least-squares bound alone rejects fitted times 1 LSB off")
    rc, _ = run("clockfit_ref.py", "--arrivals", os.path.join(outdir, "cf_arrivals.txt"),
                "--fitted", os.path.join(outdir, "cf_fitted.txt"), "--min-samples", count + 1)
    expect(rc == 1, "clockfit_ref.py rejects too few samples")


def wave_and_score_case(outdir):
    prefix = os.path.join(outdir, "wave")
    rc, _ = run("ecg_wave.py", "--out", prefix, "--seed", 5, "--beats", 120, "--preset", "detect",
                "--leadoff", "40:3", "--step", "60:10")
    expect(rc == 0, "ecg_wave.py runs with every impairment")
    if rc != 0:
        return
    samples = np.loadtxt(prefix + ".smp")
    beats = []
    leadoffs = []
    with open(prefix + ".truth") as f:
        for line in f:
            parts = line.split()
            if parts and parts[0] == "R":
                beats.append((int(parts[1]), float(parts[2]), parts[3]))
            elif parts and parts[0] == "L":
                leadoffs.append((int(parts[1]), int(parts[2])))
    expect(len(beats) == 120, "truth lists every beat (%d)" % len(beats))
    expect(all(-(1 << 23) <= v < (1 << 23) for v in (samples.min(), samples.max())), "codes in 24 bits")
    expect(len(leadoffs) == 1 and all(abs(samples[i]) > (1 << 23) - 65536 for i in range(*leadoffs[0])),
           "lead-off stretch at a rail")

    # the clean waveform peaks where the truth says
    clean = os.path.join(outdir, "clean")
    rc, _ = run("ecg_wave.py", "--out", clean, "--seed", 5, "--beats", 60, "--ectopic", 0.1, "--paced", 0.1)
    clean_samples = np.loadtxt(clean + ".smp")
    offsets = []
    with open(clean + ".truth") as f:
        for line in f:
            parts = line.split()
            if parts and parts[0] == "R":
                index = float(parts[2])
                near = int(round(index))
                seg = clean_samples[near - 6:near + 7]
                peak = near - 6 + int(np.argmax(seg))
                # parabola through the largest sample and its neighbours
                a, b, c = clean_samples[peak - 1:peak + 2]
                offset = abs(peak + 0.5 * (a - c) / (a - 2 * b + c) - index)
                # the recharge tail of a pacing spike tilts a paced beat's peak a little
                offsets.append(offset if parts[3] != "P" else offset / 2)
    offsets = np.array(offsets)
    expect(rc == 0 and offsets.max() < 0.25,
           "clean peaks within a quarter sample of the truth, half a sample when paced (%.3f)" % offsets.max())

    # oracle detections score 100 %, and dropping some fails the targets
    t0 = WRAP - 10 ** 13
    period = 125_000_000.0 * (1 - 50e-6)
    recover = 1000
    rows = []
    for number, index, kind in beats:
        if kind == "X" or any(lo <= index < hi + recover for lo, hi in leadoffs):
            continue
        rows.append(((t0 + int(round(index * period))) % WRAP, int(index) + 200))
    write_rows(prefix + ".oracle", rows)
    args = ["--truth", prefix + ".truth", "--t0", t0, "--period", "%.3f" % period]
    rc, out = run("ecg_score.py", "--det", prefix + ".oracle", *args)
    expect(rc == 0 and "TP %d FN 0 FP 0" % len(rows) in out, "ecg_score.py passes oracle detections")
    write_rows(prefix + ".fewer", rows[::2] + [(t + 5 * 10 ** 10, f) for t, f in rows[1::40]])
    rc, out = run("ecg_score.py", "--det", prefix + ".fewer", *args)
    expect(rc == 1 and "miss: beat" in out and "false:" in out, "ecg_score.py fails and lists misses")
    late = [((t + 600_000_000) % WRAP, f) for t, f in rows]
    write_rows(prefix + ".late", late)
    rc, out = run("ecg_score.py", "--det", prefix + ".late", *args)
    expect(rc == 1 and "within 1.0 ms: 0.000" in out, "ecg_score.py fails R times 2.4 ms late")


def main():
    outdir = sys.argv[1] if len(sys.argv) > 1 else "build/ecg/selftest"
    os.makedirs(outdir, exist_ok=True)
    clockfit_case(outdir)
    wave_and_score_case(outdir)
    print("ref_selftest: %s" % ("all checks passed" if not failures else "%d failed" % len(failures)))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
