#!/usr/bin/env python3
"""After the singular start, the two outputs must carry different polarizations."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "mimo_common"))
from channel import evm  # noqa: E402
from stimulus import read_outputs  # noqa: E402

END_BEAT = 1500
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
    if len(beats) < END_BEAT:
        print(f"check: only {len(beats)} output beats")
        return 1
    z = np.concatenate([beat[1] for beat in beats], axis=1)
    start = (END_BEAT - MEASURE_BEATS) * p
    failed = False
    sources = []
    for pol in range(2):
        err, source, lag = evm(z[pol, start:END_BEAT * p], symbols[:, start:], skip=0)
        sources.append(source)
        print(f"check: output {pol} carries source {source} at lag {lag}, EVM {100 * err:.1f} % "
              f"(limit {100 * EVM_LIMIT:.0f} %)")
        failed |= err > EVM_LIMIT
    if sources[0] == sources[1]:
        print("check: both outputs still carry the same polarization")
        failed = True
    print("check: FAILED" if failed else "check: passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
