"""Slips in the last slots of the decision depth when the training words stop and lock is lost,
with every slip decided before the loss counted."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsync_model"))
import fsync_gen  # noqa: E402

SUPERFRAME = 8192
SLOT = 64

# Lock is lost at the word of superframe 7, the third missing one
LOSS = 7 * SUPERFRAME

scenario = fsync_gen.defaults()
scenario.update({
    "superframes": 9,
    "rotation": (2, 3),
    "skew": -3,
    "start": 4000,
    "sigma": 60.0,
    "blank_from": 5,
    "missing_limit": 3,
    "expect_lock": 0,
    "slips": [
        # Decided well before the loss
        (0, LOSS - 20 * SLOT + 5, 1),
        (1, LOSS - 40 * SLOT + 9, 2),
        # Inside the last slots of the decision depth
        (1, LOSS - 3 * SLOT + 10, 1),
        (0, LOSS - 2 * SLOT + 30, 3),
    ],
    "flag_slips": 1,
    "count_offsets": 1,
    "slip_at_loss": 1,
})

if __name__ == "__main__":
    fsync_gen.main(scenario)
