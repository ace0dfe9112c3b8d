#!/usr/bin/env python3
"""Singular start, re-seed, recovery, and a re-seed from chd_fsync on frozen taps."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "mimo_common"))
from channel import qpsk, quantize, transmit  # noqa: E402
from mimo_model import CENTRE, spike_taps  # noqa: E402
from schedule import arguments, play  # noqa: E402

IDLE_CYCLES = 2
SINGULAR_BEATS = 300
DUAL_BEATS = 1200
FROZEN_BEATS = 20
RESEED_WITHIN = 40


def singular_taps():
    """Both rows on the X input: h_yx takes the centre spike in place of h_yy."""
    acc = spike_taps()
    acc[2, CENTRE] = acc[3, CENTRE]
    acc[3, CENTRE] = 0
    return acc


def main():
    args = arguments()
    p = args.symbols_per_beat
    s = 2 * p
    rng = np.random.default_rng(args.seed)

    # Independent symbols on both polarizations throughout
    beats = SINGULAR_BEATS + DUAL_BEATS + FROZEN_BEATS
    symbols = qpsk(rng, beats * p)
    samples = quantize(transmit(symbols, rng, dgd_samples=1, snr_db=20.0))

    # Start with both outputs on one polarization and re-seeding off
    schedule = [dict(reseed=0, preset=singular_taps())]
    schedule += [dict(reseed=0) for _ in range(IDLE_CYCLES - 1)]
    readback = []
    for beat in range(SINGULAR_BEATS):
        schedule.append(dict(reseed=0, samples=samples[:, s * beat:s * (beat + 1), :],
                             out_beat=beat))

    # Turn re-seeding on at once and let the equalizer recover
    enable_cycle = len(schedule)
    common = {"reseed": 1}
    for beat in range(SINGULAR_BEATS, SINGULAR_BEATS + DUAL_BEATS):
        row = dict(common, samples=samples[:, s * beat:s * (beat + 1), :], out_beat=beat)
        if beat == SINGULAR_BEATS:
            row.update(commit=1, commit_immediate=1)
        schedule.append(row)

    # Freeze, let chd_fsync report a singularity, then read every tap
    frozen = dict(common, update_enable=0)
    for beat in range(SINGULAR_BEATS + DUAL_BEATS, beats):
        schedule.append(dict(frozen, samples=samples[:, s * beat:s * (beat + 1), :], out_beat=beat))
    schedule += [dict(frozen) for _ in range(30)]
    fsync_cycle = len(schedule)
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

    print(f"gen: {SINGULAR_BEATS} beats from a singular start with re-seeding off, then "
          f"{DUAL_BEATS} beats with it on at P={p}, then a re-seed request on frozen taps, "
          f"{len(schedule)} cycles")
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

    # Report the correlated windows of the singular phase and after it
    before = [item for item in writer.correlated if item[0] < enable_cycle]
    after = [item for item in writer.correlated if item[0] >= enable_cycle]
    for name, windows in (("with re-seeding off", before), ("after", after)):
        parallel = sum(1 for _, flag, _ in windows if flag)
        lowest = min((value for _, _, value in windows), default=0.0)
        print(f"gen: {len(windows)} correlated windows {name}, {parallel} with parallel rows, "
              f"row correlation at least {lowest:.3f}")
    problems = []
    if not any(flag for _, flag, _ in before):
        problems.append("the model found no singular window with re-seeding off")
    if any(start < enable_cycle for start, _, _ in events):
        problems.append("the model re-seeded with re-seeding off")
    if not any(enable_cycle <= start < enable_cycle + RESEED_WITHIN for start, _, _ in events):
        problems.append(f"the model did not re-seed within {RESEED_WITHIN} cycles of the enable")
    if not any(start == fsync_cycle for start, _, _ in events):
        problems.append("the model did not re-seed on the frozen taps")
    for problem in problems:
        print(f"gen: {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
