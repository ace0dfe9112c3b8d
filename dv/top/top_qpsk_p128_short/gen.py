# Stimulus for the short DP-QPSK chain run at 128 symbols per beat

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import channel  # noqa: E402
import toptest  # noqa: E402

# Forty-eight superframes are 3,072 beats at P = 128, enough for the clock hold, lock and a few
# hundred beats after it
SUPERFRAMES = 48

LINK = channel.Channel(
    mode="qpsk",
    cd_ps_nm=800.0,
    dgd_ps=5.0,
    sop="random",
    freq_offset_hz=1.0e9,
    linewidth_hz=500e3,
    snr_db=10.0,
    adc_rms=32.0,
)

if __name__ == "__main__":
    toptest.generate(sys.argv[1:], LINK, SUPERFRAMES,
                     {"lock_beats": 2600, "watchdog_cycles": 30000, "fe_gain": 512})
