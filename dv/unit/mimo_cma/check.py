#!/usr/bin/env python3
"""EVM of the equalizer's own output after acquisition."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "mimo_common"))
from channel import evm  # noqa: E402
from stimulus import read_outputs  # noqa: E402

SETTLE_BEATS = 1200
EVM_LIMIT = 0.16


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--symbols-per-beat", type=int, default=16)
    args = parser.parse_args()
    p = args.symbols_per_beat
    beats = read_outputs(args.out, p)
    symbols = np.load(os.path.join(args.out, "symbols.npy"))
    if len(beats) < SETTLE_BEATS + 100:
        print(f"check: only {len(beats)} output beats")
        return 1
    z = np.concatenate([beat[1] for beat in beats], axis=1)
    tail = SETTLE_BEATS * p
    failed = False
    pols = []
    for pol in range(2):
        err, source, lag = evm(z[pol, tail:], symbols[:, tail:], skip=0)
        pols.append(source)
        print(f"check: output {pol} carries source {source} at lag {lag}, EVM {100 * err:.1f} % "
              f"after {SETTLE_BEATS} beats (limit {100 * EVM_LIMIT:.0f} %)")
        failed |= err > EVM_LIMIT
    if pols[0] == pols[1]:
        print("check: both outputs carry the same source")
        failed = True
    print("check: FAILED" if failed else "check: passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
