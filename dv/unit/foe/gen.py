#!/usr/bin/env python3
"""Stimulus and expected values for the chd_foe unit test."""

import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cordic"))
import carrier_model as model  # noqa: E402

BEATS_LOG2 = 7
KP_SHIFT = 4
KI_SHIFT = 7
FREQ_SCALE = 1 << 24

COARSE_CASES = [
    ("qpsk", 0.039),
    ("qpsk", -0.039),
    ("qpsk", 0.0123),
    ("16qam", 0.039),
    ("16qam", -0.025),
    ("16qam", 0.0),
]
FINE_OFFSET = 0.002
BIAS_WINDOWS = 32
BIAS_LIMIT = 2e-5


class Stream:
    """Continuous symbol source with a carrier offset and noise."""

    def __init__(self, rng, p):
        self.rng = rng
        self.p = p
        self.index = 0
        self.phase0 = rng.uniform(0, 2 * np.pi, 2)
        self.qam = False
        self.offset = 0.0

    def beat(self):
        p = self.p
        n = self.index + np.arange(p)
        self.index += p
        if self.qam:
            levels = np.array([-3, -1, 1, 3])
            points = (self.rng.choice(levels, (2, p)) + 1j * self.rng.choice(levels, (2, p))) * 256
            sigma = 256 * 0.12
        else:
            points = (self.rng.choice([-1, 1], (2, p)) + 1j * self.rng.choice([-1, 1], (2, p))) * 512
            sigma = 512 * 0.12
        rotation = np.exp(1j * (2 * np.pi * self.offset * n[None, :] + self.phase0[:, None]))
        noise = sigma * (self.rng.standard_normal((2, p)) + 1j * self.rng.standard_normal((2, p)))
        value = points * rotation + noise
        re = np.clip(np.rint(value.real), -2048, 2047).astype(np.int64)
        im = np.clip(np.rint(value.imag), -2048, 2047).astype(np.int64)
        return re, im


