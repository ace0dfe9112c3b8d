#!/usr/bin/env python3
"""SNR of each output after the re-centre, and where its taps' energy lies."""

import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "mimo_common"))
from stimulus import read_outputs  # noqa: E402
from gen import BEATS, CENTRE, snr_db  # noqa: E402

# Between the model's figures with and without the re-centre (doc/verification.rst)
SNR_LIMIT_DB = 15.6
CENTROID_LIMIT = 2.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--symbols-per-beat", type=int, default=128)
    args = parser.parse_args()
    p = args.symbols_per_beat
    beats = read_outputs(args.out, p)
    symbols = np.load(os.path.join(args.out, "symbols.npy"))
    with open(os.path.join(args.out, "model.json")) as handle:
        model = json.load(handle)
    if len(beats) < BEATS:
        print(f"check: only {len(beats)} output beats")
        return 1
    z = np.concatenate([beat[1] for beat in beats], axis=1)
    failed = False
    figures = snr_db(z, symbols, BEATS, p)
    for pol, (figure, source, lag) in enumerate(figures):
        print(f"check: output {pol} carries source {source} at lag {lag}, SNR {figure:.2f} dB "
              f"(limit {SNR_LIMIT_DB} dB)")
        failed |= figure < SNR_LIMIT_DB
    if figures[0][1] == figures[1][1]:
        print("check: both outputs carry the same polarization")
        failed = True

    # The testbench matched every tap read back against the model, so these are the design's
    for pol, place in enumerate(model["centroids"]):
        print(f"check: output {pol} taps' centroid {place:.2f} at the end "
              f"(limit {CENTRE} ± {CENTROID_LIMIT:.0f} taps)")
        failed |= abs(place - CENTRE) > CENTROID_LIMIT
    if len(model["events"]) != 1:
        print(f"check: {len(model['events'])} re-centres in the model, expected 1")
        failed = True
    print("check: FAILED" if failed else "check: passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
