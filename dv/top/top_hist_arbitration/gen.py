# Stimulus for histogram access arbitration

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import channel  # noqa: E402
import toptest  # noqa: E402

SUPERFRAMES = 4

LINK = channel.Channel(
    mode="qpsk",
    sop="random",
    snr_db=20.0,
    adc_rms=32.0,
)

if __name__ == "__main__":
    toptest.generate(sys.argv[1:], LINK, SUPERFRAMES,
                     {"watchdog_cycles": 40000, "fe_gain": 512, "count_beats": 1500})
