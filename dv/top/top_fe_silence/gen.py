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
RECOVERY_BEATS = 1500
UNITY_GAIN = 256

# Capture once in settled noise and once RECOVERY_BEATS after the return. The first capture
# starts early because its drain takes about 40 cycles per beat at P = 32.
CAPTURE_BEATS = 64
CAPTURE_BEFORE = 400


def generate(argv, dc_lsb=DC_LSB, silent_beats=SILENT_BEATS, q_scale=1.0,
             gains=(UNITY_GAIN,) * 4):
    """Noise, a silence and noise again, with the Q lanes q_scale times the I lanes in
    amplitude and the stronger lane at NOISE_RMS, and lane gains committed before the first beat.
    """
    args = toptest.options(argv)
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    for pattern in ("*adc_log.txt", "*notes.txt", "*capture_*.txt", "adc.hex", "run.json"):
        for stale in out.glob(pattern):
            stale.unlink()
    samples = 2 * args.symbols_per_beat
    capture_after = BEFORE_BEATS + silent_beats + RECOVERY_BEATS
    total_beats = capture_after + 200

    # Draw the noise at each lane's level, then zero every lane in the silence
    rng = np.random.default_rng(args.seed)
    rms_i = NOISE_RMS / max(q_scale, 1.0)
    lane_rms = np.array([rms_i, rms_i * q_scale, rms_i, rms_i * q_scale])
    noise = rng.normal(0, 1, (4, total_beats * samples)) * lane_rms[:, None] + dc_lsb
    lanes = np.clip(np.round(noise), -128, 127).astype(np.int8)
    lanes[:, BEFORE_BEATS * samples:(BEFORE_BEATS + silent_beats) * samples] = 0
    beats = vectors.write_adc(out / "adc.hex", lanes, samples)

    meta = {"seed": args.seed, "symbols_per_beat": args.symbols_per_beat, "beats": beats,
            "noise_rms": NOISE_RMS, "lane_rms": lane_rms.tolist(), "dc_lsb": dc_lsb,
            "gains": list(gains), "silence_first": BEFORE_BEATS, "silence_beats": silent_beats,
            "capture_beats": CAPTURE_BEATS}
    (out / "run.json").write_text(json.dumps(meta, indent=1))
    settings = {"capture_beats": CAPTURE_BEATS, "capture_before": CAPTURE_BEFORE,
                "capture_after": capture_after, "watchdog_cycles": 4 * total_beats}
    if tuple(gains) != (UNITY_GAIN,) * 4:
        settings.update({"fe_gain_%d" % lane: gain for lane, gain in enumerate(gains)})
    toptest.write_settings(out, settings)
    rails = np.mean((lanes == -128) | (lanes == 127))
    print("gen: %d beats of %d samples, noise %s LSB RMS on XI, XQ, YI, YQ with %.2f LSB DC, "
          "gains %s, zero from beat %d for %d beats, rail fraction %.1e"
          % (beats, samples, "/".join("%.1f" % rms for rms in lane_rms), dc_lsb,
             "/".join(map(str, gains)), BEFORE_BEATS, silent_beats, rails))


if __name__ == "__main__":
    generate(sys.argv[1:])
