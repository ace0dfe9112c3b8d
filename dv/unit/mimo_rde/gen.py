#!/usr/bin/env python3
"""16QAM acquisition by CMA, then RDE, with T/2 DGD, random SOP and AWGN."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "mimo_common"))
from channel import qam16, quantize, transmit  # noqa: E402
from mimo_model import MimoModel  # noqa: E402
from schedule import arguments, play  # noqa: E402

CMA_BEATS = 1200
RDE_BEATS = 800
SNR_DB = 25.0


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
    s = 2 * p
    rng = np.random.default_rng(args.seed)

    beats = CMA_BEATS + RDE_BEATS
    symbols = qam16(rng, beats * p)
    samples = quantize(transmit(symbols, rng, dgd_samples=1, snr_db=SNR_DB))
    common = {"mode": 1, "mu_cma": 9, "mu_rde": 10, "reseed": 1}
    schedule = []
    for beat in range(beats):
        rde = 1 if beat >= CMA_BEATS else 0
        schedule.append(dict(common, samples=samples[:, s * beat:s * (beat + 1), :], out_beat=beat,
                             rde_enable=rde, track=rde))
    schedule += [dict(common, rde_enable=1, track=1) for _ in range(40)]
    print(f"gen: {CMA_BEATS} CMA and {RDE_BEATS} RDE beats of 16QAM at P={p}, SNR {SNR_DB} dB")
    model, outputs, _, events = play(args.out, p, schedule)
    print(f"gen: model error power with the taps held at the spike {spike_error_power(samples, p, True)}")
    os.makedirs(args.out, exist_ok=True)
    np.save(os.path.join(args.out, "symbols.npy"), symbols)
    print(f"gen: model error power at the end {model.error_power}, re-seeds {events}")


if __name__ == "__main__":
    main()
