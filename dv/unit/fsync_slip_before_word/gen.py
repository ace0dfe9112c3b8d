"""Slips on both outputs a few beats before a training word."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsync_model"))
import fsync_gen  # noqa: E402

SUPERFRAME = 8192

# Place each pair 9 beats before the next word at P = 128, 32 and 16, and 12 beats at P = 128
BEFORE_WORD = (1152, 1152, 288, 144, 1536, 1151)

slips = []
for number, before in enumerate(BEFORE_WORD):
    position = (number + 5) * SUPERFRAME - before
    slips += [(0, position, 3), (1, position, 3)]

scenario = fsync_gen.defaults()
scenario.update({
    "superframes": 12,
    "mode": 1,
    "swap": 1,
    "rotation": (2, 3),
    "skew": 2,
    "start": 2500,
    "sigma": 150.0,
    "slips": slips,
    "flag_slips": 1,
    # Leave the first pair and the pair 12 beats before the word without flags
    "unflagged": [0, 1, 8, 9],
    "count_offsets": 1,
    "require_count": 1,
})

if __name__ == "__main__":
    fsync_gen.main(scenario)
