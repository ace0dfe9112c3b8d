# Stimulus for acquisition of a clean DP-16QAM link with a short coarse estimate

import dataclasses
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import toptest  # noqa: E402

QPSK = toptest.load_test_module("top_qpsk_early_cma", "gen")
SUPERFRAMES = QPSK.SUPERFRAMES
LOCK_LIMIT_BEATS = QPSK.LOCK_LIMIT_BEATS

LINK = dataclasses.replace(QPSK.LINK, mode="16qam", snr_db=22.0)

# Keep CLOCK_HOLD at its reset value
SETTINGS = {key: value for key, value in QPSK.SETTINGS.items() if key != "clock_hold"}

if __name__ == "__main__":
    toptest.generate(sys.argv[1:], LINK, SUPERFRAMES, SETTINGS)
