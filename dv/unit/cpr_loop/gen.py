#!/usr/bin/env python3
"""Stimulus for the closed fine frequency loop through chd_foe and chd_cpr."""

import argparse
import os

import numpy as np

import framing

SYMBOL_RATE = 64e9
LINEWIDTH = 500e3
OFFSET = 0.002
SNR_DB = 16.0
QAM_SNR_DB = 21.0
QAM_UNIT = 256.0
BEATS = 2000


def main(qam=False):
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--symbols-per-beat", type=int, default=16)
    args = parser.parse_args()
    p = args.symbols_per_beat
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(args.seed)

    # Carrier offset and laser phase noise
    total = BEATS * p
    sigma_phase = np.sqrt(2 * np.pi * LINEWIDTH / SYMBOL_RATE)
    carrier = np.cumsum(rng.standard_normal(total)) * sigma_phase
    carrier += 2 * np.pi * OFFSET * np.arange(total)

    # Draw QPSK points, or 16QAM superframes with corner training words and pilots
    quadrant = rng.integers(0, 4, (2, total))
    if qam:
        superframes = -(-total // framing.SUPERFRAME)
        points = QAM_UNIT * framing.stream(superframes, "16qam", args.seed)["points"][:, :total]
        noise_sigma = np.sqrt(np.mean(np.abs(points) ** 2) / (2 * 10 ** (QAM_SNR_DB / 10)))
    else:
        points = 724.0 * np.exp(1j * (np.pi / 4 + np.pi / 2 * quadrant))
        noise_sigma = 724.0 / np.sqrt(2 * 10 ** (SNR_DB / 10))
    static = rng.uniform(0, 2 * np.pi, 2)

    # Received symbols with noise
    received = points * np.exp(1j * (carrier[None, :] + static[:, None]))
    received += noise_sigma * (rng.standard_normal((2, total)) + 1j * rng.standard_normal((2, total)))
    re = np.clip(np.rint(received.real), -2048, 2047).astype(np.int64)
    im = np.clip(np.rint(received.imag), -2048, 2047).astype(np.int64)

    with open(os.path.join(args.out, "beats.txt"), "w") as handle:
        for beat in range(BEATS):
            s = slice(beat * p, (beat + 1) * p)
            values = np.concatenate([re[0, s], im[0, s], re[1, s], im[1, s]])
            handle.write(" ".join(str(int(v)) for v in values) + "\n")
    with open(os.path.join(args.out, "config.txt"), "w") as handle:
        handle.write(f"{BEATS} {int(round(OFFSET * (1 << 24)))} {1 if qam else 0}\n")
    np.save(os.path.join(args.out, "points.npy"), points)
    np.save(os.path.join(args.out, "breaks.npy"), np.zeros(0, dtype=np.int64))
    print(f"cpr_loop gen: {'16QAM' if qam else 'QPSK'}, {BEATS} beats at P = {p}, "
          f"offset {OFFSET} turn per symbol")


if __name__ == "__main__":
    main()
