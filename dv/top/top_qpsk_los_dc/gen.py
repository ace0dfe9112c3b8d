# Stimulus for a silence on a QPSK link with DC on its lanes, and the return

import dataclasses
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import toptest  # noqa: E402

los = toptest.load_test_module("top_los", "gen")

# Room for the relock bound of use case 3 after the return, and three superframes after it
SUPERFRAMES = 52
RELOCK_BEATS = 20000
DC_LSB = 0.4

LINK = dataclasses.replace(los.LINK, signal_loss=(), silence=((los.LOSS_FIRST, los.LOSS_SYMBOLS),),
                           adc_dc_lsb=DC_LSB)

if __name__ == "__main__":
    settings = los.generate(sys.argv[1:], LINK, SUPERFRAMES,
                            {"relock_beats": RELOCK_BEATS, "watchdog_cycles": 60000})
    print("gen: zero samples from stream symbol %d for %d symbols, %.1f LSB DC on every lane, "
          "threshold %d" % (los.LOSS_FIRST, los.LOSS_SYMBOLS, DC_LSB, settings["los_threshold"]))
