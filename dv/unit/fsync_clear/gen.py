"""Counter clear while locked, between two slips, with pilot errors before and after it."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsync_model"))
import fsync_gen  # noqa: E402

scenario = fsync_gen.defaults()
scenario.update({
    "superframes": 10,
    "swap": 1,
    "rotation": (3, 1),
    "skew": 5,
    "sigma": 200.0,
    "bubbles": 0.05,
    "slips": [
        (0, 3 * 8192 + 64 * 30 + 7, 1),
        (1, 7 * 8192 + 64 * 70 + 20, 3),
    ],
    "clear_frame": 5,
})

if __name__ == "__main__":
    fsync_gen.main(scenario)
