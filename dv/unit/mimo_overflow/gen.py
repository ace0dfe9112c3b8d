#!/usr/bin/env python3
"""Unstable step size on full-scale samples, so taps run into the accumulator limits."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "mimo_common"))
from mimo_model import ACC_MAX, ACC_MIN  # noqa: E402
from schedule import arguments, play  # noqa: E402

BEATS = 300


def main():
    args = arguments()
    p = args.symbols_per_beat
    s = 2 * p
    rng = np.random.default_rng(args.seed)

    common = {"mu_cma": 0, "mu_rde": 0}
    schedule = []
    readback = []
    for beat in range(BEATS):
        schedule.append(dict(common, samples=rng.integers(-512, 512, size=(2, s, 2)), out_beat=beat))
    frozen = dict(common, update_enable=0)
    schedule += [dict(frozen) for _ in range(40)]
    for tap_filter in range(4):
        for tap_index in range(15):
            readback.append(len(schedule))
            schedule.append(dict(frozen, tap_filter=tap_filter, tap_index=tap_index))

    print(f"gen: {BEATS} full-scale beats at P={p} with the step shift at 0, {len(schedule)} cycles")
    model, outputs, _, _ = play(args.out, p, schedule, readback=readback)
    taps = model.acc
    near = int(np.sum((taps > ACC_MAX // 2) | (taps < ACC_MIN // 2)))
    print(f"gen: {len(outputs)} output beats, {near} tap components beyond half range at the end")


if __name__ == "__main__":
    main()
