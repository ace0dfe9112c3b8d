#!/usr/bin/env python3
"""Configuration commits on a tagged beat, at once, and across a soft reset."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "mimo_common"))
from channel import qpsk, quantize, transmit  # noqa: E402
from schedule import arguments, play  # noqa: E402

BEATS = 700
QPSK = {"mode": 0, "mu_cma": 8, "window_log2": 8, "threshold": 192, "reseed": 1}
QAM = {"mode": 1, "mu_cma": 9, "mu_qam": 11, "window_log2": 7, "threshold": 160, "reseed": 1}
TAGGED_BEAT = 250
TRACK_BEAT = 330
IMMEDIATE_BEAT = 420
PENDING_BEAT = 600
RESET_BEAT = 560


def main():
    args = arguments()
    p = args.symbols_per_beat
    s = 2 * p
    rng = np.random.default_rng(args.seed)

    symbols = qpsk(rng, BEATS * p)
    samples = quantize(transmit(symbols, rng, dgd_samples=1, snr_db=20.0))
    schedule = []
    cfg = dict(QPSK)
    for beat in range(BEATS):
        entry = dict(cfg)
        # Request the 16QAM set for a later beat, and leave it pending across bubbles
        if beat == TAGGED_BEAT - 30:
            cfg = dict(QAM)
            entry = dict(cfg, commit=1, commit_beat=TAGGED_BEAT)
        if beat == IMMEDIATE_BEAT:
            cfg = dict(QPSK)
            entry = dict(cfg, commit=1, commit_immediate=1)
        # A commit still pending at a soft reset is dropped, and the reset loads the set
        if beat == RESET_BEAT - 10:
            cfg = dict(QAM)
            entry = dict(cfg, commit=1, commit_beat=PENDING_BEAT)
        if beat == RESET_BEAT:
            schedule.append(dict(cfg, dp_reset=1))
        # Track from a later beat on, so that 16QAM beats use both CMA shifts
        track = 1 if beat >= TRACK_BEAT else 0
        if beat % 5 == 2:
            schedule.append(dict(cfg, track=track))
        schedule.append(dict(entry, samples=samples[:, s * beat:s * (beat + 1), :], out_beat=beat,
                             track=track))
    schedule += [dict(cfg, track=1) for _ in range(40)]
    print(f"gen: {BEATS} QPSK beats at P={p}, 16QAM set on beat {TAGGED_BEAT}, QPSK set at once on "
          f"beat {IMMEDIATE_BEAT}, soft reset on beat {RESET_BEAT} with a commit pending, "
          f"tracking from beat {TRACK_BEAT}")
    model, outputs, _, events = play(args.out, p, schedule)
    print(f"gen: {len(outputs)} expected output beats, re-seeds {events}")


if __name__ == "__main__":
    main()
