"""Floating-point model of the R-wave detector rules, used for tuning.

It follows the detector's rules (bootstrap, template, metric, threshold,
refractory, peak search, parabolic refinement) in floating point and on sample
indices, so its R positions are in samples of the 2 kSPS input.
"""

import numpy as np

from rwave_design import AA_TAPS, BP_TAPS, design_fixed

TAPS = 64
PEAK_TAP = 40
SEARCH_HOLD = 8
LINE = TAPS + SEARCH_HOLD
LEAD = TAPS - 1 - PEAK_TAP          # band samples from the candidate to its metric
MEDIAN = 9
AA_DELAY = (AA_TAPS - 1) // 2 + MEDIAN // 2
BP_DELAY = (BP_TAPS - 1) // 2
CAND_LAG = 4 * (LEAD + BP_DELAY) + AA_DELAY   # input samples from the candidate's R
DECL_LAG = 4 * (SEARCH_HOLD + LEAD + BP_DELAY)  # full-rate samples at declaration
HUM_50 = 40
HUM_60 = 33
HUM_DELAY = (HUM_50 - 1 + HUM_60 - 1) / 2
REF_LAG = DECL_LAG - int(HUM_DELAY)    # window centre in the refinement signal
HALF = 5
WINDOW = 2 * HALF + 1
ENERGY_GATE = 64
LEAD_FLOOR = 8
TALL = 0.75
TALL_FAR = 0.5
STRONG = 0.875
SLOPE_SPAN = 192
LEVEL_SHIFT = 12
DECAY_SPAN = 500
BACKUP = True
SETTLE = 640
DRAIN = CAND_LAG + 4 * SEARCH_HOLD
LEADOFF_TIME = 200
LEADOFF_RECOVER = 1000
LEARN_SPAN = 150
AMPLITUDE_START = 3000.0
LEARN_BEATS = 8


def sat24(v):
    return np.clip(v, -(1 << 23), (1 << 23) - 1)


