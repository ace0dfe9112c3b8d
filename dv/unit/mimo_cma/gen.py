#!/usr/bin/env python3
"""CMA acquisition on QPSK with T/2 DGD, random SOP and AWGN."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "mimo_common"))
from channel import qpsk, quantize, transmit  # noqa: E402
from mimo_model import MimoModel  # noqa: E402
from schedule import arguments, play  # noqa: E402

BEATS = 1500
SNR_DB = 20.0


def spike_error_power(samples, p, qam):
    """Error power of the model with the taps held at the centre spike."""
    model = MimoModel(p)
    for beat in range(200):
        model.end_of_cycle(beat, 0, 0)
        model.beat(beat, samples[:, 2 * p * beat:2 * p * (beat + 1), :], qam=qam)
    return model.error_power


def main():
    args = arguments()
    p = args.symbols_per_beat
    rng = np.random.default_rng(args.seed)

    symbols = qpsk(rng, BEATS * p)
    samples = quantize(transmit(symbols, rng, dgd_samples=1, snr_db=SNR_DB))

    schedule = []
    for beat in range(BEATS):
        beat_samples = samples[:, 2 * p * beat:2 * p * (beat + 1), :]
        # A bubble every seventh beat keeps the loop timing honest
        if beat % 7 == 3:
            schedule.append({})
        schedule.append({"samples": beat_samples, "out_beat": beat & 0xFFFF, "in_beat": beat,
                         "reseed": 1})
    schedule += [{} for _ in range(40)]
    print(f"gen: {BEATS} QPSK beats at P={p}, SNR {SNR_DB} dB, {len(schedule)} cycles")
    model, outputs, _, events = play(args.out, p, schedule)
    print(f"gen: model error power with the taps held at the spike {spike_error_power(samples, p, False)}")
    os.makedirs(args.out, exist_ok=True)
    np.save(os.path.join(args.out, "symbols.npy"), symbols)
    print(f"gen: model error power at the end {model.error_power}, {len(outputs)} output beats, re-seeds {events}")


if __name__ == "__main__":
    main()
