#!/usr/bin/env python3
"""Centre search sweep of the reference model over seeds."""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import reference  # noqa: E402

import search_gen  # noqa: E402

# Blocks that pass between two decisions while the power pipeline drains
GAP_BLOCKS = 12


def search(symbols_per_beat, offset_hz, seed):
    """Centre, stop and valid beats of one search on the test link."""
    samples = 2 * symbols_per_beat
    beats = int(2 * search_gen.search_beats(offset_hz, symbols_per_beat))
    field, _ = search_gen.segment(offset_hz, beats, symbols_per_beat, seed)
    rule = reference.BandCentring(samples, search_gen.BLOCKS_LOG2)
    previous = np.zeros((2, samples))
    skip = 0
    used = beats
    for beat in range(beats):
        spectrum = np.fft.fft(np.concatenate((previous, field[beat]), axis=1), axis=1)
        previous = field[beat]
        if skip:
            skip -= 1
            continue
        decisions = len(rule.path)
        rule.block(spectrum)
        if rule.done:
            used = beat + 1
            break
        if len(rule.path) != decisions:
            skip = GAP_BLOCKS
    return rule.centre, rule.done, [centre for centre, _, _ in rule.path], used


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--symbols-per-beat", type=int, default=128)
    parser.add_argument("--seeds", type=int, default=40)
    parser.add_argument("--offsets-ghz", default="-2.5,0,2.5")
    args = parser.parse_args()
    p = args.symbols_per_beat
    counts = []
    misses = 0
    for offset in [float(value) * 1e9 for value in args.offsets_ghz.split(",")]:
        bins = search_gen.carrier_bins(offset, p, 64e9)
        for seed in range(1, args.seeds + 1):
            centre, done, path, used = search(p, offset, seed)
            good = done and abs(centre - bins) <= 0.5 + 1e-9
            misses += not good
            counts.append(used)
            print("sweep: P = %d, %+.2f GHz, seed %d, centre %d%s, %d valid beats, path %s"
                  % (p, offset / 1e9, seed, centre, "" if good else " MISS", used, path),
                  flush=True)
    print("sweep: P = %d, %d searches, %d more than half a bin off, valid beats mean %.0f, "
          "most %d, %.0f at %.0f %% duty" % (p, len(counts), misses, np.mean(counts), max(counts),
                                             max(counts) / search_gen.DUTY,
                                             100 * search_gen.DUTY))


if __name__ == "__main__":
    main()
