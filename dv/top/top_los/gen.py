# Stimulus for loss of signal in the middle of a superframe and its return

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import channel  # noqa: E402
import framing  # noqa: E402
import toptest  # noqa: E402

SUPERFRAMES = 23
START_SYMBOL = 500

# Signal cut for 600 beats at P = 16, starting in the middle of superframe 9
LOSS_FIRST = 9 * framing.SUPERFRAME + 4100 - START_SYMBOL
LOSS_SYMBOLS = 9600

LINK = channel.Channel(
    mode="qpsk",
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


def generate(argv, link, superframes, extra=None):
    """Samples and settings of a QPSK link, with the loss threshold from the samples."""
    settings = {"lock_beats": 5000, "relock_beats": 5000, "watchdog_cycles": 90000,
                "fe_gain": 512}
    out, adc, tx = toptest.generate(argv, link, superframes, settings)

    # Set the loss threshold 10 dB under the signal's power, in FE_POWER units
    power = 256 * np.mean(adc.astype(float) ** 2)
    settings["los_threshold"] = int(power / 10)
    settings.update({"cd_ps_nm": round(link.cd_ps_nm), "mode": 0, "diff_decode": 0})
    settings.update(extra or {})
    toptest.write_settings(out, settings)
    return settings


if __name__ == "__main__":
    settings = generate(sys.argv[1:], LINK, SUPERFRAMES)
    print("gen: loss of signal from stream symbol %d for %d symbols, threshold %d"
          % (LOSS_FIRST, LOSS_SYMBOLS, settings["los_threshold"]))
