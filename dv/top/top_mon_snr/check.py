# Monitor SNR figures of the DP-16QAM chain against the model and the emulator

import json
import math
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import framing  # noqa: E402
import reference  # noqa: E402
import toptest  # noqa: E402
import vectors  # noqa: E402
from gen import schedule  # noqa: E402

ACCURACY_DB = 0.3
# Readings this close after a window's last beat may still show the window before
LATENCY_BEATS = 64
PILOT_GAIN_DB = 10 * math.log10(18 / 10)


def segment_snr(superframe):
    """Emulator SNR of a transmitted superframe."""
    return [snr for first, snr in schedule() if superframe >= first][-1]


def main(argv):
    args = toptest.options(argv, check=True)
    out = pathlib.Path(args.out)
    samples = 2 * args.symbols_per_beat
    notes = toptest.read_notes(out)
    failures = []

    # Run the model of the input SNR over the same sample file
    adc = vectors.read_adc(out / "adc.hex", samples)
    model = reference.InputSnr(samples)
    for beat in range(adc.shape[1] // samples):
        model.process(adc[:, beat * samples:(beat + 1) * samples])
    window_superframes = model.beats * args.symbols_per_beat // framing.SUPERFRAME
    truth = [segment_snr(number * window_superframes) for number in range(len(model.values))]
    for number, (value, snr) in enumerate(zip(model.values, truth)):
        print("check: window %d, model %.3f dB, emulator %.1f dB" % (number, value / 256, snr))

    # Match every reading with the window it shows
    readings = list(zip(notes.get("mon_input_snr", []), notes.get("mon_beat", []),
                        notes.get("mon_snr", [])))
    if not readings:
        failures.append("no MON_INPUT_SNR reading")
    per_point = {}
    for value, beat, pilot in readings:
        latest = beat // model.beats - 1
        candidates = [latest - 1, latest] if beat % model.beats < LATENCY_BEATS else [latest]
        expected = [model.values[k] if k >= 0 else 0 for k in candidates
                    if k < len(model.values)]
        if value not in expected:
            failures.append("MON_INPUT_SNR %d after %d beats, the model's window gives %s"
                            % (value, beat, expected))
            continue
        window = candidates[expected.index(value)]
        if window < 0:
            continue
        snr = truth[window]
        if abs(value / 256 - snr) > ACCURACY_DB:
            failures.append("MON_INPUT_SNR %.3f dB after %d beats, the emulator %.1f dB"
                            % (value / 256, beat, snr))
        per_point.setdefault(snr, []).append((value / 256, pilot / 256 - PILOT_GAIN_DB))

    # Report both figures at every point
    result = {}
    for _, snr in schedule()[1:]:
        values = per_point.get(snr, [])
        if not values:
            failures.append("no reading at %.1f dB" % snr)
            continue
        input_db = float(np.median([value for value, _ in values]))
        pilot_db = float(np.median([pilot for _, pilot in values]))
        print("check: %.1f dB, MON_INPUT_SNR %.2f dB (%+.2f), Es/N0 from MON_SNR %.2f dB (%+.2f), "
              "%d readings" % (snr, input_db, input_db - snr, pilot_db, pilot_db - snr,
                               len(values)))
        result[str(snr)] = {"input_snr_db": input_db, "pilot_es_n0_db": pilot_db,
                            "readings": len(values)}
    (out / "result.json").write_text(json.dumps(result, indent=1))
    for failure in failures:
        print("check: FAIL %s" % failure)
    if failures:
        raise SystemExit(1)
    print("check: passed")


if __name__ == "__main__":
    main(sys.argv[1:])
