# Stimulus for the input SNR

import json
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import channel  # noqa: E402
import reference  # noqa: E402
import toptest  # noqa: E402
import vectors  # noqa: E402

# Samples per lane of one window, at every size
WINDOW_SAMPLES = 2 ** 16
WINDOWS_PER_POINT = 3
POINTS_DB = (14.0, 17.0, 20.0)
# Seed 71's drawing of use case 7: CD, carrier offset, 50 ps DGD, 1.5 dB PDL, 500 kHz
LINK = channel.Channel(mode="16qam", cd_ps_nm=1398.0, dgd_ps=50.0, pdl_db=1.5, sop="random",
                       freq_offset_hz=317.7e6, linewidth_hz=500e3, adc_rms=32.0, start_symbol=0)


def link_for(points):
    """The link with one SNR point per WINDOWS_PER_POINT windows."""
    symbols = WINDOWS_PER_POINT * WINDOW_SAMPLES // 2
    steps = tuple((number * symbols, snr) for number, snr in enumerate(points) if number)
    return channel.Channel(**dict(LINK.__dict__, snr_db=points[0], snr_steps=steps))


def main():
    args = toptest.options(sys.argv[1:])
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    samples = 2 * args.symbols_per_beat
    windows = WINDOWS_PER_POINT * len(POINTS_DB)
    superframes = -(-windows * WINDOW_SAMPLES // (2 * 8192)) + 1
    link = link_for(POINTS_DB)
    print("gen: %d superframes of use case 7's link, points %s dB" % (superframes, POINTS_DB),
          flush=True)
    adc, _ = channel.build(link, superframes, args.seed)
    adc = adc[:, :windows * WINDOW_SAMPLES]
    beats = vectors.write_adc(out / "adc.hex", adc, samples)

    # Run the model over the same beats
    model = reference.InputSnr(samples)
    for beat in range(beats):
        model.process(adc[:, beat * samples:(beat + 1) * samples])
    truth = [snr for snr in POINTS_DB for _ in range(WINDOWS_PER_POINT)]
    for number, (value, snr) in enumerate(zip(model.values, truth)):
        print("gen: window %d, emulator %.1f dB, model %.3f dB" % (number, snr, value / 256),
              flush=True)
    (out / "expected.json").write_text(json.dumps({"values": model.values, "truth": truth,
                                                   "totals": model.totals,
                                                   "beats_per_window": model.beats}))
    print("gen: %d ADC beats of %d samples, %d windows of %d beats" % (beats, samples, windows,
                                                                     model.beats), flush=True)


if __name__ == "__main__":
    main()
