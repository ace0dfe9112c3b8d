# Stimulus that puts both equalizer outputs on one polarization during acquisition

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import channel  # noqa: E402
import toptest  # noqa: E402

SUPERFRAMES = 20

# Y carries the X symbols from after the clock step (about 1,980 beats at P = 16 with
# seed 1) for 1,500 beats, because the timing detector needs both polarizations
SAME_FIRST = 32000
SAME_SYMBOLS = 24000

LINK = channel.Channel(
    mode="qpsk",
    cd_ps_nm=100.0,
    dgd_ps=5.0,
    sop="random",
    freq_offset_hz=1.0e9,
    linewidth_hz=500e3,
    snr_db=20.0,
    adc_rms=32.0,
    start_symbol=0,
    same_symbols=((SAME_FIRST, SAME_SYMBOLS),),
)

if __name__ == "__main__":
    argv = sys.argv[1:]
    symbols = toptest.options(argv).symbols_per_beat
    toptest.generate(argv, LINK, SUPERFRAMES,
                     {"lock_beats": 9000, "watchdog_cycles": 40000, "fe_gain": 512,
                      "same_first_beat": SAME_FIRST // symbols,
                      "same_end_beat": (SAME_FIRST + SAME_SYMBOLS) // symbols})
