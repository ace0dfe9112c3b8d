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

# Short windows: mode, offset, shortest window (None for the shortest that can pass at
# this P), Es/N0 in dB, and whether the window must grow
SHORT_CASES = [
    ("qpsk", 0.021, 0, 9.0, "longer"),
    ("16qam", -0.017, 2, 22.0, "longer"),
    ("qpsk", 0.0, None, 30.0, "shortest"),
]
LOW_SNR_TOLERANCE = 1 / 256
RELOAD_OFFSET = 0.031
NOISE_SIGMA = 400
NOISE_SIZES = (16,)
RESTART_OFFSET = 0.011
QAM_ENERGY = 10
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
        self.noise = 0.12
        self.silent = False

    def beat(self):
        p = self.p
        n = self.index + np.arange(p)
        self.index += p
        if self.qam:
            levels = np.array([-3, -1, 1, 3])
            points = (self.rng.choice(levels, (2, p)) + 1j * self.rng.choice(levels, (2, p))) * 256
            sigma = 256 * self.noise
        else:
            points = (self.rng.choice([-1, 1], (2, p)) + 1j * self.rng.choice([-1, 1], (2, p))) * 512
            sigma = 512 * self.noise
        if self.silent:
            points = np.zeros((2, p))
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
        mag, phase = polar_beats(window)
        prev_mag, prev_phase = model.foe_polar(previous[0], previous[1])
        result = model.coarse_estimate(mag, phase, prev_mag[:, -1], prev_phase[:, -1], False,
                                       BEATS_LOG2)
        if result is None:
            raise SystemExit("foe gen: a bias window found no estimate")
        errors.append(result[0] / FREQ_SCALE - stream.offset)
    return float(np.mean(errors)), float(np.std(errors))


def noise_fraction(mode, snr_db):
    """Noise standard deviation per component as a fraction of the constellation unit."""
    energy = QAM_ENERGY if mode == "16qam" else 2
    return float(np.sqrt(energy / (2 * 10 ** (snr_db / 10))))


