# Stimulus for commits of differential decoding and of the mode in lock

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import toptest  # noqa: E402

SUPERFRAMES = 22
SWITCH_SUPERFRAME = 15

if __name__ == "__main__":
    mode = toptest.load_test_module("top_commit_mode", "gen")
    mode.generate(sys.argv[1:], SUPERFRAMES, SWITCH_SUPERFRAME, 100000)
