"""Synthetic ECG for tuning and for the unit tests' stimulus.

Each beat is a sum of Gaussian waves (P, Q, R, S, T) placed around the R time.
Ectopic beats are wide and of another shape, and pacing spikes are narrow
pulses. Values are ADC codes of a 24-bit converter with 21,000 codes per mV.
"""

import numpy as np

FS = 2000
CODES_PER_MV = 21000.0

NORMAL = [  # offset s, width s, amplitude mV
    (-0.16, 0.025, 0.15),
    (-0.025, 0.008, -0.12),
    (0.0, 0.010, 1.2),
    (0.025, 0.009, -0.25),
    (0.26, 0.045, 0.30),
]
ECTOPIC = [
    (-0.03, 0.025, -0.4),
    (0.0, 0.022, 1.4),
    (0.06, 0.030, -0.6),
    (0.30, 0.060, -0.35),
]


def beat_wave(t, r_time, shape, scale):
    out = np.zeros_like(t)
    for offset, width, amp in shape:
        out += scale * amp * np.exp(-0.5 * ((t - r_time - offset) / width) ** 2)
    return out


def peak_offset(shape):
    """Time of the clean beat's largest value from its R time, on a 1 us grid."""
    grid = np.arange(-0.03, 0.03, 1e-6)
    return grid[np.argmax(beat_wave(grid, 0.0, shape, 1.0))]


def make(seconds, seed, rr_mean=0.8, rr_jitter=0.05, ectopic=0.0, spikes=0.0,
         wander_mv=0.5, hum_mv=0.1, noise_mv=0.02, gain_steps=(), tall_t=1.0, t_offset=0.26, ectopic_run=None,
         offset_codes=300000):
    """Returns (samples, r_times, kinds, peaks). gain_steps is a list of (time, gain).

    r_times are the centres of the R waves and peaks the true R peaks, the times of the
    largest value of each clean beat."""
    rng = np.random.default_rng(seed)
    n = int(seconds * FS)
    t = np.arange(n) / FS
    ecg = np.zeros(n)
    r_times, kinds, peaks = [], [], []
    now = 0.6 + rng.uniform(0, 0.3)
    while now < seconds - 0.6:
        kind = 'N'
        shape = [list(w) for w in NORMAL]
        shape[-1][2] *= tall_t
        shape[-1][0] = t_offset
        in_run = ectopic_run is not None and ectopic_run[0] <= now < ectopic_run[1]
        if in_run or rng.uniform() < ectopic:
            kind = 'V'
            shape = ECTOPIC
            if not in_run:
                now -= 0.2 * rr_mean
        r_times.append(now)
        kinds.append(kind)
        peaks.append(now + peak_offset(shape))
        ecg += beat_wave(t, now, shape, rng.uniform(0.9, 1.1))
        rr = rr_mean * (1 + rng.normal(0, rr_jitter))
        if kind == 'V' and not in_run:
            rr += 0.4 * rr_mean
        now += max(rr, 0.35)
    gain = np.ones(n)
    for at, g in gain_steps:
        gain[t >= at] = g
    ecg *= gain
    ecg += wander_mv * (0.6 * np.sin(2 * np.pi * 0.15 * t + rng.uniform(0, 6)) +
                        0.4 * np.sin(2 * np.pi * 0.33 * t + rng.uniform(0, 6)))
    ecg += hum_mv * (np.sin(2 * np.pi * 50 * t) + 0.5 * np.sin(2 * np.pi * 60 * t))
    ecg += noise_mv * rng.normal(size=n)
    if spikes > 0:
        for s in np.flatnonzero(rng.uniform(size=n) < spikes / FS):
            ecg[s:s + 1] += rng.choice([-1, 1]) * rng.uniform(2, 6)
    codes = np.round(ecg * CODES_PER_MV + offset_codes)
    codes = np.clip(codes, -(1 << 23), (1 << 23) - 1).astype(np.int64)
    return codes, np.array(r_times), kinds, np.array(peaks)
