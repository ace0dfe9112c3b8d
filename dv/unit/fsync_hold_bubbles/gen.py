"""Input bubbles through soft reset, reset and flagged slips, with the delay line's fill checked after each reset."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsync_model"))
import fsync_gen  # noqa: E402

SUPERFRAME = 8192
SLOT = 64
START = 3000


def beat_of(position, symbols_per_beat):
    return (position - START) // symbols_per_beat


scenario = fsync_gen.defaults()
scenario.update({
    "superframes": 15,
    "swap": 1,
    "rotation": (3, 1),
    "skew": 5,
    "start": START,
    "sigma": 40.0,
    "bubbles": 0.3,
    "reset_cycles": 7,
    "hard_reset_cycles": 5,
    "slips": [
        (0, 12 * SUPERFRAME + 30 * SLOT + 10, 1),
        (1, 12 * SUPERFRAME + 77 * SLOT + 3, 3),
        (0, 13 * SUPERFRAME + 5 * SLOT + 40, 2),
    ],
    "flag_slips": 1,
    "count_offsets": 1,
    "require_count": 1,
})

if __name__ == "__main__":
    import argparse
    parser = argparse.ArgumentParser(add_help=False)
    parser.add_argument("--symbols-per-beat", type=int, default=16)
    size = parser.parse_known_args()[0].symbols_per_beat

    # Soft reset in the fourth superframe and reset in the eighth, both in lock
    scenario["reset_beat"] = beat_of(4 * SUPERFRAME + 3000, size)
    scenario["hard_reset_beat"] = beat_of(8 * SUPERFRAME + 5000, size)
    fsync_gen.main(scenario)
