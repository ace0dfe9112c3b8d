# Stimulus of top_16qam_threshold, for its re-centre at lock

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import toptest  # noqa: E402

if __name__ == "__main__":
    toptest.load_test_module("top_16qam_threshold", "gen").generate(sys.argv[1:])
