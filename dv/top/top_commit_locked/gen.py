# Stimulus for a shadow commit in lock

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import channel  # noqa: E402
import toptest  # noqa: E402

SUPERFRAMES = 18

LINK = channel.Channel(
    mode="qpsk",
    cd_ps_nm=100.0,
    dgd_ps=5.0,
    sop="random",
    freq_offset_hz=1.0e9,
    linewidth_hz=500e3,
    snr_db=20.0,
    adc_rms=32.0,
)

if __name__ == "__main__":
    toptest.generate(sys.argv[1:], LINK, SUPERFRAMES,
                     {"lock_beats": 5000, "watchdog_cycles": 90000, "fe_gain": 512})
