#!/usr/bin/env python3
"""Compare the chd_foe output log with the model."""

import argparse
import bisect
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cordic"))
import carrier_model as model  # noqa: E402

NCO_OFFSET = 16
LATENCY = 19


def read_rows(path):
    with open(path) as handle:
        return [[int(v) for v in line.split()] for line in handle if line.strip()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--symbols-per-beat", type=int, default=16)
    args = parser.parse_args()
    p = args.symbols_per_beat

    beats = np.array(read_rows(os.path.join(args.out, "beats.txt")), dtype=np.int64)
    inputs = read_rows(os.path.join(args.out, "in.txt"))
    outputs = read_rows(os.path.join(args.out, "out.txt"))
    freq_rows = read_rows(os.path.join(args.out, "freq.txt"))
    resets = read_rows(os.path.join(args.out, "resets.txt"))
    print(f"foe check: {len(inputs)} input beats, {len(outputs)} output beats, "
          f"{len(freq_rows)} frequency changes, {len(resets)} reset cycles")

    # Coarse thresholds of the RTL against the model, at every size and window
    thresholds = read_rows(os.path.join(args.out, "thresholds.txt"))
    threshold_failures = 0
    for size, log2, value in thresholds:
        expected_value = model.coarse_threshold(size, log2)
        if value != expected_value:
            print(f"foe check: threshold at P = {size}, window 2^{log2} is {value}, "
                  f"model {expected_value}")
            threshold_failures += 1
    pairs = sorted((row[0], row[1]) for row in thresholds)
    if pairs != [(size, log2) for size in (16, 32, 64, 128) for log2 in range(16)]:
        print("foe check: thresholds.txt does not hold every size and window")
        threshold_failures += 1
    print(f"foe check: {len(thresholds)} coarse thresholds compared, {threshold_failures} differ")

    change_cycles = [row[0] for row in freq_rows]

    def freq_at(cycle):
        index = bisect.bisect_right(change_cycles, cycle) - 1
        if index < 0:
            raise SystemExit(f"foe check: no frequency logged before cycle {cycle}")
        return freq_rows[index][1]

    reset_cycles = sorted(row[0] for row in resets)
    soft_resets = sorted(row[0] for row in resets if row[1])

    # Polar form of every beat at once
    pol_mag = []
    pol_phase = []
    for pol in range(2):
        mag, phase = model.foe_polar(beats[:, 2 * pol * p:2 * pol * p + p],
                                     beats[:, 2 * pol * p + p:2 * pol * p + 2 * p])
        pol_mag.append(mag)
        pol_phase.append(phase)

    # Expected beats: every beat not dropped or flushed by a soft reset
    expected = {}
    theta_chain = {}
    for beat, cycle, _, dropped in inputs:
        if dropped:
            continue
        if any(cycle < r <= cycle + LATENCY for r in soft_resets):
            continue
        epoch = bisect.bisect_right(reset_cycles, cycle + NCO_OFFSET)
        omega = 0 if (cycle + NCO_OFFSET) in reset_cycles else freq_at(cycle + NCO_OFFSET)
        theta = theta_chain.get(epoch, 0)
        n = np.arange(p, dtype=np.int64)
        rotation = (((theta + ((omega * n) & 0xFFFFFF) + (1 << 11)) & 0xFFFFFF) >> 12)
        theta_chain[epoch] = (theta + ((omega * p) & 0xFFFFFF)) & 0xFFFFFF
        mags = [pol_mag[pol][beat] for pol in range(2)]
        phases = [(pol_phase[pol][beat] - rotation) & 0xFFF for pol in range(2)]
        expected[beat] = (np.concatenate(mags), np.concatenate(phases))

    failures = 0
    seen = set()
    for row in outputs:
        beat = row[0]
        values = np.array(row[2:], dtype=np.int64).reshape(2 * p, 2)
        seen.add(beat)
        if beat not in expected:
            print(f"foe check: unexpected output beat {beat}")
            failures += 1
            continue
        mag, phase = expected[beat]
        if not (np.array_equal(values[:, 0], mag) and np.array_equal(values[:, 1], phase)):
            failures += 1
            if failures <= 10:
                print(f"foe check: beat {beat} differs from the model")
                print(f"  mag   {values[:4, 0]} expected {mag[:4]}")
                print(f"  phase {values[:4, 1]} expected {phase[:4]}")
    missing = sorted(set(expected) - seen)
    if missing:
        print(f"foe check: {len(missing)} expected beats missing, first {missing[:5]}")
        failures += len(missing)
    failures += threshold_failures
    print(f"foe check: {len(seen)} beats compared, {failures} failures")
    if failures or not seen:
        raise SystemExit(1)
    print("foe check: passed")


if __name__ == "__main__":
    main()
