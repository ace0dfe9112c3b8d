#!/usr/bin/env python3
"""Soft reset in mid-traffic, twice, with a beat in the first cycle after each release."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "mimo_common"))
from channel import qpsk, quantize, transmit  # noqa: E402
from schedule import arguments, play  # noqa: E402

BEATS = 900
RESETS = ((300, 3), (610, 1))
SOURCE_OUTPUT_VALID = 4
READ_TAP = 0
READ_COUNT = 2
READ_POWER = 1
READ_POWER_Y = 5


def main():
    args = arguments()
    p = args.symbols_per_beat
    s = 2 * p
    rng = np.random.default_rng(args.seed)

    symbols = qpsk(rng, BEATS * p)
    samples = quantize(transmit(symbols, rng, dgd_samples=1, snr_db=20.0))
    common = {"reseed": 1, "mu_cma": 9, "tap_filter": 0, "tap_index": 7}
    schedule = []
    reset_cycles = []
    readback = []
    beat = 0
    while beat < BEATS:
        cycle = len(schedule)
        hit = [length for start, length in RESETS if start == beat]
        if hit and (cycle, hit[0]) not in reset_cycles:
            # Beats keep arriving during the reset and are dropped
            for _ in range(hit[0]):
                reset_cycles.append(len(schedule))
                schedule.append(dict(common, dp_reset=1,
                                     samples=samples[:, s * beat:s * (beat + 1), :], out_beat=beat))
                beat += 1
            readback.append(len(schedule))
        schedule.append(dict(common, samples=samples[:, s * beat:s * (beat + 1), :], out_beat=beat))
        beat += 1
    schedule += [dict(common) for _ in range(40)]

    print(f"gen: {BEATS} beats at P={p} with soft resets at cycles {reset_cycles}")
    model, outputs, writer, events = play(args.out, p, schedule, readback=readback)
    for cycle in reset_cycles:
        writer.check(cycle, SOURCE_OUTPUT_VALID, 0)
    for cycle in readback:
        writer.check(cycle, READ_POWER, 0)
        writer.check(cycle, READ_POWER_Y, 0)
        writer.check(cycle, READ_COUNT, 0)
    writer.write()
    print(f"gen: {len(outputs)} expected output beats, re-seeds {events}")


if __name__ == "__main__":
    main()
