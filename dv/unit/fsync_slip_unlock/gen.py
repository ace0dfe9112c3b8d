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
    ],
    "flag_slips": 1,
    "count_offsets": 1,
    "slip_at_loss": 1,
})

# Slots whose pilot first shows the late slips. The missing word drops lock some 15 input beats
# after the word, so these lie a few slots before the last slot stepped at each size, which
# the check reports
LATE_SLOTS = {16: (894, 895), 32: (899, 900), 128: (920, 922)}

if __name__ == "__main__":
    import argparse
    parser = argparse.ArgumentParser(add_help=False)
    parser.add_argument("--symbols-per-beat", type=int, default=16)
    size = parser.parse_known_args()[0].symbols_per_beat

    # Inside the last slots of the decision depth
    first, second = LATE_SLOTS[size]
    scenario["slips"] += [(1, (first - 1) * SLOT + 10, 1), (0, (second - 1) * SLOT + 30, 3)]
    fsync_gen.main(scenario)
