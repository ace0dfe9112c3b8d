"""Both outputs carry the X training word."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsync_model"))
import fsync_gen  # noqa: E402

scenario = fsync_gen.defaults()
scenario.update({
    "superframes": 6,
    "singular": 1,
    "expect_lock": 0,
    "rotation": (0, 2),
})

if __name__ == "__main__":
    fsync_gen.main(scenario)
