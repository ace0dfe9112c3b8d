#!/usr/bin/env python3
"""CMA on QPSK with the Y input 12 dB down, so that output Y converges long after X."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "mimo_common"))
from channel import qpsk, quantize, transmit  # noqa: E402
from schedule import arguments, play  # noqa: E402

BEATS = 1200
SNR_DB = 20.0
Y_SCALE = 0.25
THRESHOLD = 4096
POWER_EVERY = 4


def first_below(trace, threshold):
    """First checked beat from which an error power stays below the threshold."""
    above = [index for index, value in enumerate(trace) if value >= threshold]
    if not above:
        return 0
    return (above[-1] + 1) * POWER_EVERY if above[-1] + 1 < len(trace) else None


def main():
    args = arguments()
    p = args.symbols_per_beat
    rng = np.random.default_rng(args.seed)

    # Attenuate the Y lane only, with no rotation between the lanes
    symbols = qpsk(rng, BEATS * p)
    wave = transmit(symbols, rng, dgd_samples=0, snr_db=SNR_DB, sop=False)
    wave[1] *= Y_SCALE
    samples = quantize(wave)

    schedule = []
    for beat in range(BEATS):
        if beat % 5 == 2:
            schedule.append({})
        schedule.append({"samples": samples[:, 2 * p * beat:2 * p * (beat + 1), :],
                         "out_beat": beat & 0xFFFF, "in_beat": beat})
    schedule += [{} for _ in range(40)]
    print(f"gen: {BEATS} QPSK beats at P={p}, SNR {SNR_DB} dB, Y input at {Y_SCALE}, "
          f"{len(schedule)} cycles")

    # Play the schedule and check both error powers every few beats
    model, outputs, writer, _ = play(args.out, p, schedule, power_every=POWER_EVERY)
    traces = [[value[pol] for _, value in writer.power_trace] for pol in range(2)]
    below = [first_below(trace, THRESHOLD) for trace in traces]
    print(f"gen: {len(writer.power_trace)} error power checks, final {model.error_power}")
    print(f"gen: model error power below {THRESHOLD} from beat {below[0]} on X and {below[1]} on Y")

    # Refuse a stimulus in which Y is not much later than X
    if below[0] is None or below[1] is None or below[1] < below[0] + 200:
        print("gen: the stimulus does not separate the two outputs")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
