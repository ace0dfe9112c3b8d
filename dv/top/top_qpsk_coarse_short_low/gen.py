# Stimulus for acquisition of a clean DP-QPSK link at the threshold with a four-beat coarse window

import dataclasses
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import toptest  # noqa: E402

SHORT = toptest.load_test_module("top_qpsk_coarse_short", "gen")
SUPERFRAMES = SHORT.SUPERFRAMES
LOCK_LIMIT_BEATS = SHORT.LOCK_LIMIT_BEATS

# Use case 2's threshold SNR
LINK = dataclasses.replace(SHORT.LINK, snr_db=6.6)

# Keep kp_shift 4 and ki_shift 7, with coarse_beats_log2 2
SETTINGS = dict(SHORT.SETTINGS, foe_control=0x0274)

if __name__ == "__main__":
    toptest.generate(sys.argv[1:], LINK, SUPERFRAMES, SETTINGS)
