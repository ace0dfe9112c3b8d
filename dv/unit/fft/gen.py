#!/usr/bin/env python3
"""Stimulus and NumPy reference for the chd_fft unit testbench."""

import argparse
import math
import os

import numpy as np

WIDTH = 14
TWIDDLE_FRAC_BITS = 15
FULL = (1 << (WIDTH - 1)) - 1

# (name, inverse, schedule) of each transform, as in the testbench: the
# default schedule, the two of chd_cdc, and an unscaled inverse
TRANSFORMS = (
    ("forward", False, 0xFFFFFFFF),
    ("forward even", False, 0x55555555),
    ("inverse odd", True, 0xAAAAAAAA),
    ("inverse unscaled", True, 0x00000000),
)
NO_FLAGS = ("F",) + (0,) * len(TRANSFORMS)


def scaled(schedule, stage):
    return (schedule >> stage) & 1 == 1


def error_bound(points, schedule):
    """Worst-case error of one output component, in output LSBs.

    A stage adds at most sqrt(2)/2 of complex error per wire when it halves
    (round half up leaves 0 or 1/2 per component), and a twiddle multiplier
    adds sqrt(2)/2 of rounding plus |x| * |dW| <= 2^(Width-1-F) from the
    coefficient. Multipliers follow the odd stages below the last. An error
    on a wire after stage s reaches one output through 2^(L-1-s) paths, each
    halved by every later scaled stage.
    """
    stages = points.bit_length() - 1
    bound = 0.0
    for stage in range(stages):
        error = 0.0
        if scaled(schedule, stage):
            error += math.sqrt(2) / 2
        if stage % 2 == 1 and stage < stages - 1:
            error += math.sqrt(2) / 2 + 2.0 ** (WIDTH - 1 - TWIDDLE_FRAC_BITS)
        gain = 1.0
        for later in range(stage + 1, stages):
            gain *= 1.0 if scaled(schedule, later) else 2.0
        bound += error * gain
    return bound


def safe_radius(points, schedule, bound):
    """Input magnitude below which no stage can saturate."""
    stages = points.bit_length() - 1
    growth = 2 ** sum(1 for stage in range(stages) if not scaled(schedule, stage))
    return math.floor((FULL - bound) / growth) - 1


def dc_flags(points, schedule, amplitude):
    """Stages that saturate on a real DC input of the given amplitude."""
    stages = points.bit_length() - 1
    value = amplitude
    flags = 0
    for stage in range(stages):
        if not scaled(schedule, stage):
            value *= 2
            if value > FULL:
                flags |= 1 << stage
                value = FULL
    return flags


def reference(data, inverse, schedule, points):
    stages = points.bit_length() - 1
    count = sum(1 for stage in range(stages) if scaled(schedule, stage))
    spectrum = np.fft.ifft(data) * points if inverse else np.fft.fft(data)
    return spectrum / 2.0 ** count


def quantize(values, radius):
    """Round to integers, pulling back any point that rounding moved past radius."""
    out = np.round(values.real) + 1j * np.round(values.imag)
    over = np.abs(out) > radius
    out[over] = np.trunc(values.real[over]) + 1j * np.trunc(values.imag[over])
    return out


class Vectors:
    def __init__(self, rng, points):
        self.rng = rng
        self.points = points

    def random(self, radius):
        magnitude = radius * np.sqrt(self.rng.uniform(0.0, 1.0, self.points))
        phase = self.rng.uniform(0.0, 2 * np.pi, self.points)
        return quantize(magnitude * np.exp(1j * phase), radius)

    def impulse(self, radius, index):
        data = np.zeros(self.points, dtype=complex)
        if index % 8 == 7:
            data[:] = quantize(np.array([radius * np.exp(1j * self.rng.uniform(0, 2 * np.pi))]), radius)[0]
            return data
        position = 0 if index % 8 == 0 else int(self.rng.integers(self.points))
        value = radius * np.exp(1j * self.rng.uniform(0, 2 * np.pi))
        data[position] = quantize(np.array([value]), radius)[0]
        return data

    def tone(self, radius, index):
        n = np.arange(self.points)
        if index % 4 == 3:
            frequency = self.rng.uniform(0, self.points)
        else:
            frequency = int(self.rng.integers(self.points))
        phase = self.rng.uniform(0, 2 * np.pi)
        return quantize(radius * np.exp(1j * (2 * np.pi * frequency * n / self.points + phase)), radius)


def traffic_plan(rng, count):
    """Bursts, gaps and one clear in mid-traffic for count vectors."""
    plan = []
    issued = 0
    burst = count // 3
    clear_at = count // 2
    while issued < count:
        if issued < burst:
            valid = 1
        else:
            valid = int(rng.uniform() < 0.6)
        clear = 0
        if valid and issued == clear_at:
            clear = 1
        plan.append(("C", valid, clear, 0))
        issued += valid
    return plan


