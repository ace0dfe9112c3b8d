#!/usr/bin/env python3
"""16QAM RDE on rings raised by the noise power, at three noise levels."""

import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "mimo_common"))
from channel import qam16, quantize, transmit  # noqa: E402
from schedule import arguments, play  # noqa: E402

SNR_DB = (13.5, 17.0, 22.0)
HELD_BEATS = 100
RDE_BEATS = 1500
RESET_CYCLES = 3
DRAIN_CYCLES = 40
BUBBLE_RATE = 0.1

# The sequencer's CMA step: a hold, then an exit on a beat with each error power below the
# 16QAM threshold (CMA_THRESHOLD reset value), so that tracking starts on converged outputs
CMA_THRESHOLD = 5200
CMA_SETTLE_BEATS = 64
CMA_MOST_BEATS = 3000


def ring_offset(snr_db, scale=1.0):
    """Offset N that chd_llr hands over for a noise power at snr_db, through its clamp."""
    variance = round(scale * 10 * 256 ** 2 / (18 * 10 ** (snr_db / 10)))
    variance = min(3641, max(36, variance))
    return (variance * 1179640 + 2 ** 15) >> 16


def channel_symbols(seed, number, p):
    """Symbols and samples of one level, enough for the longest CMA step."""
    rng = np.random.default_rng([seed, number])
    symbols = qam16(rng, (CMA_MOST_BEATS + HELD_BEATS + RDE_BEATS) * p)
    samples = quantize(transmit(symbols, rng, dgd_samples=1, snr_db=SNR_DB[number]))
    return symbols, samples


def segment(rng, p, snr_db, first_beat, samples, cma_beats, tracking_beats):
    """Cycles of one noise level: soft reset, CMA, tracking on CMA while the estimate is clear,
    then RDE with an offset that is updated once and cleared for a few cycles once."""
    s = 2 * p
    beats = cma_beats + tracking_beats
    common = {"mode": 1, "mu_cma": 9, "mu_rde": 10, "mu_qam": 10, "reseed": 1}
    offset = ring_offset(snr_db)
    update = ring_offset(snr_db, 1.12)
    cycles = [dict(common, dp_reset=1, ring_valid=0) for _ in range(RESET_CYCLES)]

    # Garbage on the offset while the valid bit is clear must not reach the error
    garbage = int(rng.integers(0, 65539))
    beat = 0
    rde_cycle = None
    update_cycle = None
    clear_cycle = None
    while beat < beats:
        cycle = len(cycles)
        tracking = beat >= cma_beats
        if tracking and beat >= cma_beats + HELD_BEATS and rde_cycle is None:
            rde_cycle = cycle + int(rng.integers(0, 4))
        if rde_cycle is not None and update_cycle is None and beat >= cma_beats + HELD_BEATS + 300:
            update_cycle = cycle + int(rng.integers(0, 4))
            clear_cycle = update_cycle + 200 + int(rng.integers(0, 8))
        valid = rde_cycle is not None and cycle >= rde_cycle
        if clear_cycle is not None and clear_cycle <= cycle < clear_cycle + 3:
            valid = False
        value = offset if valid or rde_cycle is not None else garbage
        if update_cycle is not None and cycle >= update_cycle:
            value = update
        row = dict(common, rde_enable=int(tracking), track=int(tracking), ring_valid=int(valid),
                   ring_offset=value)
        if rng.random() < BUBBLE_RATE:
            cycles.append(row)
            continue
        row.update(samples=samples[:, s * beat:s * (beat + 1), :], out_beat=first_beat + beat)
        cycles.append(row)
        beat += 1

    # Drain the pipeline before the next soft reset
    cycles += [dict(cycles[-1], samples=None) for _ in range(DRAIN_CYCLES)]
    return cycles, {"snr_db": snr_db, "offset": offset, "update": update, "garbage": garbage}


def output_powers(outputs, ends, measured=300):
    """Mean output power over the last RDE beats of each level, found by their tags."""
    powers = []
    for last in ends:
        kept = [symbols for tag, symbols in outputs if last - measured <= tag < last]
        z = np.concatenate(kept, axis=1).astype(float)
        powers.append(float(np.mean(z[..., 0] ** 2 + z[..., 1] ** 2)))
    return powers


def main():
    args = arguments()
    p = args.symbols_per_beat

    # Build the levels one after the other, each CMA step ending as the sequencer ends it
    schedule = []
    levels = []
    all_symbols = []
    ends = []
    first_beat = 0
    scratch = os.path.join(args.out, "cma")
    for number, snr_db in enumerate(SNR_DB):
        symbols, samples = channel_symbols(args.seed, number, p)

        # Find the exit on a trial of CMA alone, with the same bubbles
        trial, _ = segment(np.random.default_rng([args.seed, number, 1]), p, snr_db, first_beat,
                           samples, CMA_MOST_BEATS, 0)
        _, _, writer, _ = play(scratch, p, schedule + trial, final_status=False, power_every=1)
        powers = writer.power_trace[first_beat:]
        cma_beats = next((beat + 1 for beat, (_, power) in enumerate(powers)
                          if beat >= CMA_SETTLE_BEATS and max(power) < CMA_THRESHOLD), None)
        if cma_beats is None:
            sys.exit(f"gen: {snr_db} dB, CMA not below {CMA_THRESHOLD} in {CMA_MOST_BEATS} beats")
        cycles, level = segment(np.random.default_rng([args.seed, number, 1]), p, snr_db,
                                first_beat, samples, cma_beats, HELD_BEATS + RDE_BEATS)
        schedule += cycles
        first_beat += cma_beats + HELD_BEATS + RDE_BEATS
        ends.append(first_beat)
        all_symbols.append(symbols[:, :(cma_beats + HELD_BEATS + RDE_BEATS) * p])
        level.update(cma_beats=cma_beats, end_beat=first_beat)
        levels.append(level)
        print(f"gen: {snr_db} dB, CMA step of {cma_beats} beats, ring offset {level['offset']} "
              f"then {level['update']}, {level['garbage']} while clear, {len(cycles)} cycles",
              flush=True)

    # Play the same cycles on nominal rings for comparison, then the test itself
    nominal = [dict(entry, ring_offset=0) for entry in schedule]
    _, nominal_outputs, _, _ = play(os.path.join(args.out, "nominal"), p, nominal)
    for level, power in zip(levels, output_powers(nominal_outputs, ends)):
        level["nominal_power"] = power
    model, outputs, _, events = play(args.out, p, schedule, power_every=50, rings_every=25)
    for level, power in zip(levels, output_powers(outputs, ends)):
        level["model_power"] = power
    np.save(os.path.join(args.out, "symbols.npy"), np.concatenate(all_symbols, axis=1))
    with open(os.path.join(args.out, "levels.json"), "w") as handle:
        json.dump(levels, handle, indent=1)
    for level in levels:
        print(f"gen: {level['snr_db']} dB, model output power {level['model_power']:.0f}, "
              f"{level['nominal_power']:.0f} on nominal rings")
    print(f"gen: {len(schedule)} cycles at P={p}, {len(outputs)} output beats, "
          f"final error power {model.error_power}, re-seeds {len(events)}")


if __name__ == "__main__":
    main()
