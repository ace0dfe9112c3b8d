#!/usr/bin/env python3
"""EVM, separation and gain of the equalizer's RDE output at each noise level."""

import argparse
import json
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "mimo_common"))
from channel import evm  # noqa: E402
from stimulus import read_outputs  # noqa: E402

MEASURE_BEATS = 200
POWER_BEATS = 300

# EVM may exceed the channel's own by 3 dB, a bound on divergence only, because the exact
# match against the model is the test of the rule
LOSS_DB = 3.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--symbols-per-beat", type=int, default=16)
    args = parser.parse_args()
    p = args.symbols_per_beat
    outputs = read_outputs(args.out, p)
    symbols = np.load(os.path.join(args.out, "symbols.npy"))
    with open(os.path.join(args.out, "levels.json")) as handle:
        levels = json.load(handle)
    by_tag = {tag: z for tag, z in outputs}
    failed = False
    for number, level in enumerate(levels):
        snr_db = level["snr_db"]
        last = level["end_beat"]
        tags = range(last - MEASURE_BEATS, last)
        if any(tag not in by_tag for tag in tags):
            print(f"check: {snr_db} dB, output beats missing among the last {MEASURE_BEATS}")
            failed = True
            continue
        z = np.concatenate([by_tag[tag] for tag in tags], axis=1)
        first_symbol = (last - MEASURE_BEATS) * p
        limit = 10 ** (-(snr_db - LOSS_DB) / 20)

        # EVM and source of each output
        sources = []
        for pol in range(2):
            err, source, lag = evm(z[pol], symbols[:, first_symbol:], skip=0)
            sources.append(source)
            print(f"check: {snr_db} dB, output {pol} carries source {source} at lag {lag}, "
                  f"EVM {100 * err:.1f} % (limit {100 * limit:.1f} %)")
            if err > limit:
                failed = True
        if sources[0] == sources[1]:
            print(f"check: {snr_db} dB, both outputs carry the same source")
            failed = True

        # Raised rings lift the output power above that on nominal rings
        kept = np.concatenate([by_tag[tag] for tag in range(last - POWER_BEATS, last)
                               if tag in by_tag], axis=1).astype(float)
        power = float(np.mean(kept[..., 0] ** 2 + kept[..., 1] ** 2))
        nominal = level["nominal_power"]
        target = 10 * 256 ** 2 + level["update"]
        print(f"check: {snr_db} dB, output power {power:.0f}, "
              f"{10 * math.log10(power / target):+.2f} dB from the raised mean ring power, "
              f"{10 * math.log10(power / nominal):+.2f} dB against nominal rings ({nominal:.0f})")
        if power <= nominal:
            print(f"check: {snr_db} dB, the ring offset did not raise the output power")
            failed = True
    print("check: FAILED" if failed else "check: passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
