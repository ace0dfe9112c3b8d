#!/usr/bin/env python3
"""Re-centre of the taps when track rises in 16QAM mode, and the cases in which nothing moves."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "mimo_common"))
from channel import qam16, qpsk, quantize, random_unitary, rotation, transmit_dispersed  # noqa: E402
from mimo_model import TAPS  # noqa: E402
import schedule  # noqa: E402
from schedule import LOAD_AT, arguments, finish, play, report_recentres  # noqa: E402

SNR_DB = 20.0
DGD_SAMPLES = 6.4
CD_PS_NM = 53.0
SPLIT_ANGLE = 0.6
CMA_BEATS = 600
TRACK_BEATS = 200
QUIET_CMA_BEATS = 150
QUIET_TRACK_BEATS = 60
RESET_CYCLES = 2
BUBBLE_RATE = 0.1


class Run(schedule.Run):
    """Cycles of the whole run, with the checks the generator asks for."""

    def __init__(self, rng, p):
        super().__init__(rng, p, BUBBLE_RATE)
        self.marks = {}

    def beats(self, samples, count, bubbles=True, **row):
        """Valid beats from samples, with random bubbles; returns the cycle of the first."""
        s = 2 * self.p
        return self.valid_beats(count, lambda index: samples[:, s * index:s * (index + 1), :],
                                bubbles, row)

    def idle(self, count, **row):
        self.schedule += [dict(row) for _ in range(count)]

    def check_status(self, **row):
        self.status_checks.append(len(self.schedule))
        self.schedule.append(dict(row))


def link_samples(rng, p, beats, mode):
    """Samples through the DGD and CD of the test channel."""
    symbols = qam16(rng, beats * p) if mode else qpsk(rng, beats * p)
    first = rotation(SPLIT_ANGLE, rng.uniform(0, 2 * np.pi))
    second = random_unitary(rng)
    wave = transmit_dispersed(symbols, rng, first, second, DGD_SAMPLES, CD_PS_NM, SNR_DB)
    return quantize(wave)


def main():
    args = arguments()
    p = args.symbols_per_beat
    rng = np.random.default_rng(args.seed)
    run = Run(rng, p)
    qam = {"mode": 1, "mu_cma": 8, "mu_qam": 10, "reseed": 1, "recentre": 1}

    # 16QAM: CMA, then track rises just after a re-seed request, so the re-centre waits. Track is
    # live and sampled in cycle 6 of each beat, so the trigger is the beat six cycles before.
    samples = link_samples(rng, p, CMA_BEATS + 2 * TRACK_BEATS, 1)
    run.beats(samples, CMA_BEATS - 10, **qam)
    run.beats(samples[:, 2 * p * (CMA_BEATS - 10):], 10, bubbles=False, **qam)
    first = run.beats(samples[:, 2 * p * CMA_BEATS:], 41, bubbles=False, track=1, **qam)
    run.beats(samples[:, 2 * p * (CMA_BEATS + 41):], TRACK_BEATS - 41, track=1, **qam)
    run.schedule[first - 3]["fsync"] = 1
    run.marks["waited"] = first

    # A singularity during the re-centre is dropped
    run.schedule[first - 3 + LOAD_AT + 1 + 10]["fsync"] = 1
    run.check_status(track=1, **qam)

    # Track falls and rises again on frozen taps, then the count is cleared
    rest = samples[:, 2 * p * (CMA_BEATS + TRACK_BEATS):]
    run.beats(rest, 20, bubbles=False, track=0, update_enable=0, **qam)
    rise = run.beats(rest[:, 2 * p * 20:], 60, bubbles=False, track=1, update_enable=0, **qam)

    # A second edge during that re-centre is dropped
    for cycle in range(rise + 10, rise + 15):
        run.schedule[cycle]["track"] = 0
    run.marks["dropped"] = rise + 15

    # Wait long enough for a move that the dropped edge would have started
    run.idle(40, track=1, update_enable=0, **qam)
    run.check_status(track=1, update_enable=0, **qam)
    run.idle(3, track=1, counter_clear=1, **qam)
    run.check_status(track=1, **qam)

    # QPSK: track rises and nothing moves
    qpsk_cfg = dict(qam, mode=0)
    run.idle(RESET_CYCLES, dp_reset=1, **qpsk_cfg)
    samples = link_samples(rng, p, QUIET_CMA_BEATS + QUIET_TRACK_BEATS, 0)
    run.beats(samples, QUIET_CMA_BEATS, **qpsk_cfg)
    run.beats(samples[:, 2 * p * QUIET_CMA_BEATS:], QUIET_TRACK_BEATS, track=1, **qpsk_cfg)
    run.check_status(track=1, **qpsk_cfg)

    # 16QAM with recentre_enable low: nothing moves
    off = dict(qam, recentre=0)
    run.idle(RESET_CYCLES, dp_reset=1, **off)
    samples = link_samples(rng, p, QUIET_CMA_BEATS + QUIET_TRACK_BEATS, 1)
    run.beats(samples, QUIET_CMA_BEATS, **off)
    run.beats(samples[:, 2 * p * QUIET_CMA_BEATS:], QUIET_TRACK_BEATS, track=1, **off)
    run.check_status(track=1, **off)

    # Track held high through a soft reset: the first beat after it re-centres
    run.idle(RESET_CYCLES, dp_reset=1, track=1, **qam)
    samples = link_samples(rng, p, QUIET_TRACK_BEATS, 1)
    run.beats(samples, QUIET_TRACK_BEATS, track=1, **qam)
    run.check_status(track=1, **qam)

    # Track falls and rises while tap_reset is high: the edge passes without a re-centre
    samples = link_samples(rng, p, 3 * QUIET_TRACK_BEATS, 1)
    run.beats(samples, QUIET_TRACK_BEATS, bubbles=False, track=0, **qam)
    rise = run.beats(samples[:, 2 * p * QUIET_TRACK_BEATS:], 2 * QUIET_TRACK_BEATS,
                     bubbles=False, track=1, **qam)
    for cycle in range(rise - 2, rise + 3):
        run.schedule[cycle]["tap_reset"] = 1
    run.marks["held"] = rise
    run.idle(50, track=1, **qam)
    run.check_status(track=1, **qam)

    # Freeze and read every tap
    frozen = dict(qam, track=1, update_enable=0)
    run.idle(40, **frozen)
    readback = []
    for tap_filter in range(4):
        for tap_index in range(TAPS):
            readback.append(len(run.schedule))
            run.schedule.append(dict(frozen, tap_filter=tap_filter, tap_index=tap_index))
    run.idle(5, **frozen)

    print(f"gen: P={p}, 16QAM and QPSK at {SNR_DB} dB through {DGD_SAMPLES} samples of DGD and "
          f"{CD_PS_NM} ps/nm, {run.beat} beats in {len(run.schedule)} cycles", flush=True)
    _, _, writer, _ = play(args.out, p, run.schedule, readback=readback,
                                 recentre_checks=run.status_checks)

    # One re-seed before the first soft reset, the request during the re-centre dropped
    writer.check(run.status_checks[0], 2, 1)
    writer.write()
    events = writer.recentre_events
    report_recentres(writer, run.status_checks)

    # The stimulus must reach the cases it is for
    problems = []
    if len(events) != 3:
        problems.append(f"{len(events)} re-centres, expected 3")
    elif any(event[0] >= run.marks["held"] for event in events):
        problems.append("a re-centre followed the edge under tap_reset")
    elif any(event[0] == run.marks["dropped"] for event in events):
        problems.append("the edge during a re-centre started another")
    else:
        waited = events[0]
        if waited[0] != run.marks["waited"] or waited[1] <= waited[0]:
            problems.append("the first re-centre did not wait behind a re-seed")
        if not any(waited[3]):
            problems.append("the first re-centre moved no output")
    return finish(args.out, events, problems)


if __name__ == "__main__":
    sys.exit(main())
