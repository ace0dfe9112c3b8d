# Stimulus for acquisition of a clean DP-QPSK link with a one-beat coarse window

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import toptest  # noqa: E402

EARLY_CMA = toptest.load_test_module("top_qpsk_early_cma", "gen")
SUPERFRAMES = EARLY_CMA.SUPERFRAMES
LOCK_LIMIT_BEATS = EARLY_CMA.LOCK_LIMIT_BEATS
LINK = EARLY_CMA.LINK

# Keep kp_shift 4 and ki_shift 7, with coarse_beats_log2 0
SETTINGS = dict(EARLY_CMA.SETTINGS, foe_control=0x0074)

if __name__ == "__main__":
    toptest.generate(sys.argv[1:], LINK, SUPERFRAMES, SETTINGS)
