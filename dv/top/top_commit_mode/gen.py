# Stimulus for a mode commit in lock

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import channel  # noqa: E402
import framing  # noqa: E402
import toptest  # noqa: E402

SUPERFRAMES = 16
START_SYMBOL = 1000
SWITCH_SUPERFRAME = 10

LINK = channel.Channel(
    mode="qpsk",
    cd_ps_nm=100.0,
    dgd_ps=5.0,
    sop="random",
    freq_offset_hz=1.0e9,
    linewidth_hz=500e3,
    snr_db=20.0,
    adc_rms=32.0,
    start_symbol=START_SYMBOL,
)


def generate(argv, superframes, switch_superframe, watchdog_cycles):
    symbols = toptest.options(argv).symbols_per_beat

    # Find the switch beat
    switch_beat = (switch_superframe * framing.SUPERFRAME - START_SYMBOL) // symbols
    toptest.generate(argv, LINK, superframes,
                     {"lock_beats": 4000, "watchdog_cycles": watchdog_cycles, "fe_gain": 512,
                      "switch_beat": switch_beat},
                     switch=(switch_superframe, "16qam"))
    print("gen: 16QAM from superframe %d, ADC beat %d" % (switch_superframe, switch_beat))


if __name__ == "__main__":
    generate(sys.argv[1:], SUPERFRAMES, SWITCH_SUPERFRAME, 70000)
