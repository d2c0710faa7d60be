#!/usr/bin/env python3
# usage: ecg_wave.py --out PREFIX [--seed N] [--beats N] [--preset detect] [options, see --help]
# writes PREFIX.smp (one 24-bit ADC code per line, decimal, two's complement value)
# and PREFIX.truth (R, S, L and A records, see write_truth)
import argparse
import sys

import numpy as np

FS = 2000.0
CODE_MAX = (1 << 23) - 1
CODE_MIN = -(1 << 23)


def gauss(t, centre, sigma):
    return np.exp(-0.5 * ((t - centre) / sigma) ** 2)


# beat shapes, times in seconds from the R peak, amplitudes relative to R
NORMAL = {
    "p": (-0.170, 0.025, 0.12),
    "q": (-0.024, 0.007, -0.12),
    "r": (0.000, 0.009, 1.00),
    "s": (0.026, 0.008, -0.25),
    "t": (0.280, 0.045, 0.30),
}
ECTOPIC = {
    "q": (-0.040, 0.012, -0.10),
    "r": (0.000, 0.018, 1.30),
    "s": (0.050, 0.016, -0.30),
    "t": (0.300, 0.060, -0.40),
}
PACED = {
    "q": (-0.030, 0.010, -0.10),
    "r": (0.000, 0.014, 1.10),
    "s": (0.040, 0.014, -0.35),
    "t": (0.300, 0.055, -0.30),
}


class Beat:
    def __init__(self, time, kind, amplitude):
        self.time = time
        self.kind = kind
        self.amplitude = amplitude
        self.peak = time


def beat_shape(kind, rr, tall_t, t_delay):
    shape = dict({"N": NORMAL, "V": ECTOPIC, "P": PACED}[kind])
    if "t" in shape:
        centre, sigma, amp = shape["t"]
        # qt follows the rate (bazett-like)
        centre = centre * np.sqrt(min(max(rr, 0.3), 2.0))
        if kind == "N" and tall_t > 0:
            amp, sigma = tall_t, 0.030
            if t_delay > 0:
                centre = t_delay
        shape["t"] = (centre, sigma, amp)
    return shape


def shape_value(shape, t):
    v = np.zeros_like(t)
    for centre, sigma, amp in shape.values():
        v += amp * gauss(t, centre, sigma)
    return v


def true_peak(shape):
    # the peak of the clean beat, on a 1 us grid around the r wave
    grid = np.arange(-0.030, 0.030, 1e-6)
    return grid[np.argmax(shape_value(shape, grid))]


def rr_sequence(args, rng, count):
    if args.rr:
        base = [float(x) / 1000.0 for x in args.rr.split(",")]
        return [base[i % len(base)] for i in range(count)]
    mean = 60.0 / args.rate
    rr = []
    phase = rng.uniform(0, 2 * np.pi)
    for i in range(count):
        # respiratory sinus arrhythmia plus random variability
        rsa = 0.5 * args.hrv * np.sin(phase + 2 * np.pi * 0.25 * i * mean)
        rr.append(mean * (1.0 + rsa + args.hrv * rng.standard_normal()))
    return [min(max(x, 0.33), 2.0) for x in rr]


def place_beats(args, rng):
    rr = rr_sequence(args, rng, args.beats + 1)
    beats = []
    t = args.lead_in
    i = 0
    while len(beats) < args.beats:
        interval = rr[i]
        kind = "N"
        if beats and beats[-1].kind != "V" and rng.random() < args.ectopic:
            kind = "V"
        elif rng.random() < args.paced:
            kind = "P"
        if kind == "V":
            # premature, then a compensatory pause
            early = interval * rng.uniform(0.55, 0.75)
            beats.append(Beat(t + early, "V", args.amplitude))
            t += 2 * interval
        else:
            beats.append(Beat(t, kind, args.amplitude))
            t += interval
        i += 1
    return beats, t


def pace_pulse(n, t, start, width, amp):
    # area sampling of a rectangular pulse, then a small recharge tail
    period = 1.0 / FS
    lo = np.clip(t - 0.5 * period, start, start + width)
    hi = np.clip(t + 0.5 * period, start, start + width)
    v = amp * (hi - lo) / period
    tail = t >= start + width
    v[tail] -= 0.08 * amp * np.exp(-(t[tail] - start - width) / 0.010) * (width / 0.001)
    return v


