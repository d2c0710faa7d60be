#!/usr/bin/env python3
# usage: clockfit_ref.py --arrivals FILE --fitted FILE [--window 4096] [--time-tol LSB] [--period-tol UNITS]
# arrivals: "run index arrival" per timed sample; fitted: "run index stamp period" as the design gave them
# (scanner LSBs, period with 16 fraction bits); exits 0 when every fitted value is within the tolerance
import argparse
import sys

import numpy as np

WRAP = 1 << 48


def read_rows(path, columns):
    rows = []
    with open(path) as f:
        for line in f:
            parts = line.split()
            if not parts or parts[0].startswith("#"):
                continue
            if len(parts) != columns:
                raise ValueError("%s: bad line %r" % (path, line.strip()))
            rows.append(tuple(int(p) for p in parts))
    return rows


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--arrivals", required=True)
    ap.add_argument("--fitted", required=True)
    ap.add_argument("--window", type=int, default=4096)
    ap.add_argument("--time-tol", type=float, default=2.0, help="scanner LSBs")
    ap.add_argument("--period-tol", type=float, default=2.0, help="units of 2^-16 scanner LSB")
    ap.add_argument("--min-samples", type=int, default=20000)
    args = ap.parse_args()

    try:
        arrivals = read_rows(args.arrivals, 3)
        fitted = read_rows(args.fitted, 4)
    except (OSError, ValueError) as err:
        print("clockfit_ref: %s" % err)
        return 2
    if not fitted:
        print("clockfit_ref: no fitted samples")
        return 2

    runs = {}
    for run, index, arrival in arrivals:
        runs.setdefault(run, []).append((index, arrival))
    timed = {}
    for run, rows in runs.items():
        rows.sort()
        base = rows[0][1]
        index = np.array([r[0] for r in rows], dtype=np.int64)
        # unwrap against the run's first arrival
        offset = np.array([(r[1] - base) % WRAP for r in rows], dtype=np.float64)
        timed[run] = (index, offset, base)

    worst_time = 0.0
    worst_period = 0.0
    bad = []
    checked = 0
    for run, index, stamp, period in fitted:
        if run not in timed:
            bad.append("run %d sample %d: no arrivals for the run" % (run, index))
            continue
        idx, off, base = timed[run]
        count = int(np.searchsorted(idx, index, side="right"))
        if count == 0:
            bad.append("run %d sample %d: fitted before any arrival" % (run, index))
            continue
        lo = max(0, count - args.window)
        x = idx[lo:count]
        y = off[lo:count]
        got = ((stamp - base) % WRAP)
        if got >= WRAP // 2:
            got -= WRAP
        if count == 1:
            # the first timed sample leaves with its own arrival time
            expect_time = y[0] + (0.0 if index == x[0] else np.nan)
            expect_period = None
        else:
            # least squares on centred data, so float64 keeps well below one LSB
            xc = x[-1]
            slope, intercept = np.polyfit((x - xc).astype(np.float64), y - y[-1], 1)
            expect_time = y[-1] + intercept + slope * (index - xc)
            expect_period = slope * 65536.0
        checked += 1
        error = got - expect_time
        if not np.isfinite(error) or abs(error) > args.time_tol:
            bad.append("run %d sample %d: fitted time %+.3f LSB from the least-squares line (%d points)"
                       % (run, index, error, len(x)))
        worst_time = max(worst_time, abs(error)) if np.isfinite(error) else float("inf")
        if expect_period is not None:
            perr = period - expect_period
            worst_period = max(worst_period, abs(perr))
            if abs(perr) > args.period_tol:
                bad.append("run %d sample %d: fitted period %+.3f units from the slope" % (run, index, perr))

    print("clock fit: %d fitted samples over %d runs, %d timed samples" % (checked, len(timed), len(arrivals)))
    print("largest error: time %.3f LSB (tolerance %.1f), period %.3f units of 2^-16 LSB (tolerance %.1f)"
          % (worst_time, args.time_tol, worst_period, args.period_tol))
    for line in bad[:30]:
        print("  " + line)
    if len(bad) > 30:
        print("  ... %d more" % (len(bad) - 30))
    if checked < args.min_samples:
        print("clockfit_ref: only %d samples checked, %d needed" % (checked, args.min_samples))
        return 1
    print("clockfit_ref: %s" % ("within tolerance" if not bad else "%d samples out of tolerance" % len(bad)))
    return 0 if not bad else 1


if __name__ == "__main__":
    sys.exit(main())
