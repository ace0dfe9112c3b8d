# Stimulus for pilots split across blocks

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import framing  # noqa: E402
import toptest  # noqa: E402

CLOCK_PPM = -100.0

# Run limits per size
RUNS = {
    16: (30, {"lock_beats": 5000, "watchdog_cycles": 40000}),
    128: (74, {"lock_beats": 4600, "watchdog_cycles": 10000}),
}

# ADC beat at which a block edge should sit on a pilot at P = 128. The edges move 0.0256 samples
# a beat, so they need about 320 beats on each side of it to pass the pilot with 8 samples to
# spare.
STRADDLE_BEAT = 4150


def straddle_start(symbols, beat):
    """Start symbol that puts the edge ahead of block beat on a pilot's centre sample.

    Block k begins at ADC sample kS - S/2, which is transmitted sample
    (kS - S/2)(1 + ppm) of the stream, and pilots sit on every 128th
    transmitted sample counted from the superframe start.
    """
    samples = 2 * symbols
    spacing = 2 * framing.PILOT_SPACING
    edge = (beat * samples - samples // 2) * (1 + CLOCK_PPM * 1e-6)
    return int(round((-edge % spacing) / 2)) % framing.PILOT_SPACING


if __name__ == "__main__":
    argv = sys.argv[1:]
    symbols = toptest.options(argv).symbols_per_beat
    if symbols not in RUNS:
        sys.exit("gen: no run length for %d symbols per beat" % symbols)
    superframes, limits = RUNS[symbols]

    # Sweep every block-edge phase at P = 16, and place the straddle where pilots sit at two
    # places of every block
    start_symbol = None
    if symbols >= framing.PILOT_SPACING:
        start_symbol = straddle_start(symbols, STRADDLE_BEAT)
        print("gen: start symbol %d puts a block edge on a pilot at ADC beat %d"
              % (start_symbol, STRADDLE_BEAT))
    training = toptest.load_test_module("top_qpsk_slip_training", "gen")
    link = training.link(CLOCK_PPM, start_symbol)
    toptest.generate(argv, link, superframes, dict(limits, fe_gain=512))
