# Stimulus for 16QAM at full rate with the symbol clock 100 ppm fast

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import channel  # noqa: E402
import toptest  # noqa: E402

# The first drop needs 2S + 1 surplus samples, about 20,000 beats after the loop closes. 54
# superframes at P = 16 hold that drop, the relock within relock_beats and RDE within three
# superframes of it.
SUPERFRAMES = 54

LINK = channel.Channel(
    mode="16qam",
    cd_ps_nm=100.0,
    dgd_ps=5.0,
    sop="random",
    freq_offset_hz=1.0e9,
    linewidth_hz=500e3,
    clock_ppm=100.0,
    snr_db=20.0,
    adc_rms=32.0,
)

if __name__ == "__main__":
    argv = sys.argv[1:]
    if toptest.options(argv).symbols_per_beat != 16:
        sys.exit("gen: the run length is set for 16 symbols per beat")
    toptest.generate(argv, LINK, SUPERFRAMES,
                     {"lock_beats": 6000, "relock_beats": 3000, "watchdog_cycles": 40000,
                      "fe_gain": 512})
