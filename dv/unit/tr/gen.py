#!/usr/bin/env python3
"""Detector S-curve stimulus and expected values for the chd_tr unit test."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import tr_model  # noqa: E402

SAMPLE_RATE_GHZ = 128.0
DELAYS = 16
BLOCKS_PER_DELAY = 24
METRIC_SHIFT = 3
CONDITIONS = [
    ("offset 0 GHz", dict(offset=0.0)),
    ("offset +2.5 GHz", dict(offset=2.5 / SAMPLE_RATE_GHZ)),
    ("offset -2.5 GHz", dict(offset=-2.5 / SAMPLE_RATE_GHZ)),
    ("DGD T/2, SOP 45 deg", dict(dgd=1.0, sop_degrees=45.0)),
]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--symbols-per-beat", type=int, default=16)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    p = args.symbols_per_beat
    samples = 2 * p * (BLOCKS_PER_DELAY + 2)
    detector = tr_model.Detector(METRIC_SHIFT)
    scale = None
    edge_lines, expect_lines = [], []
    failures = 0
    for index, (name, channel) in enumerate(CONDITIONS):
        errors, metrics, det_re = [], [], []
        for step in range(DELAYS):
            rng = np.random.default_rng(args.seed * 100 + index)
            signal = tr_model.channel_signal(rng, samples, delay=step / DELAYS, **channel)
            if scale is None:
                lows, highs = tr_model.block_edges(signal, p, BLOCKS_PER_DELAY, 1.0)
                rms = np.sqrt(np.mean(np.abs(np.array(lows + highs)) ** 2))
                scale = 1200.0 / rms
            lows, highs = tr_model.block_edges(signal, p, BLOCKS_PER_DELAY, scale)
            delay_errors, delay_metrics, delay_re = [], [], []
            for low, high in zip(lows, highs):
                result = detector.step(low, high)
                fields = []
                for pol in range(2):
                    for bin_index in range(low.shape[1]):
                        fields += [int(low[pol, bin_index].real), int(low[pol, bin_index].imag),
                                   int(high[pol, bin_index].real), int(high[pol, bin_index].imag)]
                edge_lines.append(" ".join(str(value) for value in fields))
                expect_lines.append(f"{result['error']} {result['error_real']} {result['metric']} "
                                    f"{int(result['metric_valid'])}")
                delay_errors.append(result["error"] / 2 ** tr_model.ERROR_FRAC_BITS)
                delay_metrics.append(result["metric"] / 2 ** tr_model.LOG_FRAC_BITS)
                delay_re.append(np.sign(result["det"][0]))
            # Skip the first blocks after each delay step
            errors.append(np.mean(delay_errors[4:]))
            metrics.append(np.mean(delay_metrics[4:]))
            det_re.append(np.mean(delay_re[4:]))
        errors = np.array(errors)
        print(f"tr gen: {name}: S-curve " + " ".join(f"{value:+.2f}" for value in errors))
        # Check the model's S-curve: both signs reached, a stable crossing, steady metric
        amplitude_ok = errors.max() > 0.25 and errors.min() < -0.25
        stable = [k for k in range(DELAYS)
                  if errors[k] > 0 >= errors[(k + 1) % DELAYS] and det_re[k] > 0]
        spread = max(metrics) - min(metrics)
        print(f"tr gen: {name}: stable crossing after delay steps {stable}, "
              f"metric spread {spread:.2f} (log2)")
        if not amplitude_ok or not stable or spread > 1.0:
            print(f"tr gen: FAIL model S-curve for {name}")
            failures += 1
    with open(os.path.join(args.out, "edges.txt"), "w") as handle:
        handle.write("\n".join(edge_lines) + "\n")
    with open(os.path.join(args.out, "expected.txt"), "w") as handle:
        handle.write("\n".join(expect_lines) + "\n")
    with open(os.path.join(args.out, "config.txt"), "w") as handle:
        handle.write(f"{len(edge_lines)} {METRIC_SHIFT}\n")
    print(f"tr gen: {len(edge_lines)} band edges at P = {p}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
