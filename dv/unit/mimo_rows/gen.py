#!/usr/bin/env python3
"""Row test of chd_mimo_rows on its own: random, full-scale, orthogonal and parallel rows,
rows near the threshold at every normalizing shift, and soft resets."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "mimo_common"))
from mimo_model import TAPS, row_terms, rows_parallel  # noqa: E402
from schedule import ROW_DELAY, arguments  # noqa: E402

TAP_MIN = -2048
TAP_MAX = 2047
SUM_MIN = TAPS * TAP_MIN
SUM_MAX = TAPS * TAP_MAX
NEAR_CASES = 600
NEAR_MARGIN = 0.02


def spread(total):
    """Fifteen taps that sum to total."""
    base = total // TAPS
    taps = np.full(TAPS, base, dtype=np.int64)
    taps[:total - base * TAPS] += 1
    return taps


def taps_from_sums(sums):
    """Taps [filter][tap][re, im] whose filter sums are the given complex values."""
    taps = np.zeros((4, TAPS, 2), dtype=np.int64)
    for f, value in enumerate(sums):
        taps[f, :, 0] = spread(int(np.clip(round(value.real), SUM_MIN, SUM_MAX)))
        taps[f, :, 1] = spread(int(np.clip(round(value.imag), SUM_MIN, SUM_MAX)))
    return taps


def shift_of(taps):
    """Normalizing shift of the row terms."""
    _, _, ex, ey = row_terms(taps)
    return max(0, max(ex, ey).bit_length() - 11)


def margin_of(taps, threshold):
    """Relative distance of the normalized compare from its threshold."""
    dr, di, ex, ey = row_terms(taps)
    s = shift_of(taps)
    dr, di, ex, ey = dr >> s, di >> s, ex >> s, ey >> s
    limit = threshold * ex * ey
    return (256 * (dr * dr + di * di) - limit) / limit if limit else np.inf


def near_case(rng, threshold):
    """Rows whose squared correlation is close to threshold / 256, at a random scale."""
    scale = 2.0 ** rng.uniform(2, 14.9)
    x = (rng.normal(size=2) + 1j * rng.normal(size=2))
    x /= np.linalg.norm(x)
    perp = np.array([-np.conj(x[1]), np.conj(x[0])])
    target = np.clip(threshold / 256 * (1 + rng.uniform(-0.03, 0.03)), 0, 1)
    y = np.sqrt(target) * x * np.exp(1j * rng.uniform(0, 2 * np.pi)) \
        + np.sqrt(1 - target) * perp * np.exp(1j * rng.uniform(0, 2 * np.pi))
    gain_y = 2.0 ** rng.uniform(-1, 1)
    return taps_from_sums(np.concatenate([x, y * gain_y]) * scale)


def fixed_cases():
    """Full-scale, orthogonal, parallel and zero rows."""
    cases = []
    low = np.full((4, TAPS, 2), TAP_MIN, dtype=np.int64)
    cases.append(("all taps at the low limit", low))
    cases.append(("all taps at the high limit", np.full((4, TAPS, 2), TAP_MAX, dtype=np.int64)))
    mixed = low.copy()
    mixed[[1, 3]] = TAP_MAX
    cases.append(("xy and yy at the high limit, xx and yx at the low", mixed))
    opposite = low.copy()
    opposite[2:, :, 1] = TAP_MAX
    cases.append(("full scale with Y's imaginary parts opposite", opposite))
    spike = np.zeros((4, TAPS, 2), dtype=np.int64)
    spike[0, 7, 0] = 1024
    spike[3, 7, 0] = 1024
    cases.append(("centre spike", spike))
    singular = np.zeros((4, TAPS, 2), dtype=np.int64)
    singular[0, 7, 0] = 1024
    singular[2, 7, 0] = 1024
    cases.append(("both rows on the X input", singular))
    rng = np.random.default_rng(7)
    x = rng.integers(TAP_MIN + 1, TAP_MAX + 1, size=(2, TAPS, 2))
    orthogonal = np.zeros((4, TAPS, 2), dtype=np.int64)
    orthogonal[0:2] = x
    orthogonal[3, :, 0] = x[0, :, 0]
    orthogonal[3, :, 1] = -x[0, :, 1]
    orthogonal[2, :, 0] = -x[1, :, 0]
    orthogonal[2, :, 1] = x[1, :, 1]
    cases.append(("orthogonal full-range rows", orthogonal))
    same = orthogonal.copy()
    same[2:] = same[:2]
    cases.append(("identical full-range rows", same))
    zero_y = orthogonal.copy()
    zero_y[2:] = 0
    cases.append(("zero Y row", zero_y))
    cases.append(("zero taps", np.zeros((4, TAPS, 2), dtype=np.int64)))
    small = np.zeros((4, TAPS, 2), dtype=np.int64)
    small[:, 0, :] = [[1, 0], [0, 1], [1, 1], [0, 1]]
    cases.append(("sums of one", small))
    return cases


def main():
    args = arguments()
    rng = np.random.default_rng(args.seed)
    cycles = []  # (clear, threshold, taps)

    # Hold each fixed case over several thresholds
    for name, taps in fixed_cases():
        for threshold in (0, 1, 192, 255):
            cycles += [(0, threshold, taps)] * 3
        print(f"gen: {name}: shift {shift_of(taps)}, parallel at 192 {rows_parallel(taps, 192)}")

    # Change the taps and threshold in every cycle
    for _ in range(2000):
        taps = rng.integers(TAP_MIN, TAP_MAX + 1, size=(4, TAPS, 2))
        if rng.random() < 0.3:
            taps[2:] = taps[:2] >> int(rng.integers(0, 3))
        cycles.append((0, int(rng.integers(0, 256)), taps >> int(rng.integers(0, 11))))

    # Rows close to the threshold, one cycle each
    near = 0
    shifts = set()
    while near < NEAR_CASES:
        threshold = int(rng.integers(1, 256))
        taps = near_case(rng, threshold)
        if abs(margin_of(taps, threshold)) <= NEAR_MARGIN:
            cycles.append((0, threshold, taps))
            shifts.add(shift_of(taps))
            near += 1

    # Soft resets of one and three cycles inside a run of parallel rows
    parallel = fixed_cases()[5][1]
    for length in (1, 3):
        cycles += [(0, 192, parallel)] * 20
        cycles += [(1, 192, parallel)] * length
        cycles += [(0, 192, parallel)] * 30
    cycles += [(0, 192, parallel)] * ROW_DELAY

    # Expected flag: the taps of ROW_DELAY cycles before, with no soft reset since
    expected = []
    last_clear = -1
    for cycle in range(len(cycles)):
        source = cycle - ROW_DELAY
        ok = source >= 0 and last_clear < source
        expected.append(int(ok and rows_parallel(cycles[source][2], cycles[source][1])))
        if cycles[cycle][0]:
            last_clear = cycle
    print(f"gen: {len(cycles)} cycles, {sum(expected)} with parallel rows, {near} near the "
          f"threshold (within {100 * NEAR_MARGIN:.0f} %) at shifts {sorted(shifts)}")

    os.makedirs(args.out, exist_ok=True)
    mask = (1 << 12) - 1
    with open(os.path.join(args.out, "stim.txt"), "w") as handle:
        handle.write(f"{len(cycles)}\n")
        for (clear, threshold, taps), flag in zip(cycles, expected):
            word = 0
            for f in range(4):
                for k in range(TAPS):
                    element = ((int(taps[f, k, 0]) & mask) << 12) | (int(taps[f, k, 1]) & mask)
                    word |= element << (24 * (f * TAPS + k))
            handle.write(f"{clear} {threshold} {flag} {word:x}\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
