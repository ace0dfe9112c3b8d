#!/usr/bin/env python3
"""Fixed taps on full-scale samples with bubbles, tap readback and tap reset."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "mimo_common"))
from channel import qpsk, quantize, transmit  # noqa: E402
from schedule import arguments, play  # noqa: E402

ADAPT_BEATS = 200
FIXED_BEATS = 150


def readback_pass(schedule, readback, fields):
    """Select every tap of every filter once, plus one index past the end."""
    for tap_filter in range(4):
        for tap_index in range(16):
            readback.append(len(schedule))
            schedule.append(dict(fields, tap_filter=tap_filter, tap_index=tap_index))


def main():
    args = arguments()
    p = args.symbols_per_beat
    s = 2 * p
    rng = np.random.default_rng(args.seed)

    symbols = qpsk(rng, ADAPT_BEATS * p)
    samples = quantize(transmit(symbols, rng, dgd_samples=1, snr_db=20.0))
    schedule = []
    readback = []
    beat = 0

    # Adapt to get taps of every shape
    for index in range(ADAPT_BEATS):
        schedule.append({"samples": samples[:, s * index:s * (index + 1), :], "out_beat": beat})
        beat += 1

    # Freeze and drive full-scale samples with bubbles
    frozen = {"update_enable": 0}
    for _ in range(FIXED_BEATS):
        while rng.random() < 0.3:
            schedule.append(dict(frozen))
        full = rng.integers(-512, 512, size=(2, s, 2))
        schedule.append(dict(frozen, samples=full, out_beat=beat))
        beat += 1
    schedule += [dict(frozen) for _ in range(20)]
    readback_pass(schedule, readback, frozen)

    # Tap reset, then beats on the spike
    schedule.append(dict(frozen, tap_reset=1))
    readback_pass(schedule, readback, frozen)
    for _ in range(20):
        full = rng.integers(-512, 512, size=(2, s, 2))
        schedule.append(dict(frozen, samples=full, out_beat=beat))
        beat += 1
    schedule += [dict(frozen) for _ in range(40)]

    print(f"gen: {ADAPT_BEATS} adapting and {FIXED_BEATS + 20} fixed beats at P={p}, "
          f"{len(readback)} tap reads, {len(schedule)} cycles")
    model, outputs, _, _ = play(args.out, p, schedule, readback=readback)
    print(f"gen: {len(outputs)} expected output beats")


if __name__ == "__main__":
    main()
