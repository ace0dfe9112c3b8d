#!/usr/bin/env python3
"""Stimulus and expected values for the CORDIC instances."""

import argparse
import os

import numpy as np

import carrier_model as model

VECTORS = 2000

CASES = [
    ("foe_polar", model.FOE_POLAR, 64, 1.0, 1.0),
    ("foe_coarse", model.FOE_COARSE, 1024, 3.0, None),
    ("cpr_phasor", model.CPR_PHASOR, 64, None, 3.0),
    ("cpr_angle", model.CPR_ANGLE, 1024, 4.0, None),
    ("cpr_output", model.CPR_OUTPUT, 64, None, 2.0),
]


def stimulus(rng, settings, floor):
    vectoring, width, _, phase_width, _, _, compensate = settings
    top = (1 << (width - 1)) - 1
    if vectoring:
        corners = [(top, 0), (-top - 1, 0), (0, top), (0, -top - 1), (top, top),
                   (-top - 1, -top - 1), (floor, 0), (-floor, 1), (top, -top - 1)]
        x = rng.integers(-top - 1, top + 1, VECTORS)
        y = rng.integers(-top - 1, top + 1, VECTORS)
        small = rng.random(VECTORS) < 0.3
        x[small] //= 32
        y[small] //= 32
        x[:len(corners)] = [c[0] for c in corners]
        y[:len(corners)] = [c[1] for c in corners]
        z = np.zeros(VECTORS, dtype=np.int64)
    else:
        gain = 1.0 if compensate else model.cordic_gain(settings[2])
        x = rng.integers(floor, int(top / gain) + 1, VECTORS)
        y = np.zeros(VECTORS, dtype=np.int64)
        z = rng.integers(0, 1 << phase_width, VECTORS)
        z[:8] = np.arange(8) << (phase_width - 3)
    return x, y, z


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--symbols-per-beat", type=int, default=16)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(args.seed)

    for name, settings, floor, angle_bound, coord_bound in CASES:
        vectoring, width, stages, phase_width, _, _, compensate = settings
        x, y, z = stimulus(rng, settings, floor)
        out_x, out_y, out_z = model.cordic(x, y, z, settings)
        gain = 1.0 if compensate else model.cordic_gain(stages)
        top = (1 << (width - 1)) - 1

        # Accuracy check of the model against floating point
        checked = np.hypot(x, y) >= floor
        if vectoring:
            angle = np.arctan2(y, x) / (2 * np.pi) * (1 << phase_width)
            error = (out_z - angle + (1 << (phase_width - 1))) % (1 << phase_width) \
                - (1 << (phase_width - 1))
            worst = np.abs(error[checked]).max()
            print(f"{name}: worst angle error {worst:.3f} LSB, bound {angle_bound}")
            if worst > angle_bound:
                raise SystemExit(f"{name}: model angle error above the documented bound")
            if coord_bound is not None:
                magnitude = np.hypot(x, y) * gain
                inside = checked & (magnitude < top)
                worst = np.abs(out_x - magnitude)[inside].max()
                print(f"{name}: worst magnitude error {worst:.3f} LSB, bound {coord_bound}")
                if worst > coord_bound:
                    raise SystemExit(f"{name}: model magnitude error above the bound")
        else:
            angle = z / (1 << phase_width) * 2 * np.pi
            worst = max(np.abs(out_x - gain * x * np.cos(angle)).max(),
                        np.abs(out_y - gain * x * np.sin(angle)).max())
            print(f"{name}: worst coordinate error {worst:.3f} LSB, bound {coord_bound}")
            if worst > coord_bound:
                raise SystemExit(f"{name}: model coordinate error above the bound")

        # Write one vector per line with an ideal reference for the testbench
        ideal_x = np.rint(gain * np.hypot(x, y)) if vectoring else \
            np.rint(gain * x * np.cos(z / (1 << phase_width) * 2 * np.pi))
        ideal_y = np.zeros_like(ideal_x) if vectoring else \
            np.rint(gain * x * np.sin(z / (1 << phase_width) * 2 * np.pi))
        ideal_z = np.rint(np.arctan2(y, x) / (2 * np.pi) * (1 << phase_width)) \
            % (1 << phase_width) if vectoring else np.zeros_like(ideal_x)
        with open(os.path.join(args.out, f"{name}.txt"), "w") as handle:
            for row in zip(x, y, z, out_x, out_y, out_z, ideal_x.astype(int),
                           ideal_y.astype(int), ideal_z.astype(int), checked.astype(int)):
                handle.write(" ".join(str(int(v)) for v in row) + "\n")
        print(f"{name}: wrote {VECTORS} vectors")


if __name__ == "__main__":
    main()