def coarse_bias(rng, p):
    """Mean error of the model coarse estimate over QPSK windows at random offsets."""
    stream = Stream(rng, p)
    errors = []
    for _ in range(BIAS_WINDOWS):
        stream.offset = rng.uniform(-0.04, 0.04)
        previous = stream.beat()
        window = [stream.beat() for _ in range(1 << BEATS_LOG2)]
        mag = np.zeros((len(window), 2, p), dtype=np.int64)
        phase = np.zeros_like(mag)
        for i, (re, im) in enumerate(window):
            mag[i], phase[i] = model.foe_polar(re, im)
        prev_mag, prev_phase = model.foe_polar(previous[0], previous[1])
        estimate = model.coarse_estimate(mag, phase, prev_mag[:, -1], prev_phase[:, -1], False,
                                         BEATS_LOG2)
        errors.append(estimate / FREQ_SCALE - stream.offset)
    return float(np.mean(errors)), float(np.std(errors))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--symbols-per-beat", type=int, default=16)
    args = parser.parse_args()
    p = args.symbols_per_beat
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    stream = Stream(rng, p)
    beats = []
    schedule = []
    state = {"mode": 0, "fine": 0, "slope": 0, "true": 0}
    coarse_expected = []

    def cycle(valid=0, coarse=0, loop_reset=0, dp_reset=0, commit=0, check=0, value=0,
              window_last=-1):
        beat = -1
        if valid:
            beat = len(beats)
            beats.append(stream.beat())
        schedule.append([valid, beat, coarse, loop_reset, dp_reset, state["fine"],
                         state["slope"], commit, state["mode"], KP_SHIFT, KI_SHIFT,
                         BEATS_LOG2, check, value, state["true"], window_last])
        return beat

    def idle(count):
        for _ in range(count):
            cycle()

    def traffic(count, gaps=False):
        for _ in range(count):
            while gaps and rng.random() < 0.3:
                cycle()
            cycle(valid=1)

    last_before = None

    # Coarse estimates at several offsets
    for mode, offset in COARSE_CASES:
        print(f"foe gen: coarse case {mode} at {offset:+.4f} turn per symbol")
        stream.qam = mode == "16qam"
        stream.offset = offset
        state["mode"] = 1 if stream.qam else 0
        state["fine"] = 0
        state["slope"] = 0
        cycle(commit=1)
        cycle(loop_reset=1)
        idle(40)
        cycle(coarse=1)
        first = len(beats)
        traffic((1 << BEATS_LOG2) + 20)
        window = beats[first:first + (1 << BEATS_LOG2)]
        previous = beats[first - 1] if first > 0 else None

        # Model of the coarse estimate over the window
        mag = np.zeros((len(window), 2, p), dtype=np.int64)
        phase = np.zeros_like(mag)
        for i, (re, im) in enumerate(window):
            mag[i], phase[i] = model.foe_polar(re, im)
        if previous is None:
            prev_mag, prev_phase = np.zeros(2, dtype=np.int64), np.zeros(2, dtype=np.int64)
        else:
            pm, pp = model.foe_polar(previous[0], previous[1])
            prev_mag, prev_phase = pm[:, -1], pp[:, -1]
        estimate = model.coarse_estimate(mag, phase, prev_mag, prev_phase, stream.qam,
                                         BEATS_LOG2)
        error = estimate / FREQ_SCALE - offset
        print(f"foe gen: model estimate {estimate} ({estimate / FREQ_SCALE:+.5f}), "
              f"error {error:+.6f} turn per symbol")
        if abs(error) > 0.001:
            raise SystemExit("foe gen: model coarse estimate is off by more than 0.001 turn")
        coarse_expected.append({"mode": mode, "offset": offset, "estimate": estimate})
        idle(80)
        cycle(check=1, value=estimate, window_last=first + (1 << BEATS_LOG2) - 1)
        if offset == 0.0123:
            # Clear the loop in mid-traffic
            traffic(15, gaps=True)
            cycle(valid=1, loop_reset=1)
            traffic(14, gaps=True)
        else:
            traffic(30, gaps=True)
        last_before = len(beats)

    # Fine loop from a behavioural slope source
    print(f"foe gen: fine loop towards {FINE_OFFSET} turn per symbol")
    stream.qam = False
    stream.offset = 0.0
    state["mode"] = 0
    cycle(commit=1)
    cycle(loop_reset=1)
    idle(40)
    state["fine"] = 1
    state["slope"] = 1
    state["true"] = int(round(FINE_OFFSET * FREQ_SCALE))
    traffic(1200)
    cycle(check=2, value=state["true"])
    state["slope"] = 0
    state["fine"] = 0
    idle(80)
    state["true"] = 0

    # Soft reset in mid-traffic after a coarse load
    print("foe gen: soft reset in traffic")
    stream.offset = 0.02
    cycle(coarse=1)
    traffic((1 << BEATS_LOG2) + 60, gaps=True)
    for _ in range(3):
        cycle(valid=1, dp_reset=1)
    cycle(check=3)
    traffic(40, gaps=True)
    idle(60)
    del last_before

    # The coarse estimate must have no bias beyond its noise
    bias, spread = coarse_bias(np.random.default_rng(args.seed + 1000), p)
    print(f"foe gen: coarse estimate over {BIAS_WINDOWS} model windows, mean error {bias:+.2e}, "
          f"spread {spread:.2e} turn per symbol, limit {BIAS_LIMIT:.0e}")
    if abs(bias) > BIAS_LIMIT:
        raise SystemExit("foe gen: model coarse estimate is biased")

    with open(os.path.join(args.out, "beats.txt"), "w") as handle:
        for re, im in beats:
            values = np.concatenate([re[0], im[0], re[1], im[1]])
            handle.write(" ".join(str(int(v)) for v in values) + "\n")
    with open(os.path.join(args.out, "schedule.txt"), "w") as handle:
        for row in schedule:
            handle.write(" ".join(str(int(v)) for v in row) + "\n")
    with open(os.path.join(args.out, "meta.json"), "w") as handle:
        json.dump({"symbols_per_beat": p, "beats": len(beats), "cycles": len(schedule),
                   "coarse": coarse_expected}, handle, indent=1)
    print(f"foe gen: {len(beats)} beats over {len(schedule)} cycles")


if __name__ == "__main__":
    main()
