#!/usr/bin/env python3
# usage: ecg_score.py --truth PREFIX.truth --det DETECTIONS --t0 LSB --period LSB [options]
# scores R-wave detections against the truth of ecg_wave.py; exits 0 when every target is met
import argparse
import bisect
import sys

import numpy as np

WRAP = 1 << 48
LSB_PER_MS = 250_000_000


def read_truth(path):
    beats, leadoffs = [], []
    with open(path) as f:
        for line in f:
            parts = line.split()
            if not parts or parts[0].startswith("#"):
                continue
            if parts[0] == "R":
                beats.append((int(parts[1]), float(parts[2]), parts[3]))
            elif parts[0] == "L":
                leadoffs.append((int(parts[1]), int(parts[2])))
    return beats, leadoffs


def read_detections(path, t0):
    # each line: R time (scanner LSBs, 48 bits) and the index of the sample last fed
    times, fed = [], []
    with open(path) as f:
        for line in f:
            parts = line.split()
            if not parts or parts[0].startswith("#"):
                continue
            times.append(((int(parts[0]) - t0) % WRAP))
            fed.append(int(parts[1]))
    return times, fed


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--truth", required=True)
    ap.add_argument("--det", required=True)
    ap.add_argument("--t0", type=int, required=True, help="stamp of sample 0, scanner LSBs")
    ap.add_argument("--period", type=float, required=True, help="sample period, scanner LSBs")
    ap.add_argument("--window-ms", type=float, default=75.0)
    ap.add_argument("--leadoff-time", type=int, default=200)
    ap.add_argument("--leadoff-recover", type=int, default=1000)
    ap.add_argument("--latency-ms", type=float, default=160.0)
    ap.add_argument("--fs", type=float, default=2000.0)
    ap.add_argument("--se", type=float, default=99.5)
    ap.add_argument("--pp", type=float, default=99.5)
    ap.add_argument("--within-ms", type=float, default=1.0)
    ap.add_argument("--within-pct", type=float, default=99.0)
    args = ap.parse_args()

    try:
        beats, leadoffs = read_truth(args.truth)
        det_lsb, det_fed = read_detections(args.det, args.t0)
    except (OSError, ValueError, IndexError) as err:
        print("ecg_score: cannot read the inputs: %s" % err)
        return 2
    if not beats:
        print("ecg_score: no beats in %s" % args.truth)
        return 2

    # every time in samples from sample 0
    lsb_per_sample = args.period
    det = [t / lsb_per_sample for t in det_lsb]
    order = np.argsort(det)
    det = [det[i] for i in order]
    det_fed = [det_fed[i] for i in order]
    window = args.window_ms * args.fs / 1000.0

    # the lead is off from the first rail sample until the recovery run ends
    blanked = [(lo, hi + args.leadoff_recover) for lo, hi in leadoffs]

    def in_blank(index):
        return any(lo <= index < hi for lo, hi in blanked)

    def in_leadoff(index):
        return any(lo + args.leadoff_time - 1 <= index < hi + args.leadoff_recover for lo, hi in leadoffs)

    scored = [b for b in beats if b[2] != "X" and not in_blank(b[1])]
    excluded = len(beats) - len(scored)
    used = [False] * len(det)
    matches = []
    misses = []
    for number, index, kind in scored:
        at = bisect.bisect_left(det, index - window)
        best = None
        while at < len(det) and det[at] <= index + window:
            if not used[at] and (best is None or abs(det[at] - index) < abs(det[best] - index)):
                best = at
            at += 1
        if best is None:
            misses.append((number, index, kind))
        else:
            used[best] = True
            matches.append((number, index, kind, best))
    false = [i for i in range(len(det)) if not used[i]]
    during_leadoff = [i for i in false if in_leadoff(det[i])]

    tp, fn, fp = len(matches), len(misses), len(false)
    se = 100.0 * tp / max(tp + fn, 1)
    pp = 100.0 * tp / max(tp + fp, 1)
    errors_ms = np.array([(det[d] - index) * 1000.0 / args.fs for _, index, _, d in matches])
    latency_ms = np.array([(det_fed[d] - index) * 1000.0 / args.fs for _, index, _, d in matches])
    within = 100.0 * np.mean(np.abs(errors_ms) <= args.within_ms) if tp else 0.0
    late = [(number, latency_ms[k]) for k, (number, _, _, _) in enumerate(matches)
            if latency_ms[k] > args.latency_ms]

    kinds = {}
    for _, _, kind in scored:
        kinds[kind] = kinds.get(kind, 0) + 1
    missed_kinds = {}
    for _, _, kind in misses:
        missed_kinds[kind] = missed_kinds.get(kind, 0) + 1

    def nearest(index):
        if not det:
            return "none"
        at = bisect.bisect_left(det, index)
        near = min((i for i in (at - 1, at) if 0 <= i < len(det)), key=lambda i: abs(det[i] - index))
        return "%+.1f ms" % ((det[near] - index) * 1000.0 / args.fs)

    print("beats %d scored (%s), %d excluded by lead-off, detections %d, window +-%.0f ms"
          % (len(scored), " ".join("%s %d" % kv for kv in sorted(kinds.items())), excluded,
             len(det), args.window_ms))
    print("TP %d FN %d FP %d (%d during lead-off)" % (tp, fn, fp, len(during_leadoff)))
    print("sensitivity %.3f %% (target %.1f), positive predictivity %.3f %% (target %.1f)"
          % (se, args.se, pp, args.pp))
    if tp:
        pct = np.percentile(np.abs(errors_ms), [50, 90, 99, 100])
        print("R time error ms: mean %+.4f sd %.4f |err| p50 %.4f p90 %.4f p99 %.4f max %.4f"
              % (errors_ms.mean(), errors_ms.std(), *pct))
        edges = [0.0, 0.1, 0.25, 0.5, 1.0, 2.0, 5.0, 1e9]
        hist = np.histogram(np.abs(errors_ms), bins=edges)[0]
        print("|err| ms histogram: " + " ".join(
            "%s-%s:%d" % (edges[i], "inf" if edges[i + 1] > 1e8 else edges[i + 1], hist[i])
            for i in range(len(hist))))
        print("within %.1f ms: %.3f %% of matched beats (target %.1f)" % (args.within_ms, within, args.within_pct))
        print("latency ms (last sample fed at the report): p50 %.1f max %.1f (limit %.0f)"
              % (np.percentile(latency_ms, 50), latency_ms.max(), args.latency_ms))
        worst = sorted(range(tp), key=lambda k: -abs(errors_ms[k]))
        for k in worst:
            if abs(errors_ms[k]) <= args.within_ms:
                break
            number, index, kind, _ = matches[k]
            print("  late or early: beat %d at %.4f s (%s) error %+.3f ms"
                  % (number, index / args.fs, kind, errors_ms[k]))
    print("missed by kind: " + (" ".join("%s %d" % kv for kv in sorted(missed_kinds.items())) or "none"))
    for number, index, kind in misses:
        print("  miss: beat %d at %.4f s (%s), nearest detection %s" % (number, index / args.fs, kind, nearest(index)))
    beat_index = [b[1] for b in scored]
    for i in false:
        at = bisect.bisect_left(beat_index, det[i])
        near = [j for j in (at - 1, at) if 0 <= j < len(scored)]
        text = "none"
        if near:
            j = min(near, key=lambda j: abs(beat_index[j] - det[i]))
            text = "beat %d (%s) at %+.1f ms" % (scored[j][0], scored[j][2], (det[i] - beat_index[j]) * 1000.0 / args.fs)
        what = "false during lead-off" if i in during_leadoff else "false"
        print("  %s: detection at %.4f s, nearest true beat %s" % (what, det[i] / args.fs, text))
    for number, value in late:
        print("  late report: beat %d, %.1f ms after its peak" % (number, value))

    ok = se >= args.se and pp >= args.pp and within >= args.within_pct and not late and tp > 0
    print("ecg_score: %s" % ("targets met" if ok else "targets NOT met"))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
