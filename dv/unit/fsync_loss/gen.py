"""Loss of lock after the training words stop for the missing limit."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsync_model"))
import fsync_gen  # noqa: E402

scenario = fsync_gen.defaults()
scenario.update({
    "superframes": 10,
    "rotation": (0, 3),
    "skew": 2,
    "sigma": 40.0,
    "blank_from": 5,
    "missing_limit": 3,
    "expect_lock": 0,
})

if __name__ == "__main__":
    fsync_gen.main(scenario)
