# Stimulus for the frame synchronizer's status across the start of tracking

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import channel  # noqa: E402
import toptest  # noqa: E402

SUPERFRAMES = 12

LINK = channel.Channel(
    mode="qpsk",
    sop="random",
    snr_db=20.0,
    adc_rms=32.0,
)

if __name__ == "__main__":
    toptest.generate(sys.argv[1:], LINK, SUPERFRAMES,
                     {"lock_beats": 6000, "watchdog_cycles": 60000, "fe_gain": 512,
                      "after_tag_cycles": 1024})
