# Stimulus for a silence in Gaussian noise on every lane

import json
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import toptest  # noqa: E402
import vectors  # noqa: E402

NOISE_RMS = 32.0
DC_LSB = 0.4
BEFORE_BEATS = 1500
SILENT_BEATS = 150

# Capture once in settled noise and once 1,500 beats after the return. The first capture
# starts early because its drain takes about 40 cycles per beat at P = 32.
CAPTURE_BEATS = 64
CAPTURE_BEFORE = 400
CAPTURE_AFTER = BEFORE_BEATS + SILENT_BEATS + 1500
TOTAL_BEATS = CAPTURE_AFTER + 200

if __name__ == "__main__":
    args = toptest.options(sys.argv[1:])
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    for pattern in ("*adc_log.txt", "*notes.txt", "*capture_*.txt", "adc.hex", "run.json"):
        for stale in out.glob(pattern):
            stale.unlink()
    samples = 2 * args.symbols_per_beat

    # Draw the noise, then zero every lane in the silence
    rng = np.random.default_rng(args.seed)
    noise = rng.normal(0, NOISE_RMS, (4, TOTAL_BEATS * samples)) + DC_LSB
    lanes = np.clip(np.round(noise), -128, 127).astype(np.int8)
    lanes[:, BEFORE_BEATS * samples:(BEFORE_BEATS + SILENT_BEATS) * samples] = 0
    beats = vectors.write_adc(out / "adc.hex", lanes, samples)

    meta = {"seed": args.seed, "symbols_per_beat": args.symbols_per_beat, "beats": beats,
            "noise_rms": NOISE_RMS, "dc_lsb": DC_LSB, "silence_first": BEFORE_BEATS,
            "silence_beats": SILENT_BEATS, "capture_beats": CAPTURE_BEATS}
    (out / "run.json").write_text(json.dumps(meta, indent=1))
    toptest.write_settings(out, {"capture_beats": CAPTURE_BEATS,
                                 "capture_before": CAPTURE_BEFORE,
                                 "capture_after": CAPTURE_AFTER,
                                 "watchdog_cycles": 4 * TOTAL_BEATS})
    rails = np.mean((lanes == -128) | (lanes == 127))
    print("gen: %d beats of %d samples, noise %.0f LSB RMS with %.1f LSB DC, zero from beat %d "
          "for %d beats, rail fraction %.1e" % (beats, samples, NOISE_RMS, DC_LSB, BEFORE_BEATS,
                                                SILENT_BEATS, rails))
