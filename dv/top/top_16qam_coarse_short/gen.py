# Stimulus for acquisition of a DP-16QAM link with a four-beat coarse window

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import toptest  # noqa: E402

FAST = toptest.load_test_module("top_16qam_coarse_fast", "gen")
LOCK_LIMIT_BEATS = FAST.LOCK_LIMIT_BEATS
LINK = FAST.LINK

# Shorten the coarse window to 2^2 beats and keep kp_shift 4 and ki_shift 7
SETTINGS = dict(FAST.SETTINGS, foe_control=0x0274)


def superframes(symbols_per_beat):
    """Superframes that play the same ADC beats as top_16qam_coarse_fast at P = 16."""
    return FAST.SUPERFRAMES * symbols_per_beat // 16


if __name__ == "__main__":
    symbols = toptest.options(sys.argv[1:]).symbols_per_beat
    toptest.generate(sys.argv[1:], LINK, superframes(symbols), SETTINGS)
