# Stimulus for a fade of a few beats on a 16QAM link in lock

import dataclasses
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import toptest  # noqa: E402

los = toptest.load_test_module("top_16qam_los", "gen")

# Room for the relock bound of use case 3 after the fade, and three superframes after it
SUPERFRAMES = 55
RELOCK_BEATS = 20000
FADE_BEATS = 6
DC_LSB = 0.4

if __name__ == "__main__":
    argv = sys.argv[1:]
    symbols = toptest.options(argv).symbols_per_beat

    # Zero every lane for whole beats from the middle of superframe 12, after RDE has started
    fade_beat = -(-los.LOSS_FIRST // symbols)
    fade = (fade_beat * symbols, FADE_BEATS * symbols)
    link = dataclasses.replace(los.LINK, signal_loss=(), silence=(fade,), adc_dc_lsb=DC_LSB)
    settings = {"lock_beats": 6000, "relock_beats": RELOCK_BEATS, "watchdog_cycles": 64000,
                "fe_gain": 512, "fade_beat": fade_beat, "fade_beats": FADE_BEATS}
    out, adc, tx = toptest.generate(argv, link, SUPERFRAMES, settings)

    # Set the loss threshold 10 dB under the signal's power, in FE_POWER units
    power = 256 * np.mean(adc.astype(float) ** 2)
    settings["los_threshold"] = int(power / 10)
    settings.update({"cd_ps_nm": round(link.cd_ps_nm), "mode": 1, "diff_decode": 0})
    toptest.write_settings(out, settings)
    print("gen: zero samples in ADC beats %d to %d (stream symbols %d to %d), %.1f LSB DC on "
          "every lane, threshold %d" % (fade_beat, fade_beat + FADE_BEATS - 1, fade[0],
                                        fade[0] + fade[1] - 1, DC_LSB, settings["los_threshold"]))
