# Acquisition of a DP-16QAM link with a four-beat coarse window

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import reference  # noqa: E402
import toptest  # noqa: E402
from gen import LOCK_LIMIT_BEATS  # noqa: E402

if __name__ == "__main__":
    toptest.check_acquisition(sys.argv[1:], reference.chain_ber, LOCK_LIMIT_BEATS)