def drain(plan, cycles):
    plan.extend(("C", 0, 0, 0) for _ in range(cycles))


def add_traffic(kind, source, radii, count, rng, vectors, checked, plan, drain_cycles):
    """Vectors of one kind under bursts, gaps and a clear, then a flag check."""
    for index in range(count):
        for which, radius in enumerate(radii):
            if kind == "impulse":
                data = source.impulse(radius, index)
            elif kind == "tone":
                data = source.tone(radius, index)
            else:
                data = source.random(radius)
            vectors[which].append(data)
            checked[which].append(1)
    plan.extend(traffic_plan(rng, count))
    drain(plan, drain_cycles)
    plan.append(NO_FLAGS)


def add_saturation(points, vectors, checked, plan, drain_cycles):
    """Overflowing DC inputs, with sat_clear after them and then held over them."""
    stages = points.bit_length() - 1

    # Full scale overflows the partly scaled transforms, and the unscaled one
    # first overflows half way through
    amplitudes = [FULL, FULL, FULL, FULL >> (stages // 2)]
    expected = [dc_flags(points, schedule, amplitude)
                for (_, _, schedule), amplitude in zip(TRANSFORMS, amplitudes)]

    def overflow(clearing):
        for which, amplitude in enumerate(amplitudes):
            vectors[which].append(np.full(points, amplitude, dtype=complex))
            checked[which].append(int(expected[which] == 0))
        plan.append(("C", 1, 0, clearing))
        plan.extend(("C", 0, 0, clearing) for _ in range(drain_cycles))

    overflow(0)
    plan.append(("F", *expected))

    # Clearing leaves every flag low
    plan.append(("C", 0, 0, 1))
    drain(plan, 4)
    plan.append(NO_FLAGS)

    # Under a held sat_clear every event still shows for one cycle ("S" checks
    # the flags seen while sat_clear was high), and nothing is left after it
    overflow(1)
    plan.append(("S", *expected))
    drain(plan, 4)
    plan.append(NO_FLAGS)
    return expected


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--symbols-per-beat", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    points = 4 * args.symbols_per_beat
    rng = np.random.default_rng(args.seed)
    source = Vectors(rng, points)
    count = {64: 240, 128: 160, 256: 120, 512: 80}[points]
    bounds = [error_bound(points, schedule) for _, _, schedule in TRANSFORMS]
    radii = [safe_radius(points, schedule, bound) for (_, _, schedule), bound in zip(TRANSFORMS, bounds)]
    drain_cycles = 64
    for (name, _, _), radius, bound in zip(TRANSFORMS, radii, bounds):
        print(f"gen: {name} transform, safe radius {radius}, bound {bound:.3f} LSB")

    # Impulses, tones and random data, then saturation between safe traffic
    vectors = [[] for _ in TRANSFORMS]
    checked = [[] for _ in TRANSFORMS]
    plan = []
    for kind in ("impulse", "tone", "random"):
        add_traffic(kind, source, radii, count, rng, vectors, checked, plan, drain_cycles)
        print(f"gen: {count} {kind} vectors")
    expected = add_saturation(points, vectors, checked, plan, drain_cycles)
    print(f"gen: saturation, expected flags {expected}")
    add_traffic("random", source, radii, count // 2, rng, vectors, checked, plan, drain_cycles)

    # Run description, one line a cycle of control ("C valid clear sat_clear")
    # or of expected flags ("F" now, "S" seen under sat_clear, one value a
    # transform), and per transform
    # the inputs (check flag, then N re im pairs) and the references
    total = len(vectors[0])
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "meta.txt"), "w", encoding="ascii") as handle:
        handle.write(f"{points} {total} {len(plan)}\n")
        for (name, inverse, schedule), bound in zip(TRANSFORMS, bounds):
            handle.write(f"{int(inverse)} {schedule:08x} {bound:.6f}\n")
    with open(os.path.join(args.out, "plan.txt"), "w", encoding="ascii") as handle:
        for line in plan:
            handle.write(" ".join(str(field) for field in line) + "\n")
    for which, (name, inverse, schedule) in enumerate(TRANSFORMS):
        with open(os.path.join(args.out, f"in_{which}.txt"), "w", encoding="ascii") as handle:
            for data, check in zip(vectors[which], checked[which]):
                pairs = " ".join(f"{int(value.real)} {int(value.imag)}" for value in data)
                handle.write(f"{check} {pairs}\n")
        with open(os.path.join(args.out, f"ref_{which}.txt"), "w", encoding="ascii") as handle:
            for data in vectors[which]:
                spectrum = reference(data, inverse, schedule, points)
                handle.write(" ".join(f"{value.real:.6f} {value.imag:.6f}" for value in spectrum) + "\n")
    print(f"gen: N = {points}, {total} vectors, {len(plan)} plan lines in {args.out}")


if __name__ == "__main__":
    main()
