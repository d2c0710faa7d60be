"""Filter design shared by the coefficient generator and the references."""

import numpy as np
from scipy import signal

FS_FULL = 2000
FS_BAND = 500
DECIMATE = 4
COEF_W = 18
COEF_FRAC = 17
AA_TAPS = 33
BP_TAPS = 59


def design_float():
    aa = signal.remez(AA_TAPS, [0, 80, 250, FS_FULL / 2], [1, 0], weight=[1, 10], fs=FS_FULL)
    aa = aa / aa.sum()
    bands = [0, 2, 14, 30, 42, 48, 48, 62, 62, FS_BAND / 2]
    desired = [0, 0, 1, 1, 0, 0, 0, 0, 0, 0]
    bp = signal.firls(BP_TAPS, bands, desired, weight=[50, 1, 5, 60, 5], fs=FS_BAND)
    _, response = signal.freqz(bp, worN=50000, fs=FS_BAND)
    bp = bp / np.abs(response).max()
    return aa, bp


def quantize(taps, zero_dc):
    q = np.round(taps * (1 << COEF_FRAC)).astype(np.int64)
    centre = len(q) // 2
    if zero_dc:
        q[centre] -= q.sum()
    else:
        q[centre] += (1 << COEF_FRAC) - q.sum()
    assert np.all(q == q[::-1])
    assert np.abs(q).max() < (1 << (COEF_W - 1))
    return q


def design_fixed():
    aa, bp = design_float()
    return quantize(aa, False), quantize(bp, True)
