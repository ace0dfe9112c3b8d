"""Slips and excursions across superframe boundaries, each counted once."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsync_model"))
import fsync_gen  # noqa: E402

SUPERFRAME = 8192
SLOT = 64

scenario = fsync_gen.defaults()
scenario.update({
    "superframes": 12,
    "swap": 1,
    "rotation": (3, 1),
    "skew": 3,
    "start": 2500,
    "sigma": 150.0,
    "slips": [
        # Unflagged in the last pilot interval
        (0, 4 * SUPERFRAME - 20, 1),
        # Flagged in the last pilot interval
        (1, 4 * SUPERFRAME - 45, 3),
        # On symbol 0, unflagged
        (0, 5 * SUPERFRAME, 3),
        # Excursion over the training word and pilot 1, both ends flagged
        (1, 5 * SUPERFRAME - 10, 1),
        (1, 5 * SUPERFRAME + SLOT + 20, 3),
        # Half turn just before the boundary, flagged
        (0, 6 * SUPERFRAME - 5, 2),
        # Excursion from pilot 127 over the training word, both ends flagged
        (1, 6 * SUPERFRAME - SLOT + 1, 3),
        (1, 6 * SUPERFRAME + SLOT - 3, 1),
        # Flagged on the last training symbols, and back after pilot 2
        (0, 7 * SUPERFRAME + 60, 1),
        (0, 7 * SUPERFRAME + 2 * SLOT + 7, 3),
    ],
    "flag_slips": 1,
    "unflagged": [0, 2],
    "count_offsets": 1,
    "require_count": 1,
})

if __name__ == "__main__":
    fsync_gen.main(scenario)
