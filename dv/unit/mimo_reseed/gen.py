#!/usr/bin/env python3
"""Forced singular start, re-seed, recovery, and a re-seed from chd_fsync on frozen taps."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "mimo_common"))
from channel import qpsk, quantize, transmit  # noqa: E402
from schedule import arguments, play  # noqa: E402

SINGULAR_BEATS = 300
DUAL_BEATS = 1200
FROZEN_BEATS = 20


def main():
    args = arguments()
    p = args.symbols_per_beat
    s = 2 * p
    rng = np.random.default_rng(args.seed)

    # Both transmitted polarizations carry the same symbols at first
    beats = SINGULAR_BEATS + DUAL_BEATS + FROZEN_BEATS
    symbols = qpsk(rng, beats * p)
    symbols[1, :SINGULAR_BEATS * p] = symbols[0, :SINGULAR_BEATS * p]
    samples = quantize(transmit(symbols, rng, dgd_samples=1, snr_db=20.0))
    common = {"reseed": 1}
    schedule = []
    readback = []
    for beat in range(SINGULAR_BEATS + DUAL_BEATS):
        schedule.append(dict(common, samples=samples[:, s * beat:s * (beat + 1), :], out_beat=beat))

    # Freeze, let chd_fsync report a singularity, then read every tap
    frozen = dict(common, update_enable=0)
    for beat in range(SINGULAR_BEATS + DUAL_BEATS, beats):
        schedule.append(dict(frozen, samples=samples[:, s * beat:s * (beat + 1), :], out_beat=beat))
    schedule += [dict(frozen) for _ in range(30)]
    schedule.append(dict(frozen, fsync=1))
    schedule += [dict(frozen) for _ in range(60)]
    for tap_filter in range(4):
        for tap_index in range(15):
            readback.append(len(schedule))
            schedule.append(dict(frozen, tap_filter=tap_filter, tap_index=tap_index))
    schedule += [dict(frozen) for _ in range(5)]
    schedule.append(dict(frozen, counter_clear=1))
    clear_check = len(schedule)
    schedule += [dict(frozen) for _ in range(5)]

    print(f"gen: {SINGULAR_BEATS} singular and {DUAL_BEATS} dual-polarization beats at P={p}, "
          f"then a re-seed request on frozen taps, {len(schedule)} cycles")
    model, outputs, writer, events = play(args.out, p, schedule, readback=readback)
    os.makedirs(args.out, exist_ok=True)
    np.save(os.path.join(args.out, "symbols.npy"), symbols)
    print(f"gen: re-seeds (start, load, centre) {events}")
    writer.check(clear_check, 2, 0)
    writer.check(clear_check - 2, 3, len(events))
    writer.write()

    with open(os.path.join(args.out, "events.txt"), "w") as handle:
        for start, load, centre in events:
            handle.write(f"{start} {load} {centre}\n")
    if not any(start < SINGULAR_BEATS + 40 for start, _, _ in events):
        print("gen: the model found no singularity in the singular phase")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
