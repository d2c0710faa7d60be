#!/usr/bin/env python3
"""Converts a waveform of the verification's generator (PREFIX.smp, PREFIX.truth) into
the R-wave unit testbench's stim.txt and truth.txt in FOLDER.

usage: wave_to_vectors.py PREFIX FOLDER
Every true beat outside the first learning stretch and the lead-off blanks is required.
"""

import sys
from pathlib import Path

import numpy as np

import make_vectors


def main():
    prefix, folder = sys.argv[1], Path(sys.argv[2])
    codes = np.loadtxt(prefix + ".smp", dtype=np.int64)
    r_times, kinds = [], []
    for line in open(prefix + ".truth"):
        parts = line.split()
        if parts and parts[0] == "R":
            r_times.append(float(parts[2]) / 2000.0)
            kinds.append(parts[3])
    make_vectors.write_case(folder, codes, r_times, kinds)


if __name__ == "__main__":
    main()
