# Stimulus for singular equalizer outputs

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import channel  # noqa: E402
import toptest  # noqa: E402

# Superframes, first symbol and length of the window in which Y carries the X symbols, and
# limits, per size. The window opens after the clock step, because the timing detector needs both
# polarizations (about 1,980 beats at P = 16 with seed 1 and 2,570 at P = 128 with seed 3), and
# lasts 1,500 beats. The run at P = 128 is too long for the test list.
RUNS = {
    16: (20, 32000, 24000, {"lock_beats": 9000, "watchdog_cycles": 40000}),
    128: (120, 2600 * 128, 1500 * 128, {"lock_beats": 7600, "watchdog_cycles": 16000}),
}


def link(same_first, same_symbols):
    return channel.Channel(
        mode="qpsk",
        cd_ps_nm=100.0,
        dgd_ps=5.0,
        sop="random",
        freq_offset_hz=1.0e9,
        linewidth_hz=500e3,
        snr_db=20.0,
        adc_rms=32.0,
        start_symbol=0,
        same_symbols=((same_first, same_symbols),),
    )


if __name__ == "__main__":
    argv = sys.argv[1:]
    symbols = toptest.options(argv).symbols_per_beat
    if symbols not in RUNS:
        sys.exit("gen: no run length for %d symbols per beat" % symbols)
    superframes, same_first, same_symbols, limits = RUNS[symbols]
    settings = dict(limits, fe_gain=512, same_first_beat=same_first // symbols,
                    same_end_beat=(same_first + same_symbols) // symbols)
    toptest.generate(argv, link(same_first, same_symbols), superframes, settings)
