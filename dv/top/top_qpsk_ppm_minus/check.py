# Symbol conservation through clock-offset slips

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import toptest  # noqa: E402

if __name__ == "__main__":
    toptest.check_chain(sys.argv[1:], extra=toptest.clock_offset_checks)
