# Stimulus for a loss of signal in the middle of a 16QAM superframe and its return

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import channel  # noqa: E402
import framing  # noqa: E402
import toptest  # noqa: E402

SUPERFRAMES = 30
START_SYMBOL = 500

# Signal cut for 600 beats at P = 16 from the middle of superframe 12, after RDE has started
LOSS_FIRST = 12 * framing.SUPERFRAME + 4100 - START_SYMBOL
LOSS_SYMBOLS = 9600

# Confirm the loss well after the first dark beat, so that the estimate is seen cleared before
LOS_BEATS = 128

LINK = channel.Channel(
    mode="16qam",
    cd_ps_nm=100.0,
    dgd_ps=5.0,
    sop="random",
    freq_offset_hz=1.0e9,
    linewidth_hz=500e3,
    snr_db=20.0,
    adc_rms=32.0,
    start_symbol=START_SYMBOL,
    signal_loss=((LOSS_FIRST, LOSS_SYMBOLS),),
)

if __name__ == "__main__":
    argv = sys.argv[1:]
    symbols = toptest.options(argv).symbols_per_beat
    settings = {"lock_beats": 6000, "relock_beats": 5000, "watchdog_cycles": 120000,
                "fe_gain": 512, "los_beats": LOS_BEATS}
    out, adc, tx = toptest.generate(argv, LINK, SUPERFRAMES, settings)

    # Set the loss threshold 10 dB under the signal's power, in FE_POWER units
    power = 256 * np.mean(adc.astype(float) ** 2)
    settings["los_threshold"] = int(power / 10)
    settings["loss_beat"] = LOSS_FIRST // symbols
    settings.update({"cd_ps_nm": round(LINK.cd_ps_nm), "mode": 1, "diff_decode": 0})
    toptest.write_settings(out, settings)
    print("gen: loss of signal from stream symbol %d (ADC beat %d) for %d symbols, threshold %d"
          % (LOSS_FIRST, settings["loss_beat"], LOSS_SYMBOLS, settings["los_threshold"]))
