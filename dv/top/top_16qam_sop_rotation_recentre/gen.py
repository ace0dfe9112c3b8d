# Stimulus of top_16qam_sop_rotation, for its re-centre at lock

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import toptest  # noqa: E402

if __name__ == "__main__":
    rotation = toptest.load_test_module("top_16qam_sop_rotation", "gen")
    rotation.generate(sys.argv[1:], rotation.LINK)
