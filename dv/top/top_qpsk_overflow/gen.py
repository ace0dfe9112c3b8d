# Stimulus for full rate with the symbol clock 100 ppm fast

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import channel  # noqa: E402
import toptest  # noqa: E402

# Superframes and limits per size. The first drop needs 2S + 1 surplus samples, about 20,000
# beats after the loop closes at any size, so the run at P = 128 is 440 superframes and too long
# for the test list. At P = 16 the file ends two superframes past the relock limit after that
# drop.
RUNS = {
    16: (52, {"lock_beats": 5000, "relock_beats": 3000, "watchdog_cycles": 35000}),
    128: (440, {"lock_beats": 4600, "relock_beats": 3000, "watchdog_cycles": 35000}),
}

LINK = channel.Channel(
    mode="qpsk",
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
    symbols = toptest.options(argv).symbols_per_beat
    if symbols not in RUNS:
        sys.exit("gen: no run length for %d symbols per beat" % symbols)
    superframes, limits = RUNS[symbols]
    toptest.generate(argv, LINK, superframes, dict(limits, fe_gain=512))
