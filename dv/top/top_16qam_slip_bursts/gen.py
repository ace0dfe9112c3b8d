# Stimulus for phase-noise bursts

import math
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import channel  # noqa: E402
import framing  # noqa: E402
import toptest  # noqa: E402

START_SYMBOL = 3000
BURST_SYMBOLS = 16
STEP_RMS = 0.3

# Start the bursts two superframes after the frame synchronizer locks, which at P = 128 is after
# the superframe where use case 6 starts them
PLACEMENT = {
    16: (10, 24, {"lock_beats": 5000, "watchdog_cycles": 90000}),
    128: (68, 82, {"lock_beats": 6144, "watchdog_cycles": 40000}),
}

# Place the bursts
TURNS = ((3000, 1), (20, -1), (4128, 2), (6001, 1), (1000, 0), (7000, -1))


def bursts(first):
    """Bursts as (superframe, symbol in superframe, net quarter turns), two superframes apart."""
    return tuple((first + 2 * number, position, quarters)
                 for number, (position, quarters) in enumerate(TURNS))


def stream_symbol(superframe, position):
    return superframe * framing.SUPERFRAME + position - START_SYMBOL


def link(first):
    """Use case 6's link, with the dispersion the P = 16 tests use."""
    return channel.Channel(
        mode="16qam",
        cd_ps_nm=100.0,
        dgd_ps=50.0,
        pdl_db=1.5,
        sop="random",
        freq_offset_hz=2.5e9,
        linewidth_hz=500e3,
        snr_db=22.0,
        adc_rms=32.0,
        start_symbol=START_SYMBOL,
        phase_bursts=tuple((stream_symbol(sf, position), BURST_SYMBOLS, quarters * math.pi / 2,
                            STEP_RMS) for sf, position, quarters in bursts(first)),
    )


if __name__ == "__main__":
    argv = sys.argv[1:]
    symbols = toptest.options(argv).symbols_per_beat
    if symbols not in PLACEMENT:
        sys.exit("gen: no burst placement for %d symbols per beat" % symbols)
    first, superframes, limits = PLACEMENT[symbols]
    toptest.generate(argv, link(first), superframes, dict(limits, fe_gain=512, carrier_log=1))
