#!/usr/bin/env python3
# usage: clockfit_ref.py --arrivals FILE --fitted FILE [--min-samples N]
# arrivals: "run index arrival" per timed sample; fitted: "run index stamp period" as the design gave
# them (scanner LSBs, period with 16 fraction bits). Each fitted value is compared with NumPy's
# least-squares line of the sample's window, within the error bound of the specification, and with
# the exact fixed-point values that the specification defines. Exits 0 when every sample agrees.
import argparse
import sys

import numpy as np

WRAP = 1 << 48
FIT_WINDOW = 4096
FIT_SPAN = 8192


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


def floor_div(a, b):
    return a // b


class Run:
    def __init__(self, rows):
        rows.sort()
        self.index = [r[0] for r in rows]
        self.base = rows[0][1]
        # unwrapped against the previous timed sample
        self.time = []
        last = None
        for _, arrival in rows:
            if last is None:
                value = arrival
            else:
                step = (arrival - last[1]) % WRAP
                value = last[0] + step
            self.time.append(value)
            last = (value, arrival)
        self.lines = {}
        self.index_array = np.array(self.index, dtype=np.int64)
        self.time_array = np.array(self.time, dtype=np.int64)

    def window(self, n):
        # timed samples at or before n, above n - FIT_SPAN, at most FIT_WINDOW of them
        import bisect
        hi = bisect.bisect_right(self.index, n)
        lo = max(bisect.bisect_right(self.index, n - FIT_SPAN), hi - FIT_WINDOW)
        return lo, hi

    def line(self, n):
        # exact line of the specification and the float least-squares line, for timed sample n
        if n in self.lines:
            return self.lines[n]
        lo, hi = self.window(n)
        count = hi - lo
        if count < 2:
            self.lines[n] = None
            return None
        # index terms around n, so every sum is exact in 64 bits
        u = self.index_array[lo:hi] - n
        y_n = self.time[hi - 1]
        v = self.time_array[lo:hi] - y_n
        su = int(u.sum())
        suu = int((u * u).sum())
        sv = int(v.sum())
        suv = int((u * v).sum())
        dxx = count * suu - su * su
        dxy = count * suv - su * sv
        period = 0 if dxy < 0 else floor_div((1 << 17) * dxy + dxx, 2 * dxx)
        period = min(period, (1 << 48) - 1)
        a = (1 << 16) * sv - period * su
        y_fixed = (1 << 16) * y_n + floor_div(2 * a + count, 2 * count)
        # float least squares on the same centred data
        slope, intercept = np.polyfit(u.astype(np.float64), v.astype(np.float64), 1)
        mean_x = su / count
        self.lines[n] = (y_fixed, period, y_n, slope, intercept, mean_x)
        return self.lines[n]


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--arrivals", required=True)
    ap.add_argument("--fitted", required=True)
    ap.add_argument("--min-samples", type=int, default=20000)
    ap.add_argument("--no-exact", action="store_true", help="skip the fixed-point comparison")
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

    grouped = {}
    for run, index, arrival in arrivals:
        grouped.setdefault(run, []).append((index, arrival))
    runs = {run: Run(rows) for run, rows in grouped.items()}

    import bisect
    worst_bound = 0.0
    worst_period = 0.0
    exact_bad = 0
    bad = []
    checked = 0
    for run, k, stamp, period in fitted:
        state = runs.get(run)
        if state is None:
            bad.append("run %d sample %d: no arrivals for the run" % (run, k))
            continue
        at = bisect.bisect_right(state.index, k)
        timed = at > 0 and state.index[at - 1] == k
        n = None
        if timed:
            n = k if state.line(k) is not None else None
        else:
            # the latest timed sample that had a fit
            for j in range(at - 1, -1, -1):
                if state.line(state.index[j]) is not None:
                    n = state.index[j]
                    break
        if n is None:
            if not timed:
                # before the first fit an untimed sample carries its deadline, not seen here
                continue
            checked += 1
            if stamp != state.time[at - 1] % WRAP or period != 0:
                bad.append("run %d sample %d: window of one, stamp %d period %d, arrival %d"
                           % (run, k, stamp, period, state.time[at - 1] % WRAP))
            continue
        checked += 1
        y_fixed, p_fixed, y_n, slope, intercept, mean_x = state.line(n)
        expect_stamp = floor_div(y_fixed + (k - n) * p_fixed + (1 << 15), 1 << 16) % WRAP
        if not args.no_exact and (stamp != expect_stamp or period != p_fixed):
            exact_bad += 1
            bad.append("run %d sample %d: stamp %d period %d, fixed-point rule gives %d and %d"
                       % (run, k, stamp, period, expect_stamp, p_fixed))
        # against the real-valued line of the window of n
        offset = (stamp - y_n) % WRAP
        if offset >= WRAP // 2:
            offset -= WRAP
        error = offset - (intercept + slope * (k - n))
        # a margin for the float fit itself
        bound = 0.5 + (abs(mean_x) + 1 + (k - n)) / 2.0 ** 17 + 1e-4
        worst_bound = max(worst_bound, abs(error) / bound)
        if abs(error) > bound:
            bad.append("run %d sample %d: stamp %+.4f LSB from the least-squares line, bound %.4f"
                       % (run, k, error, bound))
        perr = period - slope * 65536.0
        worst_period = max(worst_period, abs(perr))
        if abs(perr) > 0.5 + 1e-4:
            bad.append("run %d sample %d: period %+.4f units of 2^-16 LSB from the slope" % (run, k, perr))

    print("clock fit: %d fitted samples over %d runs, %d timed samples" % (checked, len(runs), len(arrivals)))
    print("largest stamp error %.3f of the bound, largest period error %.4f units of 2^-16 LSB (bound 0.5),"
          " %d differ from the fixed-point rule" % (worst_bound, worst_period, exact_bad))
    for line in bad[:30]:
        print("  " + line)
    if len(bad) > 30:
        print("  ... %d more" % (len(bad) - 30))
    if checked < args.min_samples:
        print("clockfit_ref: only %d samples checked, %d needed" % (checked, args.min_samples))
        return 1
    print("clockfit_ref: %s" % ("within the bound" if not bad else "%d disagreements" % len(bad)))
    return 0 if not bad else 1


if __name__ == "__main__":
    sys.exit(main())
