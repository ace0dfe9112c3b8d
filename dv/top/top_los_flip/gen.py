# Stimulus for loss of signal with the carrier offset's sign flipped on its return

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import channel  # noqa: E402
import framing  # noqa: E402
import toptest  # noqa: E402

SUPERFRAMES = 24
START_SYMBOL = 500
OFFSET_HZ = 2.5e9

# Cut the signal for 600 beats at P = 16 from the middle of superframe 10, which leaves two whole
# superframes after the first lock, and bring it back at -2.5 GHz
LOSS_FIRST = 10 * framing.SUPERFRAME + 4100 - START_SYMBOL
LOSS_SYMBOLS = 9600

LINK = channel.Channel(
    mode="qpsk",
    cd_ps_nm=100.0,
    dgd_ps=5.0,
    sop="random",
    freq_offset_hz=OFFSET_HZ,
    freq_steps=((LOSS_FIRST, -OFFSET_HZ),),
    linewidth_hz=500e3,
    snr_db=20.0,
    adc_rms=32.0,
    start_symbol=START_SYMBOL,
    signal_loss=((LOSS_FIRST, LOSS_SYMBOLS),),
)

if __name__ == "__main__":
    loss = toptest.load_test_module("top_los", "gen")
    settings = loss.generate(sys.argv[1:], LINK, SUPERFRAMES,
                             {"offset_mhz": round(OFFSET_HZ / 1e6)})
    print("gen: loss of signal from stream symbol %d for %d symbols, threshold %d, offset %+.1f"
          " GHz before and %+.1f GHz after" % (LOSS_FIRST, LOSS_SYMBOLS, settings["los_threshold"],
                                             OFFSET_HZ / 1e9, -OFFSET_HZ / 1e9))
