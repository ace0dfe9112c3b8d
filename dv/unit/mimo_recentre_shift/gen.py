#!/usr/bin/env python3
"""Re-centre shifts of +3 to -3 on both outputs from preset taps."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "mimo_common"))
from mimo_model import ACC_FRAC, TAPS, moved, recentre_shift, tap_energy, taps_of  # noqa: E402
import schedule  # noqa: E402
from schedule import arguments, finish, play, report_recentres  # noqa: E402

# Target shifts of X and Y and the tap centroids that give them. A centroid past tap 1 or 13
# asks for more than the limit of three symbols.
CASES = (
    ((3, -3), (1.0, 13.0)),
    ((2, -2), (3.0, 11.0)),
    ((-2, 2), (11.0, 3.0)),
    ((-3, 3), (14.0, 0.0)),
    ((1, -1), (5.0, 9.0)),
)
SAMPLE_LIMIT = 256
BUBBLE_RATE = 0.1
LEAD_BEATS = 12
TRACK_BEATS = 60
TAIL = 10
DRAWS = 200
DRAIN_CYCLES = 40


def draw_taps(rng, centre):
    """Accumulators of one output's two filters with their energy about centre, nonzero everywhere."""
    index = np.arange(TAPS)
    envelope = 1500.0 * np.exp(-0.5 * ((index - centre) / 0.8) ** 2) + TAIL
    acc = np.zeros((2, TAPS, 2), dtype=np.int64)
    for filter_index in range(2):
        weight = 1.0 if filter_index == 0 else 0.4
        phase = rng.uniform(0, 2 * np.pi, TAPS)
        magnitude = weight * envelope * rng.uniform(0.7, 1.0, TAPS)
        taps = np.stack([np.round(magnitude * np.cos(phase)), np.round(magnitude * np.sin(phase))],
                        axis=1).astype(np.int64)
        taps[taps == 0] = 1
        fraction = rng.integers(0, 1 << ACC_FRAC, size=(TAPS, 2))
        acc[filter_index] = (taps << ACC_FRAC) | fraction
    return acc


def preset_for(rng, targets, centres):
    """Draw both outputs' taps until the model's shifts are the targets."""
    acc = np.zeros((4, TAPS, 2), dtype=np.int64)
    for output, (target, centre) in enumerate(zip(targets, centres)):
        for _ in range(DRAWS):
            part = draw_taps(rng, centre)
            if recentre_shift(tap_energy(taps_of(part))) == target:
                break
        else:
            sys.exit(f"gen: no taps about {centre} give a shift of {target}")
        acc[2 * output:2 * output + 2] = part
    return acc


class Run(schedule.Run):
    def __init__(self, rng, p):
        super().__init__(rng, p, BUBBLE_RATE)
        self.readback = []

    def beats(self, count, bubbles=True, **row):
        """Valid beats of random samples, with random bubbles; returns the cycle of the first."""
        return self.valid_beats(count, self.random_samples, bubbles, row)

    def random_samples(self, index):
        return self.rng.integers(-SAMPLE_LIMIT, SAMPLE_LIMIT, size=(2, 2 * self.p, 2))

    def read_taps(self, **row):
        """Status check, then every tap through the readback."""
        self.status_checks.append(len(self.schedule))
        self.schedule.append(dict(row))
        for tap_filter in range(4):
            for tap_index in range(TAPS):
                self.readback.append(len(self.schedule))
                self.schedule.append(dict(row, tap_filter=tap_filter, tap_index=tap_index))


def main():
    args = arguments()
    p = args.symbols_per_beat
    rng = np.random.default_rng(args.seed)
    run = Run(rng, p)
    qam = {"mode": 1, "recentre": 1, "reseed": 0, "update_enable": 0}

    # Preset the taps with track low, then raise track on the next beat
    presets = []
    for targets, centres in CASES:
        run.beats(LEAD_BEATS, track=0, **qam)
        presets.append((len(run.schedule), targets))
        run.schedule.append(dict(qam, track=0, preset=preset_for(rng, targets, centres)))
        run.beats(TRACK_BEATS, track=1, **qam)
        run.read_taps(track=1, **qam)

    # Trigger once more on the last moved taps, with a counter clear in the move cycle
    run.beats(LEAD_BEATS, track=0, **qam)
    run.beats(TRACK_BEATS, track=1, **qam)
    run.read_taps(track=1, **qam)
    run.beats(LEAD_BEATS, track=0, **qam)
    run.schedule += [dict(qam) for _ in range(DRAIN_CYCLES)]

    print(f"gen: P={p}, {len(CASES)} presets and {len(CASES) + 1} re-centres, {run.beat} beats in "
          f"{len(run.schedule)} cycles", flush=True)
    _, _, writer, _ = play(args.out, p, run.schedule, readback=run.readback,
                           recentre_checks=run.status_checks)
    events = writer.recentre_events
    problems = []
    if len(events) != len(CASES) + 1 or any(event[2] is None for event in events):
        sys.exit(f"gen: {len(events)} re-centres, expected {len(CASES) + 1}")
    clear_at = events[-1][2]
    run.schedule[clear_at]["counter_clear"] = 1
    _, _, writer, _ = play(args.out, p, run.schedule, readback=run.readback,
                           recentre_checks=run.status_checks)
    events = writer.recentre_events
    report_recentres(writer, run.status_checks)

    # The stimulus must reach the cases it is for
    for (cycle, targets), event in zip(presets, events):
        shifts = tuple(event[3])
        if event[0] <= cycle or shifts != targets:
            problems.append(f"preset at {cycle}: shifts {shifts}, expected {targets}")
        acc = run.schedule[cycle]["preset"]
        after = moved(acc, shifts)
        for output, shift in enumerate(shifts):
            if abs(shift) != 3:
                continue
            filters = slice(2 * output, 2 * output + 2)
            lost = acc[filters, TAPS - 6:] if shift > 0 else acc[filters, :6]
            filled = after[filters, :6] if shift > 0 else after[filters, TAPS - 6:]
            if not lost.any() or filled.any():
                problems.append(f"preset at {cycle}: output {output} does not test the zero fill")
    if writer.recentre_status[clear_at] >> 8 != 0:
        problems.append("the counter clear in the move cycle did not win")
    return finish(args.out, events, problems)


if __name__ == "__main__":
    sys.exit(main())