def parse_pairs(items, count):
    out = []
    for item in items or []:
        parts = item.split(":")
        if len(parts) < count:
            sys.exit("ecg_wave: bad value %r" % item)
        out.append(parts)
    return out


def main():
    ap = argparse.ArgumentParser(description="synthetic ECG as 24-bit ADC codes at 2 kSPS")
    ap.add_argument("--out", required=True, help="output prefix")
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--beats", type=int, default=50)
    ap.add_argument("--preset", choices=["clean", "detect"], default="clean",
                    help="detect turns on every impairment at the detection-run levels")
    ap.add_argument("--rate", type=float, default=72.0, help="mean rate, beats per minute")
    ap.add_argument("--hrv", type=float, default=0.03, help="rr variability, fraction of the mean")
    ap.add_argument("--rr", help="rr sequence in ms, comma separated, repeated")
    ap.add_argument("--amplitude", type=float, default=1.0, help="r amplitude, mV")
    ap.add_argument("--lsb-uv", type=float, default=0.1, help="ADC LSB, uV")
    ap.add_argument("--offset-mv", type=float, default=0.0, help="electrode dc offset, mV")
    ap.add_argument("--wander", type=float, default=0.0, help="baseline wander, mV peak")
    ap.add_argument("--hum", type=float, default=0.0, help="mains hum, mV peak")
    ap.add_argument("--mains", type=float, default=50.0, choices=[50.0, 60.0])
    ap.add_argument("--emg", type=float, default=0.0, help="muscle noise, uV rms")
    ap.add_argument("--ectopic", type=float, default=0.0, help="ectopic beat probability")
    ap.add_argument("--paced", type=float, default=0.0, help="paced beat probability")
    ap.add_argument("--pace-alone", type=float, default=0.0,
                    help="probability per beat of a pacing spike without a QRS")
    ap.add_argument("--pace-amp", type=float, default=5.0, help="pacing spike, mV")
    ap.add_argument("--spike-at", action="append", metavar="SECONDS:WIDTH_MS",
                    help="a pacing spike alone at a set time")
    ap.add_argument("--tall-t", type=float, default=0.0, help="T amplitude relative to R (0 keeps 0.3)")
    ap.add_argument("--t-delay", type=float, default=0.0, help="tall T position after R, s")
    ap.add_argument("--step", action="append", metavar="SECONDS:FACTOR",
                    help="ECG and noise times FACTOR from a time on, repeatable")
    ap.add_argument("--leadoff", action="append", metavar="SECONDS:DURATION[:+|-]",
                    help="input at a rail for a stretch, repeatable")
    ap.add_argument("--lead-in", type=float, default=0.6, help="time before the first beat, s")
    args = ap.parse_args()

    rng = np.random.default_rng(args.seed)
    if args.preset == "detect":
        args.wander = args.wander or 0.8
        args.hum = args.hum or 0.2
        args.emg = args.emg or 25.0
        args.ectopic = args.ectopic or 0.04
        args.paced = args.paced or 0.03
        args.pace_alone = args.pace_alone or 0.02
        args.hrv = max(args.hrv, 0.06)
        args.offset_mv = args.offset_mv or 20.0
        args.mains = 50.0 if args.seed % 2 else 60.0

    beats, end = place_beats(args, rng)
    n = int(np.ceil((end + 0.2) * FS))
    t = np.arange(n) / FS
    ecg = np.zeros(n)
    spikes = []

    # beats
    for k, beat in enumerate(beats):
        rr = (beats[k + 1].time - beat.time) if k + 1 < len(beats) else 0.8
        shape = beat_shape(beat.kind, rr, args.tall_t, args.t_delay)
        beat.peak = beat.time + true_peak(shape)
        lo = max(0, int((beat.time - 0.35) * FS))
        hi = min(n, int((beat.time + 0.75) * FS))
        ecg[lo:hi] += beat.amplitude * shape_value(shape, t[lo:hi] - beat.time)
        if beat.kind == "P":
            start = beat.time - rng.uniform(0.030, 0.050)
            width = rng.uniform(0.0005, 0.002)
            spikes.append((start, width, "paced"))

    # pacing spikes without a capture, placed in diastole
    for k in range(len(beats) - 1):
        if rng.random() < args.pace_alone:
            gap = beats[k + 1].time - beats[k].time
            start = beats[k].time + gap * rng.uniform(0.55, 0.8)
            spikes.append((start, rng.uniform(0.0005, 0.002), "alone"))
    for seconds, width in parse_pairs(args.spike_at, 2):
        spikes.append((float(seconds), float(width) / 1000.0, "alone"))
    for start, width, _ in spikes:
        lo = max(0, int((start - 0.002) * FS))
        hi = min(n, int((start + width + 0.08) * FS))
        ecg[lo:hi] += pace_pulse(hi - lo, t[lo:hi], start, width, args.pace_amp)

    # impairments
    noise = np.zeros(n)
    if args.wander:
        for freq, share in ((0.12, 0.5), (0.3, 0.35), (0.05, 0.15)):
            noise += args.wander * share * np.sin(2 * np.pi * freq * t + rng.uniform(0, 2 * np.pi))
    if args.hum:
        drift = 1.0 + 0.002 * np.sin(2 * np.pi * 0.01 * t)
        phase = 2 * np.pi * args.mains * np.cumsum(drift) / FS
        noise += args.hum * (np.sin(phase) + 0.2 * np.sin(3 * phase + 0.7))
    if args.emg:
        white = rng.standard_normal(n)
        spectrum = np.fft.rfft(white)
        freq = np.fft.rfftfreq(n, 1.0 / FS)
        spectrum[(freq < 20.0) | (freq > 300.0)] = 0
        band = np.fft.irfft(spectrum, n)
        band *= args.emg / 1000.0 / max(np.std(band), 1e-12)
        # bursts of activity on top of a steady floor
        envelope = 0.6 + 0.8 * (np.sin(2 * np.pi * 0.07 * t + rng.uniform(0, 6)) > 0.6)
        noise += band * envelope
    signal = ecg + noise

    steps = []
    for seconds, factor in parse_pairs(args.step, 2):
        index = int(round(float(seconds) * FS))
        if index >= n:
            sys.exit("ecg_wave: step at %s s is past the end (%.1f s)" % (seconds, n / FS))
        signal[index:] *= float(factor)
        steps.append((index, float(factor)))

    # the electrode offset is not scaled by a step
    signal += args.offset_mv
    codes = np.round(signal * 1000.0 / args.lsb_uv)
    leadoffs = []
    for item in parse_pairs(args.leadoff, 2):
        lo = int(round(float(item[0]) * FS))
        hi = min(n, lo + int(round(float(item[1]) * FS)))
        if lo >= n:
            sys.exit("ecg_wave: lead-off at %s s is past the end (%.1f s)" % (item[0], n / FS))
        rail = CODE_MIN if len(item) > 2 and item[2] == "-" else CODE_MAX
        # settle a little inside the rail, as a saturated front end does
        jitter = rng.integers(0, 4000, hi - lo)
        codes[lo:hi] = rail - jitter if rail > 0 else rail + jitter
        leadoffs.append((lo, hi))
    codes = np.clip(codes, CODE_MIN, CODE_MAX).astype(np.int64)

    np.savetxt(args.out + ".smp", codes, fmt="%d")
    write_truth(args, beats, spikes, leadoffs, steps, n)


def write_truth(args, beats, spikes, leadoffs, steps, n):
    # times are in samples from sample 0, on the ADC's own clock
    with open(args.out + ".truth", "w") as f:
        f.write("# ecg_wave.py seed %d preset %s samples %d\n" % (args.seed, args.preset, n))
        f.write("# R beat index kind (N normal, V ectopic, P paced, X hidden by lead-off)\n")
        f.write("# S index width_ms (alone|paced)  L first_index end_index  A index factor\n")
        for k, beat in enumerate(beats, 1):
            index = beat.peak * FS
            kind = beat.kind
            if any(lo <= index < hi for lo, hi in leadoffs):
                kind = "X"
            f.write("R %d %.4f %s\n" % (k, index, kind))
        for start, width, what in sorted(spikes):
            f.write("S %.4f %.3f %s\n" % (start * FS, width * 1000.0, what))
        for lo, hi in leadoffs:
            f.write("L %d %d\n" % (lo, hi))
        for index, factor in steps:
            f.write("A %d %g\n" % (index, factor))


if __name__ == "__main__":
    main()
