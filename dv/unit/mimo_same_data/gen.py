#!/usr/bin/env python3
"""The same data symbols on both polarizations of a separated equalizer, which must not
re-seed although its outputs are correlated."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "mimo_common"))
from channel import qpsk, quantize, transmit  # noqa: E402
from schedule import arguments, play  # noqa: E402

SEPARATE_BEATS = 1000
SAME_BEATS = 400
AFTER_BEATS = 400
SNR_DB = 20.0
MIN_CORRELATED = 10


def main():
    args = arguments()
    p = args.symbols_per_beat
    s = 2 * p
    rng = np.random.default_rng(args.seed)

    # Y repeats X's symbols in the middle phase only
    beats = SEPARATE_BEATS + SAME_BEATS + AFTER_BEATS
    symbols = qpsk(rng, beats * p)
    first = SEPARATE_BEATS * p
    last = (SEPARATE_BEATS + SAME_BEATS) * p
    symbols[1, first:last] = symbols[0, first:last]
    samples = quantize(transmit(symbols, rng, dgd_samples=1, snr_db=SNR_DB))

    schedule = []
    phase_cycles = []
    for beat in range(beats):
        if beat in (SEPARATE_BEATS, SEPARATE_BEATS + SAME_BEATS):
            phase_cycles.append(len(schedule))
        # A bubble every ninth beat
        if beat % 9 == 4:
            schedule.append({"reseed": 1})
        schedule.append({"samples": samples[:, s * beat:s * (beat + 1), :], "out_beat": beat,
                         "reseed": 1})
    schedule += [{"reseed": 1} for _ in range(40)]
    print(f"gen: {SEPARATE_BEATS} QPSK beats, {SAME_BEATS} with the same symbols on both "
          f"polarizations and {AFTER_BEATS} more at P={p}, SNR {SNR_DB} dB, {len(schedule)} cycles")
    model, outputs, writer, events = play(args.out, p, schedule)
    os.makedirs(args.out, exist_ok=True)
    np.save(os.path.join(args.out, "symbols.npy"), symbols)
    print(f"gen: model error power at the end {model.error_power}, {len(outputs)} output beats, "
          f"re-seeds {events}")

    # Report the correlated windows of each phase
    problems = []
    bounds = [0, *phase_cycles, len(schedule)]
    names = ("separate symbols", "same symbols", "separate symbols again")
    for name, start, end in zip(names, bounds, bounds[1:]):
        windows = [item for item in writer.correlated if start <= item[0] < end]
        parallel = sum(1 for _, flag, _ in windows if flag)
        highest = max((value for _, _, value in windows), default=0.0)
        print(f"gen: {len(windows)} correlated windows in cycles {start} to {end - 1} "
              f"({name}), {parallel} with parallel rows, row correlation at most {highest:.3f}")
        if name == "same symbols" and len(windows) < MIN_CORRELATED:
            problems.append(f"only {len(windows)} correlated windows with the same symbols")
    # A genuine singularity while the outputs converge may re-seed, the same symbols must not
    late = [event for event in events if event[0] >= phase_cycles[0]]
    if late:
        problems.append(f"the model re-seeded with or after the same symbols {late}")
    for problem in problems:
        print(f"gen: {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
