# Re-centre of the DP-16QAM chain at lock against the model

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import toptest  # noqa: E402

if __name__ == "__main__":
    toptest.check_recentre_at_lock(sys.argv[1:])
