# Stimulus for a late and an early tagged commit of the mode in lock

import dataclasses
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import framing  # noqa: E402
import toptest  # noqa: E402

MODE_TEST = toptest.load_test_module("top_commit_mode", "gen")
SUPERFRAMES = 20
QAM_SUPERFRAME = 12
QPSK_SUPERFRAME = 16

LINK = dataclasses.replace(MODE_TEST.LINK, snr_db=24.0)


def start_beat(superframe, symbols):
    """ADC beat that holds the first symbol of a transmitted superframe."""
    return (superframe * framing.SUPERFRAME - MODE_TEST.START_SYMBOL) // symbols


if __name__ == "__main__":
    argv = sys.argv[1:]
    symbols = toptest.options(argv).symbols_per_beat
    settings = {"lock_beats": 4000, "watchdog_cycles": 40000, "fe_gain": 512,
                "qam_beat": start_beat(QAM_SUPERFRAME, symbols),
                "qpsk_beat": start_beat(QPSK_SUPERFRAME, symbols)}
    toptest.generate(argv, LINK, SUPERFRAMES, settings,
                     switch=[(QAM_SUPERFRAME, "16qam"), (QPSK_SUPERFRAME, "qpsk")])
    print("gen: 16QAM from superframe %d (ADC beat %d), QPSK again from superframe %d (ADC beat "
          "%d)" % (QAM_SUPERFRAME, settings["qam_beat"], QPSK_SUPERFRAME, settings["qpsk_beat"]))
