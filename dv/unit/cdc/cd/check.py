#!/usr/bin/env python3
"""Residual dispersion of the compensated RRC signal."""

import argparse
import os
import sys

import numpy as np

# Compensated signal against the matched-filtered transmit signal
MIN_SNR_DB = 25.0
# Skip blocks that mix two segments
SKIP_BLOCKS = 2


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--symbols-per-beat", type=int, default=16)
    args = parser.parse_args()
    samples = 2 * args.symbols_per_beat

    blocks = {}
    with open(os.path.join(args.out, "out_dump.txt")) as handle:
        for line in handle:
            values = [int(v) for v in line.split()]
            _, tag, window = values[:3]
            pairs = np.array(values[3:]).reshape(2, samples + 1, 2)
            blocks[tag] = (window, pairs[..., 0] + 1j * pairs[..., 1])
    if not blocks:
        sys.exit("check: no output blocks in the dump")

    failed = False
    checked = 0
    with open(os.path.join(args.out, "segments.txt")) as handle:
        segments = [tuple(int(v) for v in line.split()) for line in handle]
    for index, cd, first, beats in segments:
        reference = np.load(os.path.join(args.out, f"reference_{index}.npy"))
        signal = np.load(os.path.join(args.out, f"signal_{index}.npy"))
        length = reference.shape[1]
        error = power = raw_error = 0.0
        for beat in range(SKIP_BLOCKS, beats):
            tag = (first + beat) & 0xFFFF
            if tag not in blocks or blocks[tag][0] != 0:
                continue
            out = blocks[tag][1][:, :samples]
            # The kept half is delayed by S/2 samples
            times = (beat * samples + np.arange(samples) - samples // 2) % length
            error += np.sum(np.abs(out - reference[:, times]) ** 2)
            raw_error += np.sum(np.abs(signal[:, times] - reference[:, times]) ** 2)
            power += np.sum(np.abs(reference[:, times]) ** 2)
        if power == 0:
            continue
        checked += 1
        snr = 10 * np.log10(power / error)
        raw = 10 * np.log10(power / raw_error)
        verdict = "ok" if snr >= MIN_SNR_DB else "FAIL"
        print(f"check: segment {index}, {cd:+d} ps/nm: SNR {snr:.1f} dB after compensation, "
              f"{raw:.1f} dB before ({verdict}, limit {MIN_SNR_DB} dB)")
        failed |= snr < MIN_SNR_DB
    if checked == 0:
        sys.exit("check: no segment could be checked")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
