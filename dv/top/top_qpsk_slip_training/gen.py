# Stimulus for timing slips in the blocks that carry the training word

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import channel  # noqa: E402
import framing  # noqa: E402
import toptest  # noqa: E402

# Superframes, clock offset in ppm and start symbol per size.
#
# At P = 16 one sample of drift per superframe keeps the slips in one place of it, and the start
# puts them on the training word for seed 1. The loop jitter spreads each slip over a few hundred
# symbols, so only about one in ten lands in the word's blocks and the run needs its length. At
# P = 128 a block holds 128 symbols and a slip falls 48 symbols earlier in the superframe than
# the one before, so the slips walk over several blocks in lock. The start puts a block centre
# near symbol 32, so that the block holds the whole word, and puts the reference model's slips on
# seed 3 into that block near ADC beat 4,100, after lock. The file ends about five superframes
# later.
PLACEMENT = {
    16: (24, -1e6 / (2 * framing.SUPERFRAME), 1344),
    128: (70, -1e6 / (2 * (framing.SUPERFRAME - 48)), 4153),
}

# Run limits per size
LIMITS = {
    16: {"lock_beats": 5000, "watchdog_cycles": 30000},
    128: {"lock_beats": 4600, "watchdog_cycles": 10000},
}


def link(clock_ppm, start_symbol):
    return channel.Channel(
        mode="qpsk",
        cd_ps_nm=100.0,
        dgd_ps=5.0,
        sop="random",
        freq_offset_hz=1.0e9,
        linewidth_hz=500e3,
        clock_ppm=clock_ppm,
        snr_db=20.0,
        adc_rms=32.0,
        start_symbol=start_symbol,
    )


if __name__ == "__main__":
    argv = sys.argv[1:]
    symbols = toptest.options(argv).symbols_per_beat
    if symbols not in PLACEMENT:
        sys.exit("gen: no slip placement for %d symbols per beat" % symbols)
    superframes, clock_ppm, start_symbol = PLACEMENT[symbols]
    settings = dict(LIMITS[symbols], fe_gain=512)
    toptest.generate(argv, link(clock_ppm, start_symbol), superframes, settings)
