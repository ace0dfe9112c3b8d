# Stimulus for a long silence with 4 LSB of DC on every lane

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import toptest  # noqa: E402

silence = toptest.load_test_module("top_fe_silence", "gen")

# The DC removal leaves 16 quarter LSB on every silent sample, so I_s = -2 and PI = 4 S, and
# every silent beat updates the orthogonalizer until the DC estimate has leaked below that
DC_LSB = 4.0
SILENT_BEATS = 2000

if __name__ == "__main__":
    silence.generate(sys.argv[1:], dc_lsb=DC_LSB, silent_beats=SILENT_BEATS)
