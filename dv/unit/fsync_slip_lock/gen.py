"""Flagged slips inside training words, each counted."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsync_model"))
import fsync_gen  # noqa: E402

scenario = fsync_gen.defaults()
scenario.update({
    "superframes": 10,
    "swap": 0,
    "rotation": (2, 0),
    "skew": -2,
    "start": 5000,
    "slips": [
        (0, 3 * 8192 + 20, 3),
        (1, 3 * 8192 + 36, 1),
        (0, 4 * 8192 + 60, 1),
        (1, 4 * 8192 + 4, 3),
        (0, 5 * 8192 + 56, 2),
        (1, 5 * 8192 + 63, 1),
        (0, 6 * 8192 + 28, 1),
        (1, 7 * 8192 + 12, 1),
    ],
    "flag_slips": 1,
    "count_offsets": 1,
    "require_count": 1,
})

if __name__ == "__main__":
    fsync_gen.main(scenario)