def median(codes):
    w = MEDIAN
    padded = np.concatenate([np.zeros(w - 1, np.int64), codes])
    stack = np.stack([padded[w - 1 - k:len(padded) - k] for k in range(w)])
    return np.sort(stack, axis=0)[w // 2]


def hold_rails(codes, rail):
    """Each rail sample replaced by the last sample off the rails (zero before the first)."""
    if rail is None:
        return codes
    index = np.where(rail, -1, np.arange(len(codes)))
    last = np.maximum.accumulate(index)
    return np.where(last >= 0, codes[np.maximum(last, 0)], 0)


def ready_flags(rail):
    """Per sample: whether the band record of that sample is judged, and the samples at
    which the lead comes back."""
    n = len(rail)
    ready = np.zeros(n, bool)
    recoveries = []
    quiet = drain = run = 0
    off = False
    for i in range(n):
        if rail[i] and quiet == SETTLE and not off and drain == 0:
            drain = DRAIN
        elif drain:
            drain -= 1
        quiet = 0 if rail[i] else min(quiet + 1, SETTLE)
        was_off = off
        if not off:
            run = run + 1 if rail[i] else 0
            if run == LEADOFF_TIME:
                off, run = True, 0
        else:
            run = run + 1 if not rail[i] else 0
            if run == LEADOFF_RECOVER:
                off, run = False, 0
        if was_off and not off:
            recoveries.append(i)
        ready[i] = not off and (quiet == SETTLE or drain > 0)
    return ready, recoveries


def filters(codes, rail=None):
    aa, bp = design_fixed()
    full = sat24((np.convolve(median(hold_rails(codes, rail)), aa)[:len(codes)] + (1 << 16)) >> 17)
    dec = full[3::4]
    band = sat24((np.convolve(dec, bp)[:len(dec)] + (1 << 16)) >> 17)
    return full, band


def detect(codes, refractory_s=0.2, threshold=0.5, adapt=160 / 256, learn=128 / 256,
           leadoff=None, stats=None):
    full, band = filters(codes, leadoff)
    if leadoff is None:
        leadoff = np.zeros(len(codes), bool)
    ready, recoveries = ready_flags(leadoff)
    recoveries = set(recoveries)
    ref = np.convolve(np.convolve(full, np.ones(HUM_50)), np.ones(HUM_60))[:len(full)]
    refr = refractory_s * 2000
    padded = np.concatenate([np.zeros(LINE), band])
    amp = AMPLITUDE_START
    learned = 0
    pol = 0
    acc = np.zeros(TAPS)
    template = None
    t_energy = 0.0
    peak_metric = 0.0
    cand = None
    last_r = -1e9
    energy_ref = 0.0
    quiet_span = 0
    armed = False
    learn_count = 0
    out = []
    metrics = []
    for d in range(len(band)):
        n = 4 * d + 3
        line = padded[d + LINE:d:-1]
        if recoveries.intersection(range(n - 3, n + 1)):
            last_r = max(recoveries.intersection(range(n - 3, n + 1))) - refr
        if not ready[n]:
            cand = None
            continue
        if learn_count < LEARN_SPAN:
            learn_count += 1
            amp = max(amp, abs(line[LEAD]))
            continue
        quiet_span += 1
        if quiet_span >= DECAY_SPAN:
            quiet_span = 0
            energy_ref /= 2
            amp /= 2
        cand_index = n - CAND_LAG
        free = cand_index >= last_r + refr
        guard_free = cand_index >= last_r + 2 * refr
        if template is None:
            value = max(line[LEAD], 0)
            level = learn * amp
            sign = 1 if line[LEAD] >= 0 else -1
        else:
            x = line[TAPS - 1::-1]
            c = float(np.dot(template, x))
            e = float(np.dot(x, x))
            gate = e * ENERGY_GATE >= energy_ref and line[LEAD] * LEAD_FLOOR >= amp
            metric = c * c / (e * t_energy) if c > 0 else 0.0
            value = metric if gate or metric >= STRONG else 0.0
            level = max(threshold, adapt * peak_metric)
            sign = pol
            metrics.append((d, value))
        energy = float(np.dot(line[:TAPS], line[:TAPS]))
        if template is not None:
            above = value >= level
            big = BACKUP and line[LEAD] > 0 and line[LEAD] >= (TALL_FAR if guard_free else TALL) * amp
            if cand is None:
                if free and (above or big) and (guard_free or big):
                    cand = [d, value if above else 0.0, sign, energy, 'n' if above else 'a', line[LEAD]]
            elif cand[4] == 'n' and above and value > cand[1]:
                cand = [d, value, sign, energy, 'n', line[LEAD]]
            elif cand[4] == 'a' and (above or line[LEAD] > cand[5]):
                cand = [d, value if above else 0.0, sign, energy, 'n' if above else 'a', line[LEAD]]
        elif cand is None and value < level:
            armed = True
        elif cand is None and not armed:
            pass
        elif cand is None:
            if free and value >= level:
                cand = [d, value, sign, energy]
        elif value > cand[1]:
            cand = [d, value, sign, energy]
        amp = max(amp, line[LEAD])
        if cand is not None and d == cand[0] + SEARCH_HOLD:
            _, value, sign, e_peak = cand[:4]
            quiet_span = 0
            kind = cand[4] if len(cand) > 4 else 'b'
            zpk = cand[5] if len(cand) > 5 else value
            cand = None
            energy_ref = e_peak if energy_ref == 0 else 0.75 * energy_ref + 0.25 * e_peak
            win = sign * ref[n - REF_LAG - HALF:n - REF_LAG + HALF + 1][::-1]
            # a linear baseline through the far points is taken out before the search
            if SLOPE_SPAN:
                centre = n - REF_LAG
                rise = sign * (ref[centre + SLOPE_SPAN] - ref[centre - SLOPE_SPAN])
                win = np.floor((2 * SLOPE_SPAN * win + rise * np.arange(WINDOW)) / (1 << LEVEL_SHIFT))
            j = 1 + int(np.argmax(win[1:WINDOW - 1]))
            newer, mid, older = win[j - 1], win[j], win[j + 1]
            den = 2 * (2 * mid - newer - older)
            delta = (newer - older) / den if den > 0 else 0.0
            delta = min(max(delta, -0.5), 0.5)
            lag = REF_LAG - HALF + j + HUM_DELAY + AA_DELAY - delta
            r_index = n - lag
            last_r = r_index
            out.append(r_index)
            if template is None:
                amp = 0.75 * amp + 0.25 * value
                if pol == 0:
                    pol = sign
                if sign == pol:
                    window = line[SEARCH_HOLD:SEARCH_HOLD + TAPS][::-1]
                    acc += sign * window
                    learned += 1
                    if learned == LEARN_BEATS:
                        template = acc / np.abs(acc).max()
                        t_energy = float(np.dot(template, template))
                        peak_metric = 1.0
            else:
                amp = 0.75 * amp + 0.25 * zpk
                if kind == 'n':
                    peak_metric = peak_metric + (value - peak_metric) / 8
                if stats is not None:
                    stats.append(value)
    return np.array(out), metrics


def score(found, truth, fs=2000, start=0.0, tol_match=0.075):
    """Matches detections to true R times; returns counts and timing errors in ms."""
    found_s = np.asarray(found) / fs
    used = np.zeros(len(found_s), bool)
    errors, misses = [], []
    for r in truth:
        if r < start:
            continue
        if len(found_s) == 0:
            misses.append(r)
            continue
        i = int(np.argmin(np.abs(found_s - r)))
        if abs(found_s[i] - r) <= tol_match and not used[i]:
            used[i] = True
            errors.append((found_s[i] - r) * 1000)
        else:
            misses.append(r)
    extra = [f for f, u in zip(found_s, used) if not u and f >= start]
    return np.array(errors), misses, extra
