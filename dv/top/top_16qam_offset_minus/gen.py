# Stimulus for the DP-16QAM chain at a large negative carrier offset

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import channel  # noqa: E402
import toptest  # noqa: E402

SUPERFRAMES = 28

# Use case 7's seed 72 at P = 32, with the dispersion scaled to the same share of the
# overlap-save block (-520 of about 600 ps/nm)
LINK = channel.Channel(
    mode="16qam",
    cd_ps_nm=-520.0,
    dgd_ps=50.0,
    pdl_db=1.5,
    sop="random",
    freq_offset_hz=-2.4e9,
    linewidth_hz=500e3,
    snr_db=17.0,
    adc_rms=32.0,
)

if __name__ == "__main__":
    toptest.generate(sys.argv[1:], LINK, SUPERFRAMES,
                     {"lock_beats": 8000, "watchdog_cycles": 120000, "fe_gain": 512})
