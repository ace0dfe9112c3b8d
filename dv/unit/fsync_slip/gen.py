"""Slips just after and just before a pilot, across a superframe boundary, in the training word and a half turn."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsync_model"))
import fsync_gen  # noqa: E402

scenario = fsync_gen.defaults()
scenario.update({
    "superframes": 12,
    "swap": 0,
    "rotation": (2, 0),
    "skew": -2,
    "start": 5000,
    "slips": [
        (0, 4 * 8192 + 64 * 20 + 1, 1),
        (1, 5 * 8192 + 64 * 40 - 1, 3),
        (0, 6 * 8192 - 1, 3),
        (1, 7 * 8192 + 30, 1),
        (0, 8 * 8192 + 64 * 90 + 5, 2),
        (1, 9 * 8192 + 64 * 127 + 40, 2),
    ],
})

if __name__ == "__main__":
    fsync_gen.main(scenario)
