# Stimulus for the random initial state test

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import channel  # noqa: E402
import toptest  # noqa: E402

LINK = channel.Channel(mode="qpsk", cd_ps_nm=100.0, freq_offset_hz=0.5e9, snr_db=12.0, adc_rms=32.0)

if __name__ == "__main__":
    toptest.generate(sys.argv[1:], LINK, 3, {"watchdog_cycles": 20000, "fe_gain": 512})
