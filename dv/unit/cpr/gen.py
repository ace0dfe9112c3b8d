#!/usr/bin/env python3
"""Stimulus and expected values for the chd_cpr unit test."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cordic"))
import carrier_model as model  # noqa: E402

SYMBOL_RATE = 64e9
LINEWIDTH = 500e3
RESIDUAL_OFFSET = 20e6
SNR_DB = 16.0
QAM_SNR_DB = 21.0
FRAME_SYMBOLS = 1024
TRAINING_SYMBOLS = 64
PILOT_SPACING = 64
BEATS = 2400
RESET_BEAT = 1300
LOOP_RESET_BEAT = 600
RESET_CYCLES = 3


def transmitted(rng, total, qam):
    """Sent points (unit QamUnit or QPSK level) and their quadrants."""
    quadrant = rng.integers(0, 4, (2, total))
    if not qam:
        return 724.0 * np.exp(1j * (np.pi / 4 + np.pi / 2 * quadrant)), quadrant
    levels = np.array([1, 3])
    inner = rng.choice(levels, (2, total)) + 1j * rng.choice(levels, (2, total))
    index = np.arange(total) % FRAME_SYMBOLS
    known = (index < TRAINING_SYMBOLS) | (index % PILOT_SPACING == 0)
    inner[:, known] = 3 + 3j
    points = 256.0 * inner * np.exp(1j * np.pi / 2 * quadrant)
    return points, quadrant


def main(qam=False, jumps=(), snr_db=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--symbols-per-beat", type=int, default=16)
    args = parser.parse_args()
    p = args.symbols_per_beat
    levels = int(np.log2(p // 8))
    slope_latency = 36 + levels
    output_latency = 54 + levels
    difference_cycle = 33
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(args.seed)

    # QPSK with laser phase noise, a residual offset and noise
    total = BEATS * p
    sigma_phase = np.sqrt(2 * np.pi * LINEWIDTH / SYMBOL_RATE)
    walk = np.cumsum(rng.standard_normal(total)) * sigma_phase
    ramp = 2 * np.pi * RESIDUAL_OFFSET / SYMBOL_RATE * np.arange(total)
    carrier = walk + ramp
    for beat, symbol, angle in jumps:
        carrier[beat * p + symbol % p:] += angle
    print(f"cpr gen: {'16QAM' if qam else 'QPSK'}, {BEATS} beats at P = {p}, phase noise {sigma_phase:.4f} rad per symbol, "
          f"carrier moves {(carrier[-1] - carrier[0]) / (2 * np.pi):+.2f} turns")
    points, quadrant = transmitted(rng, total, qam)
    static = rng.uniform(0, 2 * np.pi, 2)
    if snr_db is None:
        snr_db = QAM_SNR_DB if qam else SNR_DB
    noise_sigma = np.sqrt(np.mean(np.abs(points) ** 2) / (2 * 10 ** (snr_db / 10)))
    received = points * np.exp(1j * (carrier[None, :] + static[:, None]))
    received += noise_sigma * (rng.standard_normal((2, total)) + 1j * rng.standard_normal((2, total)))
    mag = np.minimum(np.rint(np.abs(received)), 4095).astype(np.int64)
    phase = np.rint(np.angle(received) / (2 * np.pi) * 4096).astype(np.int64) & 0xFFF

    # Schedule with random gaps and one soft reset in traffic
    schedule = []
    beat = 0
    while beat < BEATS:
        if beat == RESET_BEAT:
            for _ in range(RESET_CYCLES):
                schedule.append((1, beat, 1, 0))
                beat += 1
            continue
        if rng.random() < 0.25:
            schedule.append((0, -1, 0, 0))
        schedule.append((1, beat, 0, 1 if beat == LOOP_RESET_BEAT else 0))
        beat += 1
    schedule += [(0, -1, 0, 0)] * (output_latency + 10)

    # Run the model cycle by cycle
    pols = [model.CprPol(p), model.CprPol(p)]
    outputs = []
    slopes = []
    reset_cycles = [c for c, row in enumerate(schedule) if row[2]]
    loop_cycles = [c for c, row in enumerate(schedule) if row[3]]
    breaks = []
    last_difference = -1
    flagged = 0
    for cycle, (valid, index, reset, _) in enumerate(schedule):
        if reset:
            for pol in pols:
                pol.reset()
            # A soft reset also drops a loop reset that is still pending
            last_difference = cycle
            continue
        if not valid:
            continue

        # A loop reset clears what the next difference and carry stages would read
        releasing = pols[0].held is not None
        restart = releasing and any(
            last_difference <= r < cycle + difference_cycle for r in loop_cycles)
        beat_slice = slice(index * p, (index + 1) * p)
        results = [pols[q].push(mag[q, beat_slice], phase[q, beat_slice], qam, restart)
                   for q in range(2)]
        if results[0] is None:
            continue
        last_difference = cycle + difference_cycle
        released = index - 1
        if restart:
            breaks.append(released)
        flushed_out = any(cycle < r <= cycle + output_latency for r in reset_cycles)
        flushed_slope = any(cycle < r <= cycle + slope_latency for r in reset_cycles)
        if not flushed_slope:
            slopes.append((cycle + slope_latency, model.cpr_slope(results[0][2], results[1][2])))
        if not flushed_out:
            outputs.append((cycle + output_latency, released, results[0][0], results[0][1],
                            results[1][0], results[1][1], results[0][4], results[1][4]))
            flagged += int(results[0][4].sum() + results[1][4].sum())

    with open(os.path.join(args.out, "schedule.txt"), "w") as handle:
        for valid, index, reset, loop_reset in schedule:
            handle.write(f"{valid} {index} {reset} {loop_reset}\n")
    with open(os.path.join(args.out, "beats.txt"), "w") as handle:
        for index in range(BEATS):
            s = slice(index * p, (index + 1) * p)
            values = np.concatenate([mag[0, s], phase[0, s], mag[1, s], phase[1, s]])
            handle.write(" ".join(str(int(v)) for v in values) + "\n")
    with open(os.path.join(args.out, "expected.txt"), "w") as handle:
        for cycle, released, x0, y0, x1, y1, m0, m1 in outputs:
            values = np.concatenate([x0, y0, x1, y1, m0, m1])
            handle.write(f"{cycle} {released} " + " ".join(str(int(v)) for v in values) + "\n")
    with open(os.path.join(args.out, "slopes.txt"), "w") as handle:
        for cycle, slope in slopes:
            handle.write(f"{cycle} {slope}\n")
    np.save(os.path.join(args.out, "quadrant.npy"), quadrant)
    np.save(os.path.join(args.out, "points.npy"), points)
    np.save(os.path.join(args.out, "breaks.npy"), np.array(breaks, dtype=np.int64))
    with open(os.path.join(args.out, "config.txt"), "w") as handle:
        handle.write(f"{1 if qam else 0}\n")
    print(f"cpr gen: {len(schedule)} cycles, {len(outputs)} expected output beats, "
          f"{len(slopes)} expected slopes, {flagged} marginal sub-blocks")


if __name__ == "__main__":
    main()
