# Stimulus for a hard and a soft reset in lock

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import channel  # noqa: E402
import toptest  # noqa: E402

# Superframes and limits per size. The run holds three locks, which at P = 128 need about
# 11,000 beats, too long for the test list.
RUNS = {
    16: (33, {"lock_beats": 5000, "relock_beats": 5000, "watchdog_cycles": 40000}),
    128: (200, {"lock_beats": 4600, "relock_beats": 4600, "watchdog_cycles": 20000}),
}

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
    argv = sys.argv[1:]
    symbols = toptest.options(argv).symbols_per_beat
    if symbols not in RUNS:
        sys.exit("gen: no run length for %d symbols per beat" % symbols)
    superframes, limits = RUNS[symbols]
    toptest.generate(argv, LINK, superframes, dict(limits, fe_gain=512))
