#!/usr/bin/env python3
"""Band edges and lock point for the closed-loop chd_tr test."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tr"))
import tr_model  # noqa: E402

BASE_BLOCKS = 512
METRIC_SHIFT = 4
SCAN_STEPS = 32


def rotate(low, high, delay, symbols_per_beat):
    """Apply a delay in samples the way the testbench does, with its rounding."""
    points = 4 * symbols_per_beat
    low_bins, high_bins = tr_model.band_bins(symbols_per_beat)
    signed_high = high_bins - points
    limit = 2 ** (tr_model.SPECTRUM_BITS - 1)

    def quantize(values):
        re = np.clip(np.where(values.real >= 0, np.floor(values.real + 0.5),
                              np.ceil(values.real - 0.5)), -limit, limit - 1)
        im = np.clip(np.where(values.imag >= 0, np.floor(values.imag + 0.5),
                              np.ceil(values.imag - 0.5)), -limit, limit - 1)
        return re + 1j * im

    low = quantize(low * np.exp(-2j * np.pi * low_bins * delay / points))
    high = quantize(high * np.exp(-2j * np.pi * signed_high * delay / points))
    return low, high


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--symbols-per-beat", type=int, default=16)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    p = args.symbols_per_beat
    rng = np.random.default_rng(args.seed)
    signal = tr_model.channel_signal(rng, 2 * p * (BASE_BLOCKS + 2), snr_db=20.0)
    lows, highs = tr_model.block_edges(signal, p, BASE_BLOCKS, 1.0)
    rms = np.sqrt(np.mean(np.abs(np.array(lows + highs)) ** 2))
    lows, highs = tr_model.block_edges(signal, p, BASE_BLOCKS, 1200.0 / rms)

    # Lock point: stable zero crossing of the mean error over the delay
    detector = tr_model.Detector(METRIC_SHIFT)
    curve, real = [], []
    for step in range(SCAN_STEPS):
        delay = step / SCAN_STEPS
        errors, det_re = [], []
        for block in range(BASE_BLOCKS):
            low, high = rotate(lows[block], highs[block], delay, p)
            result = detector.step(low, high)
            errors.append(result["error"])
            det_re.append(np.sign(result["det"][0]))
        curve.append(np.mean(errors[8:]))
        real.append(np.mean(det_re[8:]))
    print("tr_loop gen: model S-curve " + " ".join(f"{value / 2 ** 14:+.2f}" for value in curve))
    lock = None
    for step in range(SCAN_STEPS):
        following = (step + 1) % SCAN_STEPS
        if curve[step] > 0 >= curve[following] and real[step] > 0:
            fraction = curve[step] / (curve[step] - curve[following])
            lock = (step + fraction) / SCAN_STEPS
    if lock is None:
        print("tr_loop gen: FAIL no stable lock point in the model")
        return 1
    lock = (lock + 0.5) % 1.0 - 0.5
    print(f"tr_loop gen: model lock point D0 = {lock:+.4f} sample")

    with open(os.path.join(args.out, "base.txt"), "w") as handle:
        for low, high in zip(lows, highs):
            fields = []
            for pol in range(2):
                for bin_index in range(low.shape[1]):
                    fields += [int(low[pol, bin_index].real), int(low[pol, bin_index].imag),
                               int(high[pol, bin_index].real), int(high[pol, bin_index].imag)]
            handle.write(" ".join(str(value) for value in fields) + "\n")
    with open(os.path.join(args.out, "config.txt"), "w") as handle:
        handle.write(f"{BASE_BLOCKS} {METRIC_SHIFT} {int(round(lock * 2 ** 20))}\n")
    print(f"tr_loop gen: {BASE_BLOCKS} base band edges at P = {p}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
