"""Acquisition with a random superframe offset, a swap, rotations, skew and idle beats."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsync_model"))
import fsync_gen  # noqa: E402

scenario = fsync_gen.defaults()
scenario.update({"superframes": 7, "swap": 1, "rotation": (1, 3), "skew": 3, "sigma": 60.0, "bubbles": 0.1})

if __name__ == "__main__":
    fsync_gen.main(scenario)
