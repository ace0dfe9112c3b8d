#!/usr/bin/env python3
"""EVM of the equalizer's own 16QAM output at the end of CMA and of RDE."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "mimo_common"))
from channel import evm  # noqa: E402
from stimulus import read_outputs  # noqa: E402

CMA_BEATS = 1200
RDE_BEATS = 800
MEASURE_BEATS = 200
RDE_EVM_LIMIT = 0.10


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--symbols-per-beat", type=int, default=16)
    args = parser.parse_args()
    p = args.symbols_per_beat
    beats = read_outputs(args.out, p)
    symbols = np.load(os.path.join(args.out, "symbols.npy"))
    if len(beats) < CMA_BEATS + RDE_BEATS:
        print(f"check: only {len(beats)} output beats")
        return 1
    z = np.concatenate([beat[1] for beat in beats], axis=1)
    failed = False
    for name, end in (("CMA", CMA_BEATS), ("RDE", CMA_BEATS + RDE_BEATS)):
        start = (end - MEASURE_BEATS) * p
        sources = []
        for pol in range(2):
            err, source, lag = evm(z[pol, start:end * p], symbols[:, start:], skip=0)
            sources.append(source)
            print(f"check: {name} output {pol} carries source {source} at lag {lag}, "
                  f"EVM {100 * err:.1f} %")
            if name == "RDE" and err > RDE_EVM_LIMIT:
                failed = True
        if name == "RDE" and sources[0] == sources[1]:
            print("check: both outputs carry the same source")
            failed = True
    print(f"check: RDE limit {100 * RDE_EVM_LIMIT:.0f} % over the last {MEASURE_BEATS} beats")
    print("check: FAILED" if failed else "check: passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
