#!/usr/bin/env python3
"""The outputs must stay on different polarizations through the phase of same symbols."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "mimo_common"))
from channel import evm  # noqa: E402
from stimulus import read_outputs  # noqa: E402

from gen import AFTER_BEATS, SAME_BEATS, SEPARATE_BEATS  # noqa: E402

MEASURE_BEATS = 200
EVM_LIMIT = 0.16


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--symbols-per-beat", type=int, default=16)
    args = parser.parse_args()
    p = args.symbols_per_beat
    beats = read_outputs(args.out, p)
    symbols = np.load(os.path.join(args.out, "symbols.npy"))
    total = SEPARATE_BEATS + SAME_BEATS + AFTER_BEATS
    if len(beats) < total:
        print(f"check: only {len(beats)} output beats")
        return 1
    z = np.concatenate([beat[1] for beat in beats], axis=1)
    failed = False

    # Measure the last beats of each phase
    for name, end, separate in (("before", SEPARATE_BEATS, True),
                                ("with the same symbols", SEPARATE_BEATS + SAME_BEATS, False),
                                ("after", total, True)):
        start = (end - MEASURE_BEATS) * p
        sources = []
        for pol in range(2):
            err, source, lag = evm(z[pol, start:end * p], symbols[:, start:end * p], skip=0)
            sources.append(source)
            print(f"check: {name}, output {pol} carries source {source} at lag {lag}, EVM "
                  f"{100 * err:.1f} % over beats {end - MEASURE_BEATS} to {end} "
                  f"(limit {100 * EVM_LIMIT:.0f} %)")
            failed |= err > EVM_LIMIT
        if separate and sources[0] == sources[1]:
            print(f"check: {name}, both outputs carry the same polarization")
            failed = True
    print("check: FAILED" if failed else "check: passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