def polar_beats(window):
    """Polar form of a list of (re, im) beats, shape (beats, 2, P)."""
    re = np.stack([beat[0] for beat in window])
    im = np.stack([beat[1] for beat in window])
    return model.foe_polar(re, im)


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
    beat_cycles = []
    schedule = []
    state = {"mode": 0, "fine": 0, "slope": 0, "true": 0, "beats_log2": BEATS_LOG2}
    coarse_expected = []
    coarse_latency = 45 + int(np.log2(2 * p))

    def cycle(valid=0, coarse=0, loop_reset=0, dp_reset=0, commit=0, check=0, value=0,
              window_last=-1):
        beat = -1
        if valid:
            beat = len(beats)
            beats.append(stream.beat())
            beat_cycles.append(len(schedule))
        schedule.append([valid, beat, coarse, loop_reset, dp_reset, state["fine"],
                         state["slope"], commit, state["mode"], KP_SHIFT, KI_SHIFT,
                         state["beats_log2"], check, value, state["true"], window_last])
        return beat

    def idle(count):
        for _ in range(count):
            cycle()

    def open_window():
        """Commit, clear the loop and pulse coarse_load; return the first beat of the window."""
        cycle(commit=1)
        cycle(loop_reset=1)
        idle(40)
        cycle(coarse=1)
        return len(beats)

    def traffic(count, gaps=False):
        for _ in range(count):
            while gaps and rng.random() < 0.3:
                cycle()
            cycle(valid=1)

    def set_mode(mode, offset):
        stream.qam = mode == "16qam"
        stream.offset = offset
        state["mode"] = 1 if stream.qam else 0
        state["fine"] = 0
        state["slope"] = 0

    polar_cache = []

    def model_window(first):
        """Model estimate over the beats from first on: (estimate, log2, last) or None."""
        if len(polar_cache) < len(beats):
            mag, phase = polar_beats(beats[len(polar_cache):])
            polar_cache.extend(zip(mag, phase))
        mag = np.stack([entry[0] for entry in polar_cache[first:]])
        phase = np.stack([entry[1] for entry in polar_cache[first:]])
        if first == 0:
            prev_mag, prev_phase = np.zeros(2, dtype=np.int64), np.zeros(2, dtype=np.int64)
        else:
            pm, pp = model.foe_polar(beats[first - 1][0], beats[first - 1][1])
            prev_mag, prev_phase = pm[:, -1], pp[:, -1]
        return model.coarse_estimate(mag, phase, prev_mag, prev_phase, stream.qam,
                                     state["beats_log2"])

    def collect(first, limit):
        """Send beats until the model accepts a window that starts at first."""
        traffic(1 << state["beats_log2"])
        while True:
            result = model_window(first)
            if result is not None:
                return result
            if len(beats) - first > limit:
                raise SystemExit("foe gen: no model window passed")
            traffic(1 << 4)

    def check_estimate(result, first, offset, tolerance=0.001):
        estimate, log2, last = result
        error = estimate / FREQ_SCALE - offset
        print(f"foe gen: model accepts {1 << log2} beats (log2 {log2}, beats {first} to "
              f"{first + last}), estimate {estimate} ({estimate / FREQ_SCALE:+.5f}), "
              f"error {error:+.6f} turn per symbol")
        if abs(error) > tolerance:
            raise SystemExit(f"foe gen: model coarse estimate is off by more than {tolerance} turn")

    def finish_window(result, first, mode, offset):
        estimate, log2, last = result
        while len(beats) < first + last + 21:
            cycle(valid=1)
        idle(80)
        coarse_expected.append({"mode": mode, "offset": offset, "estimate": estimate,
                                "log2": log2, "beats_log2": state["beats_log2"]})
        cycle(check=1, value=estimate, window_last=first + last)

    # Coarse estimates at several offsets
    for mode, offset in COARSE_CASES:
        print(f"foe gen: coarse case {mode} at {offset:+.4f} turn per symbol, "
              f"shortest window {1 << BEATS_LOG2} beats")
        set_mode(mode, offset)
        stream.noise = 0.12
        state["beats_log2"] = BEATS_LOG2
        first = open_window()
        result = collect(first, 1 << 15)
        check_estimate(result, first, offset)
        finish_window(result, first, mode, offset)
        if offset == 0.0123:
            # Clear the loop in mid-traffic
            traffic(15, gaps=True)
            cycle(valid=1, loop_reset=1)
            traffic(14, gaps=True)
        else:
            traffic(30, gaps=True)

    # Short shortest windows, which must grow at low SNR
    minimum = next(j for j in range(16) if model.coarse_threshold(p, j) <= 8191)
    for mode, offset, beats_log2, snr_db, expected in SHORT_CASES:
        if beats_log2 is None:
            beats_log2 = minimum
        print(f"foe gen: short window case {mode} at {snr_db} dB, {offset:+.4f} turn per "
              f"symbol, shortest window {1 << beats_log2} beats")
        set_mode(mode, offset)
        stream.noise = noise_fraction(mode, snr_db)
        state["beats_log2"] = beats_log2
        first = open_window()
        result = collect(first, 1 << 15)
        check_estimate(result, first, offset, LOW_SNR_TOLERANCE)
        if expected == "longer" and result[1] <= max(beats_log2, minimum):
            raise SystemExit("foe gen: the window did not grow beyond its first usable length")
        if expected == "shortest" and result[1] != beats_log2:
            raise SystemExit("foe gen: the shortest window did not pass")
        finish_window(result, first, mode, offset)
        traffic(30, gaps=True)

    # Coarse load while a passing window is still in the angle CORDIC
    print(f"foe gen: coarse load during a window at {RELOAD_OFFSET:+.4f} turn per symbol")
    set_mode("qpsk", RELOAD_OFFSET)
    stream.noise = noise_fraction("qpsk", 9.0)
    state["beats_log2"] = 0
    first = open_window()
    dropped = collect(first, 1 << 15)
    while len(beats) < first + dropped[2] + 3:
        cycle(valid=1)
    dropped_rise = beat_cycles[first + dropped[2]] + coarse_latency
    idle(28)
    cycle(coarse=1)
    if len(schedule) >= dropped_rise - 5:
        raise SystemExit("foe gen: the second load comes after the first estimate")
    first = len(beats)
    result = collect(first, 1 << 15)
    while len(schedule) < dropped_rise + 8:
        cycle(valid=1)
    rise = beat_cycles[first + result[2]] + coarse_latency
    if rise <= len(schedule):
        raise SystemExit("foe gen: the second window passes before the quiet check")
    cycle(valid=1, check=4)
    check_estimate(result, first, RELOAD_OFFSET, LOW_SNR_TOLERANCE)
    finish_window(result, first, "qpsk", RELOAD_OFFSET)
    traffic(30, gaps=True)

    # Pure noise for a whole round of windows, then a signal in the next round
    if p in NOISE_SIZES:
        print(f"foe gen: pure noise for {1 << 15} beats, then QPSK at "
              f"{RESTART_OFFSET:+.4f} turn per symbol")
        set_mode("qpsk", 0.0)
        stream.silent = True
        stream.noise = NOISE_SIGMA / 512
        state["beats_log2"] = 0
        first = open_window()
        traffic(1 << 15)
        quiet = beat_cycles[-1] + coarse_latency + 3
        stream.silent = False
        stream.noise = 0.05
        stream.offset = RESTART_OFFSET
        result = collect(first, (1 << 16) - 1)
        if result[2] < 1 << 15:
            raise SystemExit("foe gen: a model window passed on pure noise")
        while len(schedule) < quiet:
            cycle(valid=1)
        if beat_cycles[first + result[2]] + coarse_latency <= len(schedule):
            raise SystemExit("foe gen: the restarted window passes before the quiet check")
        cycle(valid=1, check=4)
        check_estimate(result, first, RESTART_OFFSET)
        finish_window(result, first, "qpsk", RESTART_OFFSET)
        traffic(30, gaps=True)
    state["beats_log2"] = BEATS_LOG2
    stream.noise = 0.12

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
