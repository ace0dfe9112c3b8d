#!/usr/bin/env python3
"""Phase continuity and tracking quality of the chd_cpr output log."""

import argparse
import os

import numpy as np

SETTLE_BEATS = 4
MAX_RMS_ERROR = 0.2
LEVEL_TOLERANCE = 0.03


def main(max_rms=MAX_RMS_ERROR):
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--symbols-per-beat", type=int, default=16)
    parser.add_argument("--log", default="out.txt")
    args = parser.parse_args()
    p = args.symbols_per_beat

    points = np.load(os.path.join(args.out, "points.npy"))
    breaks = set(np.load(os.path.join(args.out, "breaks.npy")).tolist())
    rows = []
    with open(os.path.join(args.out, args.log)) as handle:
        for line in handle:
            if line.strip():
                rows.append([int(v) for v in line.split()])
    if not rows:
        raise SystemExit("cpr check: no output beats logged")
    print(f"cpr check: {len(rows)} output beats from {args.log}")

    failures = 0
    previous_beat = None
    previous_offset = [None, None]
    run_length = 0
    jumps = 0
    errors = []
    levels = []
    targets = []
    for row in rows:
        beat = row[1]
        values = np.array(row[2:], dtype=np.int64).reshape(4, p)
        # A reset of the loop or the datapath restarts the unwrapped phase
        if previous_beat is None or beat != previous_beat + 1 or beat in breaks:
            run_length = 0
            previous_offset = [None, None]
        run_length += 1
        previous_beat = beat
        for pol in range(2):
            symbol = values[2 * pol] + 1j * values[2 * pol + 1]
            sent = points[pol, beat * p:(beat + 1) * p]
            error = np.angle(symbol * np.conj(sent))
            offset = int(np.round(np.median(np.round(error / (np.pi / 2)) % 4)))
            residual = np.angle(symbol * np.conj(sent) * np.exp(-1j * np.pi / 2 * offset))
            if run_length > SETTLE_BEATS:
                errors.extend(residual.tolist())
                levels.extend(np.abs(values[2 * pol]).tolist() + np.abs(values[2 * pol + 1]).tolist())
                targets.extend(np.abs(sent.real).tolist() + np.abs(sent.imag).tolist())
            if (previous_offset[pol] is not None and run_length > SETTLE_BEATS
                    and offset != previous_offset[pol]):
                jumps += 1
                print(f"cpr check: quadrant jump at beat {beat} of polarization {pol}, "
                      f"{previous_offset[pol]} to {offset}")
            previous_offset[pol] = offset

    rms = float(np.sqrt(np.mean(np.square(errors))))
    mean_level = float(np.mean(levels))
    target_level = float(np.mean(targets))
    print(f"cpr check: {jumps} quadrant jumps, RMS phase error {rms:.4f} rad, "
          f"mean |coordinate| {mean_level:.1f} against {target_level:.1f} sent")
    if jumps:
        failures += 1
    if rms > max_rms:
        print(f"cpr check: RMS phase error above {max_rms}")
        failures += 1
    if abs(mean_level / target_level - 1) > LEVEL_TOLERANCE:
        print(f"cpr check: mean coordinate not within {LEVEL_TOLERANCE:.0%} of the sent level")
        failures += 1
    if failures:
        raise SystemExit(1)
    print("cpr check: passed")


if __name__ == "__main__":
    main()
