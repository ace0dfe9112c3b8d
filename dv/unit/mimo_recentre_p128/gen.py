#!/usr/bin/env python3
"""16QAM through 50 ps of DGD and residual CD, CMA, then tracking after a re-centre."""

import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "mimo_common"))
from channel import qam16, quantize, random_unitary, rotation, transmit_dispersed  # noqa: E402
from mimo_model import CENTRE, TAPS, taps_of  # noqa: E402
from schedule import play  # noqa: E402

SNR_DB = 18.0
DGD_SAMPLES = 6.4
CD_PS_NM = 70.0
SPLIT_ANGLE = 0.75
CMA_BEATS = 500
HELD_BEATS = 100
RDE_BEATS = 700
BEATS = CMA_BEATS + HELD_BEATS + RDE_BEATS
CHANNEL_BEATS = 1500
MEASURE_BEATS = 300
LAG_RANGE = 12
BUBBLE_RATE = 0.05
CMA_THRESHOLD = 5200


def ring_offset(snr_db):
    """Offset N that chd_llr hands over for a noise power at snr_db, through its clamp."""
    variance = round(10 * 256 ** 2 / (18 * 10 ** (snr_db / 10)))
    variance = min(3641, max(36, variance))
    return (variance * 1179640 + 2 ** 15) >> 16


def centroids(acc):
    """Energy centroid of each output's 12-bit taps, in taps."""
    taps = taps_of(acc)
    found = []
    for filters in ((0, 1), (2, 3)):
        energy = np.sum(taps[list(filters)].astype(float) ** 2, axis=(0, 2))
        found.append(float(np.sum(np.arange(TAPS) * energy) / energy.sum()))
    return found


def snr_db(z, symbols, beats, p):
    """SNR of each output over its last beats, against the source and delay that correlate
    best, with one complex gain."""
    start = (beats - MEASURE_BEATS) * p
    figures = []
    for pol in range(2):
        received = z[pol, start:beats * p, 0] + 1j * z[pol, start:beats * p, 1]
        best = None
        for source in range(2):
            sent = symbols[source, start - LAG_RANGE:beats * p + LAG_RANGE]
            size = 1 << int(np.ceil(np.log2(len(sent) + len(received))))
            correlation = np.fft.ifft(np.fft.fft(sent, size) * np.conj(np.fft.fft(received, size)))
            lag = int(np.argmax(np.abs(correlation[:2 * LAG_RANGE + 1])))
            if best is None or abs(correlation[lag]) > best[0]:
                best = (abs(correlation[lag]), source, lag - LAG_RANGE)
        _, source, lag = best
        sent = symbols[source, start + lag:beats * p + lag]
        gain = np.vdot(sent, received) / np.vdot(sent, sent)
        error = np.mean(np.abs(received - gain * sent) ** 2)
        figures.append((10 * np.log10(np.mean(np.abs(gain * sent) ** 2) / error), source, lag))
    return figures


def build(rng, p, recentre):
    """Cycles of the run and the symbols sent."""
    s = 2 * p
    # Draw the channel for a fixed length, so that the phases can be retimed on the same draw
    symbols = qam16(rng, CHANNEL_BEATS * p)
    first = rotation(SPLIT_ANGLE, rng.uniform(0, 2 * np.pi))
    second = random_unitary(rng)
    samples = quantize(transmit_dispersed(symbols, rng, first, second, DGD_SAMPLES, CD_PS_NM,
                                          SNR_DB))
    common = {"mode": 1, "mu_cma": 8, "mu_rde": 10, "mu_qam": 10, "reseed": 1,
              "recentre": int(recentre), "ring_offset": ring_offset(SNR_DB)}
    schedule = []
    beat = 0
    while beat < BEATS:
        tracking = beat >= CMA_BEATS
        row = dict(common, track=int(tracking), rde_enable=int(tracking),
                   ring_valid=int(beat >= CMA_BEATS + HELD_BEATS))
        if beat > 0 and rng.random() < BUBBLE_RATE:
            schedule.append(row)
            continue
        row.update(samples=samples[:, s * beat:s * (beat + 1), :], out_beat=beat)
        schedule.append(row)
        beat += 1

    # Freeze and read every tap
    frozen = dict(common, track=1, rde_enable=1, ring_valid=1, update_enable=0)
    schedule += [dict(frozen) for _ in range(40)]
    readback = []
    for tap_filter in range(4):
        for tap_index in range(TAPS):
            readback.append(len(schedule))
            schedule.append(dict(frozen, tap_filter=tap_filter, tap_index=tap_index))
    schedule += [dict(frozen) for _ in range(5)]
    return schedule, readback, symbols


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=3)
    parser.add_argument("--symbols-per-beat", type=int, default=128)
    parser.add_argument("--no-recentre", action="store_true",
                        help="write the run with recentre_enable low (for the figures)")
    args = parser.parse_args()
    p = args.symbols_per_beat
    recentre = not args.no_recentre
    rng = np.random.default_rng(args.seed)
    schedule, readback, symbols = build(rng, p, recentre)
    print(f"gen: 16QAM at P={p}, {SNR_DB} dB, DGD {DGD_SAMPLES} samples, CD {CD_PS_NM} ps/nm, "
          f"{CMA_BEATS} CMA, {HELD_BEATS} tracking and {RDE_BEATS} RDE beats, re-centre "
          f"{'on' if recentre else 'off'}, {len(schedule)} cycles", flush=True)
    status = [len(schedule) // 2, len(schedule) - 1]
    model, outputs, writer, _ = play(args.out, p, schedule, readback=readback,
                                     recentre_checks=status)
    os.makedirs(args.out, exist_ok=True)
    np.save(os.path.join(args.out, "symbols.npy"), symbols)
    z = np.concatenate([beat[1] for beat in outputs], axis=1)
    figures = snr_db(z, symbols, BEATS, p)
    places = centroids(model.acc)
    events = writer.recentre_events
    print(f"gen: re-centres (trigger, start, move, shifts) {events}")
    print(f"gen: model centroids at the end {places[0]:.2f} and {places[1]:.2f}")
    for cycle in status:
        print(f"gen: re-centre status at cycle {cycle}: {writer.recentre_status[cycle]:06x}")
    for pol, (figure, source, lag) in enumerate(figures):
        print(f"gen: model output {pol} carries source {source} at lag {lag}, SNR {figure:.2f} dB")
    with open(os.path.join(args.out, "model.json"), "w") as handle:
        json.dump({"events": [[int(e[0]), int(e[1]), int(e[2]), list(e[3])] for e in events],
                   "centroids": places, "snr_db": [f[0] for f in figures]}, handle)
    return 0


if __name__ == "__main__":
    sys.exit(main())
