# Stimulus for the testbench self-test

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import vectors  # noqa: E402

BEATS = 300


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--symbols-per-beat", type=int, default=16)
    options = parser.parse_args()
    out = pathlib.Path(options.out)
    out.mkdir(parents=True, exist_ok=True)
    for stale in ("adc_seen.hex", "adc_log.txt", "adc_duty.txt", "llr.txt"):
        (out / stale).unlink(missing_ok=True)

    # Write random lane codes
    samples = 2 * options.symbols_per_beat
    rng = np.random.default_rng(options.seed)
    codes = rng.integers(-128, 128, size=(4, BEATS * samples)).astype(np.int8)
    beats = vectors.write_adc(out / "adc.hex", codes, samples)
    print("gen: %d ADC beats of %d samples in %s" % (beats, samples, out))


if __name__ == "__main__":
    main()
